// Moves one way of a region between cache and scratchpad while traffic runs.
module scn_reconfig
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // COMMAND AND STATUS
    input  logic                  start_i,
    input  logic                  abort_i,    // stop a running walk
    output logic                  aborted_o,  // one cycle at the end of an aborted walk
    input  logic                  unlock_i,
    input  logic [RegionIdxW-1:0] index_i,
    output logic                  busy_o,
    output logic                  done_o,     // one cycle at the end of a walk
    output logic                  refused_o,  // one cycle, in the start cycle

    // REGION TABLE
    scn_art_config_if.table_port csr_config,  // from the registers
    scn_art_config_if.csr        art_config,  // to the region table

    // MAINTENANCE OPS
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp,

    // ALLOCATION BLOCK, for the miss unit
    output logic            block_valid_o,
    output logic [WayW-1:0] block_way_o,
    output logic [SetW-1:0] block_set_o,
    output logic [SetW-1:0] block_set_mask_o  // set s is blocked when (s ^ set) & mask == 0
);

  typedef enum logic [3:0] {
    StepIdle          = 4'd0,
    StepSettle        = 4'd1,  // writes left by an aborted wait land
    StepClear         = 4'd2,  // shadow of the index written invalid
    StepClearCommit   = 4'd3,
    StepDrain         = 4'd4,  // writes looked up before the fence land
    StepWalk          = 4'd5,
    StepInstall       = 4'd6,  // checked entry written back to the shadow
    StepInstallCommit = 4'd7,
    StepFinish        = 4'd8
  } step_e;

  step_e                    step_q;
  logic                     aborting_q;
  logic                     walk_drained;
  logic                     unlock_q;
  logic    [RegionIdxW-1:0] index_q;
  region_t                  entry_q;
  logic    [      SetW-1:0] set_base_q;
  logic    [      TagW-1:0] tag_q;  // the region's address bits above the set
  logic    [      SetW-1:0] set_mask_q;
  logic    [        SetW:0] line_count_q;

  // ENTRY CHECK
  // The start cycle follows the register write that made it, so no register access needs the
  // table readback in that cycle and we take the read index for ourselves.
  region_t                  entry_read;
  logic    [    PaddrW-1:0] entry_addr;
  logic                     size_ok;
  logic                     aligned;
  logic                     in_window;
  logic                     entry_ok;
  logic                     accept;

  assign art_config.read_index = start_i ? index_i : csr_config.read_index;
  assign csr_config.read_shadow = art_config.read_shadow;
  assign csr_config.read_active = art_config.read_active;

  assign entry_read = unlock_i ? art_config.read_active : art_config.read_shadow;
  assign entry_addr = {entry_read.base, RegionMinLog2'(0)};
  assign size_ok = (entry_read.size_log2 >= SizeLog2W'(RegionMinLog2))
      && (entry_read.size_log2 <= SizeLog2W'(RegionMaxSpmLog2));
  assign in_window = entry_addr[TileBit] && (entry_addr[TileBit-1:TileLsb] == tile_id_i)
      && !entry_addr[AliasBit];

  always_comb begin
    aligned = 1'b1;
    for (int unsigned bit_index = RegionMinLog2; bit_index < RegionMaxSpmLog2; bit_index++) begin
      if (entry_addr[bit_index] && (bit_index < 32'(entry_read.size_log2))) begin
        aligned = 1'b0;
      end
    end
  end

  assign entry_ok = entry_read.valid && (entry_read.kind == KindScratchpad)
      && (entry_read.way != '0) && size_ok && aligned && in_window;
  assign accept = start_i && (step_q == StepIdle) && entry_ok;

  // WALK GEOMETRY
  logic [SetW:0] line_count;

  assign line_count = (SetW + 1)'(1) << (entry_read.size_log2 - SizeLog2W'(LineOffsetW));

  // SEQUENCE
  logic  walk_finished;
  logic  own_write;
  logic  own_commit;
  step_e step_d;

  // Our shadow write waits for a register shadow write of the same cycle.
  assign own_write  = (step_q inside {StepClear, StepInstall}) && !csr_config.shadow_write;
  assign own_commit = step_q inside {StepClearCommit, StepInstallCommit};

  // WRITE FENCE
  // The fence flips the table's epoch with the removal of an unlock, or before the first op of a
  // lock, and the walk waits until every write of the earlier epoch has been answered by its bank.
  // A lock fences only once the epoch before it is empty, so an aborted wait leaves its writes for
  // the settle of the next walk. A register commit after the settle can make the removal's flip
  // wait in the table, and the drain then waits for that flip too.
  logic writes_pending;

  assign writes_pending = art_config.fence_busy;
  assign art_config.fence = !aborting_q && (((step_q == StepSettle) && !unlock_q && !writes_pending)
      || (step_q == StepClearCommit));
  assign csr_config.fence_busy = writes_pending;

  logic unused_register_side;
  assign unused_register_side = ^{
    csr_config.fence, csr_config.removed_valid, csr_config.removed_index, csr_config.removed_entry
  };

  always_comb begin
    step_d = step_q;
    unique case (step_q)
      StepIdle: begin
        if (accept) begin
          step_d = StepSettle;
        end
      end
      StepSettle: begin
        if (aborting_q) begin
          step_d = unlock_q ? StepClear : StepFinish;
        end else if (!writes_pending) begin
          step_d = unlock_q ? StepClear : StepDrain;
        end
      end
      StepClear: begin
        if (own_write) begin
          step_d = StepClearCommit;
        end
      end
      StepClearCommit: step_d = aborting_q ? StepFinish : StepDrain;
      StepDrain: begin
        if (aborting_q) begin
          step_d = StepFinish;
        end else if (!writes_pending) begin
          step_d = StepWalk;
        end
      end
      StepWalk: begin
        if (walk_finished) begin
          step_d = unlock_q ? StepFinish : StepInstall;
        end else if (aborting_q && walk_drained) begin
          step_d = StepFinish;
        end
      end
      StepInstall: begin
        if (own_write) begin
          step_d = StepInstallCommit;
        end
      end
      StepInstallCommit: step_d = StepFinish;
      StepFinish: step_d = StepIdle;
      default: step_d = StepIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q       <= StepIdle;
      unlock_q     <= 1'b0;
      index_q      <= '0;
      entry_q      <= '0;
      set_base_q   <= '0;
      tag_q        <= '0;
      set_mask_q   <= '0;
      line_count_q <= '0;
    end else begin
      step_q <= step_d;
      if (accept) begin
        unlock_q     <= unlock_i;
        index_q      <= index_i;
        entry_q      <= entry_read;
        set_base_q   <= entry_addr[SetLsb+:SetW];
        tag_q        <= entry_addr[TagLsb+:TagW];
        set_mask_q   <= ~SetW'(line_count - (SetW + 1)'(1));
        line_count_q <= line_count;
      end
    end
  end

  // STATUS
  assign busy_o    = step_q != StepIdle;
  assign done_o    = (step_q == StepFinish) && !aborting_q;
  assign aborted_o = (step_q == StepFinish) && aborting_q;

  // An abort stops new line ops and waits for those in flight; the entry is left as it is. An
  // unlock still removes its entry.
  logic abortable;

  assign abortable = (step_q inside {StepSettle, StepClear, StepClearCommit, StepDrain})
      || ((step_q == StepWalk) && !walk_finished);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
    end else if (step_q == StepFinish) begin
      aborting_q <= 1'b0;
    end else if (abort_i && abortable) begin
      aborting_q <= 1'b1;
    end
  end
  assign refused_o        = start_i && !accept;

  assign block_valid_o    = busy_o;
  assign block_way_o      = entry_q.way;
  assign block_set_o      = set_base_q;
  assign block_set_mask_o = set_mask_q;

  // REMOVED ENTRY
  // The entry an unlock removes stays matched for counter drains until the next walk starts, also
  // after an abort, so fires of its counter lines that are still pending notify. The walk checked
  // it at its start, and index and entry change only with the next start.
  logic removed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      removed_q <= 1'b0;
    end else if (accept) begin
      removed_q <= 1'b0;
    end else if (own_commit && unlock_q) begin
      removed_q <= 1'b1;
    end
  end

  assign art_config.removed_valid = removed_q;
  assign art_config.removed_index = index_q;
  assign art_config.removed_entry = entry_q;

  // SHADOW WRITES
  always_comb begin
    art_config.shadow_write = csr_config.shadow_write || own_write;
    art_config.shadow_index = csr_config.shadow_index;
    art_config.shadow_entry = csr_config.shadow_entry;
    if (own_write) begin
      art_config.shadow_index = index_q;
      art_config.shadow_entry = (step_q == StepInstall) ? entry_q : '0;
    end
  end

  // COMMITS
  // Our commit wins; a register commit of the same cycle is held and goes one cycle later.
  logic                  held_commit_q;
  logic [RegionIdxW-1:0] held_index_q;

  always_comb begin
    art_config.commit       = own_commit || held_commit_q || csr_config.commit;
    art_config.commit_index = csr_config.commit_index;
    if (own_commit) begin
      art_config.commit_index = index_q;
    end else if (held_commit_q) begin
      art_config.commit_index = held_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_commit_q <= 1'b0;
      held_index_q  <= '0;
    end else begin
      held_commit_q <= csr_config.commit && (own_commit || held_commit_q);
      held_index_q  <= csr_config.commit_index;
    end
  end

  // LINE WALK
  maint_op_e walk_code;

  assign walk_code = unlock_q ? MaintUnlock : MaintLock;

  scn_reconfig_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept),
      .run_i       (step_q == StepWalk),
      .stop_i      (aborting_q),
      .drained_o   (walk_drained),
      .code_i      (walk_code),
      .way_i       (entry_q.way),
      .owner_i     (entry_q.owner),
      .set_base_i  (set_base_q),
      .tag_i       (tag_q),
      .line_count_i(line_count_q),
      .finished_o  (walk_finished),
      .bank_req    (bank_req),
      .bank_rsp    (bank_rsp)
  );

endmodule
