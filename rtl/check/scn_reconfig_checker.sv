// Assertions on the reconfiguration sequence, status and region-table arbitration.
module scn_reconfig_checker
  import scn_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      accept,
    input logic                      busy_o,
    input logic                      done_o,
    input logic                      refused_o,
    input logic                      block_valid_o,
    input logic                      walk_run,
    input logic                      walk_finished,
    input logic                      own_write,
    input logic                      own_commit,
    input logic                      held_commit_q,
    input logic    [ RegionIdxW-1:0] held_index_q,
    input logic                      csr_shadow_write,
    input logic    [ RegionIdxW-1:0] csr_shadow_index,
    input region_t                   csr_shadow_entry,
    input logic                      csr_commit,
    input logic    [ RegionIdxW-1:0] csr_commit_index,
    input logic                      art_shadow_write,
    input logic    [ RegionIdxW-1:0] art_shadow_index,
    input region_t                   art_shadow_entry,
    input logic                      art_commit,
    input logic    [ RegionIdxW-1:0] art_commit_index,
    input logic                      unlock_q,
    input logic                      fence,
    input logic                      fence_busy,
    input logic                      line_op,
    input logic    [      BankW-1:0] line_op_bank,
    input logic    [   BankSetW-1:0] line_op_bank_set,
    input logic    [       TagW-1:0] line_op_tag,
    input logic    [       WayW-1:0] line_op_way,
    input logic    [RegionBaseW-1:0] walk_base,
    input logic    [  SizeLog2W-1:0] walk_size_log2,
    input logic    [       WayW-1:0] walk_way,
    input logic                      removed_valid,
    input logic    [ RegionIdxW-1:0] removed_index,
    input region_t                   removed_entry
);

  // The initial value only holds the checks off until the first reset; it is not design state.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  // COMMAND AND STATUS
  a_refused_at_start :
  assert property (refused_o |-> start_i);
  a_start_answered :
  assert property (start_i |-> accept != refused_o);
  a_accept_idle :
  assert property (accept |-> !busy_o);
  a_accept_busy :
  assert property (accept |=> busy_o);
  a_done_ends_busy :
  assert property (done_o |-> busy_o ##1 !busy_o);
  a_block_while_busy :
  assert property (block_valid_o == busy_o);
  a_walk_inside_busy :
  assert property (walk_run |-> busy_o);
  a_done_after_walk :
  assert property (done_o |-> !walk_run);

  // The start pulse follows the register write that made it, so no register shadow write
  // (whose merge needs the readback) meets it.
  a_no_shadow_write_at_start :
  assert property (start_i |-> !csr_shadow_write);

  // SHADOW WRITES
  a_register_write_forwarded :
  assert property (csr_shadow_write |-> art_shadow_write && !own_write
      && art_shadow_index == csr_shadow_index && art_shadow_entry == csr_shadow_entry);
  a_own_write_alone :
  assert property (own_write |-> art_shadow_write && !csr_shadow_write);

  // COMMITS
  a_own_commit_after_write :
  assert property (own_commit |-> $past(own_write));
  a_held_not_with_own :
  assert property (held_commit_q |-> !own_commit);
  a_register_commit_forwarded :
  assert property (csr_commit && !own_commit && !held_commit_q
      |-> art_commit && art_commit_index == csr_commit_index);
  a_register_commit_held :
  assert property (csr_commit && (own_commit || held_commit_q)
      |=> held_commit_q && held_index_q == $past(
      csr_commit_index
  ));
  a_held_commit_issued :
  assert property (held_commit_q |-> art_commit && art_commit_index == held_index_q);
  a_commit_has_source :
  assert property (art_commit |-> own_commit || held_commit_q || csr_commit);

  // One commit per walk, after its last line
  a_one_commit_per_walk :
  assert property (own_commit |=> !own_commit);
  a_commit_after_walk :
  assert property (own_commit |-> !walk_run);
  a_walk_ends_when_finished :
  assert property (walk_run && walk_finished |=> !walk_run);

  // ACCESS FENCE
  // A walk fences once, with the removal of an unlock, and sends no line op before the first cycle
  // after its fence in which the table reports no pending flip and no access of the earlier epoch.
  // A register commit may flip the epoch again during the walk, so a line op can meet a busy table.
  logic fenced_q;
  logic drained_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      fenced_q  <= 1'b0;
      drained_q <= 1'b0;
    end else if (fence) begin
      fenced_q <= 1'b1;
    end else if (fenced_q && !fence_busy) begin
      drained_q <= 1'b1;
    end
  end

  a_fence_in_walk :
  assert property (fence |-> busy_o && !fenced_q);
  a_fence_with_removal :
  assert property (fence && unlock_q |-> own_commit);
  a_lock_fence_on_empty_epoch :
  assert property (fence && !unlock_q |-> !fence_busy);
  a_no_op_before_fence :
  assert property (line_op |-> fenced_q);
  a_no_op_over_pending_access :
  assert property (line_op |-> drained_q);

  // LINE OPS
  // Each op names a line of the walked region in its way, by set and way and with the line's address
  // bits above the set, so a tag error it meets is reported at the line's address.
  logic [PaddrW-1:0] walk_addr;
  logic [PaddrW-1:0] line_op_addr;

  assign walk_addr = {walk_base, RegionMinLog2'(0)};
  assign line_op_addr = {
    walk_addr[PaddrW-1], line_op_tag, line_op_bank_set, line_op_bank, LineOffsetW'(0)
  };

  a_line_op_in_region :
  assert property (line_op |-> ((line_op_addr ^ walk_addr) >> walk_size_log2) == '0
      && line_op_way == walk_way);

  // REMOVED ENTRY
  // Valid from the removal of an unlock until the next walk starts, through an abort, and the
  // entry stays as the walk checked it meanwhile.
  a_removed_by_unlock :
  assert property (!removed_valid ##1 removed_valid |-> $past(own_commit && unlock_q));
  a_removed_of_unlock :
  assert property (removed_valid |-> unlock_q);
  a_removed_until_start :
  assert property (removed_valid && !accept |=> removed_valid);
  a_removed_ends_at_start :
  assert property (accept |=> !removed_valid);
  a_removed_entry_held :
  assert property (removed_valid && !accept |=> $stable(removed_index) && $stable(removed_entry));

endmodule

bind scn_reconfig scn_reconfig_checker u_reconfig_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (start_i),
    .accept          (accept),
    .busy_o          (busy_o),
    .done_o          (done_o),
    .refused_o       (refused_o),
    .block_valid_o   (block_valid_o),
    .walk_run        (step_q == StepWalk),
    .walk_finished   (walk_finished),
    .own_write       (own_write),
    .own_commit      (own_commit),
    .held_commit_q   (held_commit_q),
    .held_index_q    (held_index_q),
    .csr_shadow_write(csr_config.shadow_write),
    .csr_shadow_index(csr_config.shadow_index),
    .csr_shadow_entry(csr_config.shadow_entry),
    .csr_commit      (csr_config.commit),
    .csr_commit_index(csr_config.commit_index),
    .art_shadow_write(art_config.shadow_write),
    .art_shadow_index(art_config.shadow_index),
    .art_shadow_entry(art_config.shadow_entry),
    .art_commit      (art_config.commit),
    .art_commit_index(art_config.commit_index),
    .unlock_q        (unlock_q),
    .fence           (art_config.fence),
    .fence_busy      (art_config.fence_busy),
    .line_op         (bank_req.valid),
    .line_op_bank    (bank_req.bank),
    .line_op_bank_set(bank_req.req.bank_set),
    .line_op_tag     (bank_req.req.tag),
    .line_op_way     (bank_req.req.way),
    .walk_base       (entry_q.base),
    .walk_size_log2  (entry_q.size_log2),
    .walk_way        (entry_q.way),
    .removed_valid   (art_config.removed_valid),
    .removed_index   (art_config.removed_index),
    .removed_entry   (art_config.removed_entry)
);
