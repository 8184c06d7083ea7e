// Assertions on the region table: lookup winners, commit sources, atomic commits and epoch flips.
module scn_art_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumPorts = 3,
    parameter int unsigned AttributesW = 21
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          commit,
    input logic        [ RegionIdxW-1:0] commit_index,
    input region_t                       commit_entry,
    input logic        [ RegionIdxW-1:0] read_index_q,
    input logic                          last_write_q,
    input logic        [ RegionIdxW-1:0] last_write_index_q,
    input logic        [AttributesW-1:0] attributes        [NumRegions],
    input logic        [RegionBaseW-1:0] breaks_on_one     [NumRegions],
    input logic        [RegionBaseW-1:0] breaks_on_zero    [NumRegions],
    input logic        [ NumRegions-1:0] match             [  NumPorts],
    input logic        [ NumRegions-1:0] winner            [  NumPorts],
    input region_hit_t                   lookup_result     [  NumPorts],
    input logic                          fence,
    input logic                          epoch_q,
    input logic                          flip,
    input logic                          flip_pending_q,
    input logic                          earlier_unlanded,
    input logic                          fence_busy,
    input logic        [RegionBaseW-1:0] drain_base,
    input logic                          counter_drain,
    input logic                          removed_valid,
    input logic        [ RegionIdxW-1:0] removed_index,
    input region_t                       removed_entry,
    input logic                          removed_hit,
    input region_hit_t                   drain_result
);

  localparam int unsigned NiOutPort = 2;

  // Base bits at and above the region size
  function automatic logic [RegionBaseW-1:0] size_bits(logic [SizeLog2W-1:0] size_log2);
    logic [RegionBaseW-1:0] bits;
    for (int unsigned bit_index = 0; bit_index < RegionBaseW; bit_index++) begin
      bits[bit_index] = 32'(size_log2) <= bit_index + RegionMinLog2;
    end
    return bits;
  endfunction

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  // PREVIOUS CYCLE
  logic                      checking_q;
  logic                      commit_q;
  logic                      epoch_prev_q;
  logic                      flip_q;
  logic    [ RegionIdxW-1:0] commit_index_q;
  region_t                   committed_q;
  logic    [AttributesW-1:0] attributes_q    [NumRegions];
  logic    [RegionBaseW-1:0] breaks_on_one_q [NumRegions];
  logic    [RegionBaseW-1:0] breaks_on_zero_q[NumRegions];

  always_ff @(posedge clk_i) begin
    checking_q       <= rst_ni;
    commit_q         <= commit;
    commit_index_q   <= commit_index;
    committed_q      <= commit_entry;
    epoch_prev_q     <= epoch_q;
    flip_q           <= flip;
    attributes_q     <= attributes;
    breaks_on_one_q  <= breaks_on_one;
    breaks_on_zero_q <= breaks_on_zero;
  end

  // LOOKUPS
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    a_one_winner :
    assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(winner[port]));

    a_winner_matches :
    assert property (@(posedge clk_i) disable iff (!checks_on) (winner[port] & ~match[port]) == '0);

    a_winner_lowest :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (match[port] & (winner[port] - NumRegions'(1))) == '0);

    a_hit_any_match :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        lookup_result[port].hit == (match[port] != '0));

    a_miss_empty :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !lookup_result[port].hit |-> lookup_result[port] == '0);
  end

  // REMOVED ENTRY
  // Only a counter drain that finds no active entry is answered with the entry of the last unlock,
  // and every such drain into that entry's region is.
  logic    [RegionBaseW-1:0] removed_compared;
  logic                      in_removed;
  region_t                   removed_region;

  assign removed_compared = size_bits(removed_entry.size_log2);
  assign in_removed = ((drain_base ^ removed_entry.base) & removed_compared) == '0;

  always_comb begin
    removed_region      = removed_entry;
    removed_region.base = drain_base & removed_compared;
  end

  a_removed_for_drains_only :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      removed_hit |-> counter_drain && removed_valid && match[NiOutPort] == '0 && in_removed);

  a_removed_drain_answered :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      counter_drain && removed_valid && match[NiOutPort] == '0 && in_removed |-> removed_hit);

  a_removed_result :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      removed_hit |-> drain_result.hit && drain_result.index == removed_index
      && drain_result.region == removed_region);

  a_active_result :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      !removed_hit |-> drain_result == lookup_result[NiOutPort]);

  // COMMITS
  // The table has the committed entry only from the last shadow write or the last read index.
  a_commit_source :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      commit |-> (last_write_q && last_write_index_q == commit_index)
      || (read_index_q == commit_index));

  logic [RegionBaseW-1:0] compared;
  logic [AttributesW-1:0] committed_attributes;

  assign compared = size_bits(committed_q.size_log2);

  assign committed_attributes = {
    committed_q.valid,
    committed_q.kind,
    committed_q.size_log2,
    committed_q.way,
    committed_q.owner,
    committed_q.local_perm,
    committed_q.remote_perm
  };

  a_commit_whole_entry :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      checking_q && commit_q |-> attributes[commit_index_q] == committed_attributes
      && breaks_on_zero[commit_index_q] == (compared & committed_q.base)
      && breaks_on_one[commit_index_q] == (compared & ~committed_q.base));

  for (genvar entry = 0; entry < NumRegions; entry++) begin : g_entry
    a_only_commit_changes :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        checking_q && !(commit_q && commit_index_q == RegionIdxW'(entry))
        |-> attributes[entry] == attributes_q[entry]
        && breaks_on_one[entry] == breaks_on_one_q[entry]
        && breaks_on_zero[entry] == breaks_on_zero_q[entry]);
  end

  // EPOCH FLIPS
  // Every commit or fence flips the epoch at its own edge or leaves a pending flip, and a flip is
  // made only while no access of the other epoch is unanswered. Together they give the drain rule:
  // once fence_busy is low, every access looked up up to the last commit has been answered.
  a_flip_on_empty_epoch :
  assert property (@(posedge clk_i) disable iff (!checks_on) flip |-> !earlier_unlanded);

  a_epoch_only_by_flip :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      checking_q |-> epoch_q == (epoch_prev_q ^ flip_q));

  a_commit_flips_or_waits :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (commit || fence) && !flip |=> flip_pending_q);

  a_pending_until_flip :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      flip_pending_q && !flip |=> flip_pending_q);

  a_pending_is_busy :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      fence_busy == (flip_pending_q || earlier_unlanded));

endmodule

bind scn_art scn_art_checker u_art_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .commit            (art_config.commit),
    .commit_index      (art_config.commit_index),
    .commit_entry      (commit_entry),
    .read_index_q      (read_index_q),
    .last_write_q      (last_write_q),
    .last_write_index_q(last_write_index_q),
    .attributes        (attributes),
    .breaks_on_one     (breaks_on_one),
    .breaks_on_zero    (breaks_on_zero),
    .match             (match),
    .winner            (winner),
    .lookup_result     (lookup_result),
    .fence             (art_config.fence),
    .epoch_q           (epoch_q),
    .flip              (flip),
    .flip_pending_q    (flip_pending_q),
    .earlier_unlanded  (earlier_unlanded),
    .fence_busy        (art_config.fence_busy),
    .drain_base        (drain_base),
    .counter_drain     (ni_out_lookup.counter_drain),
    .removed_valid     (art_config.removed_valid),
    .removed_index     (art_config.removed_index),
    .removed_entry     (art_config.removed_entry),
    .removed_hit       (removed_hit),
    .drain_result      (ni_out_lookup.result)
);
