// One bank's share of the miss unit: two MSHRs with line buffers and one write-back line.
module scn_miss_slice
  import scn_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // TAG PIPE OF THE BANK
    scn_miss_bank_if.miss pipe,

    // RECONFIGURATION BLOCK
    input logic            block_valid_i,
    input logic [WayW-1:0] block_way_i,
    input logic [SetW-1:0] block_set_i,
    input logic [SetW-1:0] block_set_mask_i,

    // BANK OPS, through the miss unit's requester
    output logic      op_valid_o,
    input  logic      op_ready_i,
    output bank_req_t op_req_o,
    input  logic      op_rsp_valid_i,  // rtag names this slice
    input  bank_rsp_t op_rsp_i,

    // READ ADDRESS, ID from the MSHR
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [MshrSelW-1:0] ar_mshr_o,
    output logic [  PaddrW-1:0] ar_addr_o,
    output logic                ar_line_o,   // two beats, else one

    // READ DATA
    input logic                r_valid_i,
    input logic [MshrSelW-1:0] r_mshr_i,
    input logic [AxiDataW-1:0] r_data_i,
    input logic                r_last_i,
    input logic                r_error_i,

    // WRITE ADDRESS, write-back line or non-cacheable store
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output logic              aw_store_o,  // an MSHR's write, ID 8+b
    output logic              aw_line_o,   // two beats, else one
    output logic [PaddrW-1:0] aw_addr_o,

    // WRITE DATA, read while the write is outstanding
    output logic [    RowW-1:0] wb_row_o    [RowsPerLine],
    output logic [RowBytes-1:0] wb_strb_o   [RowsPerLine],  // off for uncorrectable words
    output logic [    RowW-1:0] store_data_o[RowsPerLine],
    output logic [RowBytes-1:0] store_strb_o[RowsPerLine],

    // WRITE RESPONSE
    input logic b_valid_i,
    input logic b_store_i,
    input logic b_error_i,

    // ANSWERS TO THE CORE
    output logic [MshrsPerBank-1:0] answerable_o,  // waiting loads may read the buffer
    output logic [MshrsPerBank-1:0] answer_error_o,
    input logic [MshrsPerBank-1:0] loads_pending_i,
    output logic [RowW-1:0] buffer_row_o[MshrsPerBank][RowsPerLine],
    output logic store_done_o,
    output logic store_error_o,
    output logic [ReqTagW-1:0] store_rtag_o,
    input logic store_taken_i,

    // MAINTENANCE
    output logic maint_done_o,  // a clean's write-back line was released

    // ERROR EVENTS
    output logic              read_error_o,
    output logic [PaddrW-1:0] read_error_addr_o,
    output logic              write_error_o,
    output logic [PaddrW-1:0] write_error_addr_o
);

  localparam int unsigned Mshrs = MshrsPerBank;
  localparam int unsigned WordBytes = WordW / 8;

  // Op kinds in rtag[1:0]
  localparam logic [1:0] KindEvict0 = 2'd0;
  localparam logic [1:0] KindEvict1 = 2'd1;
  localparam logic [1:0] KindFill0 = 2'd2;
  localparam logic [1:0] KindFill1 = 2'd3;

  function automatic logic [PaddrW-1:0] line_addr(logic [TagW-1:0] tag, logic [BankSetW-1:0] set);
    return {1'b0, tag, set, BankW'(Bank), LineOffsetW'(0)};
  endfunction

  // MSHR STATE
  logic [Mshrs-1:0] valid_q;
  logic [Mshrs-1:0] open_q;
  logic [Mshrs-1:0] uncached_q;
  logic [Mshrs-1:0] write_q;
  logic [Mshrs-1:0] loads_q;
  logic [TagW-1:0] tag_q[Mshrs];
  logic [BankSetW-1:0] set_q[Mshrs];
  logic [WayW-1:0] way_q[Mshrs];
  logic [Mshrs-1:0] ar_wait_q;
  logic [Mshrs-1:0] beat_q;  // refill beat expected next
  logic [Mshrs-1:0] data_q;  // memory data complete
  logic [Mshrs-1:0] error_q;
  logic [Mshrs-1:0] copy_q;  // victim still being copied out
  logic [Mshrs-1:0] fill0_q;  // row 0 fill issued
  logic [Mshrs-1:0] fill1_q;  // row 1 fill issued
  logic [Mshrs-1:0] filled_q;  // row 1 fill answered
  logic [Mshrs-1:0] store_b_q;  // the MSHR's write answered by memory
  logic [Mshrs-1:0] flush_sent_q;  // merged stores of a failed refill sent
  logic row_q[Mshrs];
  logic [ReqTagW-1:0] rtag_q[Mshrs];
  logic [RowW-1:0] buffer_q[Mshrs][RowsPerLine];
  logic [RowBytes-1:0] mask_q[Mshrs][RowsPerLine];

  // WRITE-BACK LINE
  logic wb_valid_q;
  logic [TagW-1:0] wb_tag_q;
  logic [BankSetW-1:0] wb_set_q;
  logic [WayW-1:0] wb_way_q;
  logic [MshrSelW-1:0] wb_owner_q;
  logic [RowsPerLine-1:0] wb_issued_q;
  logic [RowsPerLine-1:0] wb_read_q;
  logic wb_aw_q;
  logic [RowW-1:0] wb_data_q[RowsPerLine];
  logic [WordsPerRow-1:0] wb_poison_q[RowsPerLine];

  logic wb_copied;

  assign wb_copied = &wb_read_q;

  // VIEW FOR T2
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      pipe.view[m].valid    = valid_q[m];
      pipe.view[m].open     = open_q[m];
      pipe.view[m].uncached = uncached_q[m];
      pipe.view[m].write    = write_q[m];
      pipe.view[m].loads    = loads_q[m];
      pipe.view[m].tag      = tag_q[m];
      pipe.view[m].bank_set = set_q[m];
      pipe.view[m].way      = way_q[m];
    end
  end

  assign pipe.wb_free = !wb_valid_q;

  // BLOCKED WAYS
  // Matched against the set in T1 and registered for T2, so the set match is off the victim choice. A
  // block is seen one op later than it is raised, and the walk's first op comes well after that.
  logic [   SetW-1:0] t1_set;
  logic [NumWays-1:0] blocked_q;

  assign t1_set = {pipe.blocked_set, BankW'(Bank)};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      blocked_q <= '0;
      if (block_valid_i && (((t1_set ^ block_set_i) & block_set_mask_i) == '0)) begin
        blocked_q[block_way_i] <= 1'b1;
      end
    end
  end

  assign pipe.blocked_ways = blocked_q;

  // CLAIM
  miss_claim_t             claim;
  logic        [Mshrs-1:0] claim_hit;
  logic                    claim_dirty;

  assign claim = pipe.claim_info;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      claim_hit[m] = pipe.claim && !claim.maint && (claim.mshr == MshrSelW'(m));
    end
  end

  assign claim_dirty = pipe.claim && claim.alloc && !claim.uncached
      && (claim.victim.state == StDirty);

  logic                claim_clean;
  logic                wb_take;

  // STORE CAPTURE
  // Line buffer bytes and marks are written one cycle after the claim, so the T2 decision does not reach
  // them. The MSHR is not filled, flushed or answered from in that cycle.
  logic                capture_valid_q;
  logic                capture_alloc_q;
  logic                capture_write_q;
  logic [MshrSelW-1:0] capture_mshr_q;
  logic                capture_row_q;
  logic [RowBytes-1:0] capture_strb_q;
  logic [    RowW-1:0] capture_data_q;
  logic [   Mshrs-1:0] capture_hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= (|claim_hit) && (claim.alloc || claim.write);
    end
  end

  always_ff @(posedge clk_i) begin
    capture_alloc_q <= claim.alloc;
    capture_write_q <= claim.write;
    capture_mshr_q  <= claim.mshr;
    capture_row_q   <= claim.row;
    capture_strb_q  <= claim.strb;
    capture_data_q  <= claim.data;
  end

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      capture_hit[m] = capture_valid_q && (capture_mshr_q == MshrSelW'(m));
    end
  end

  assign claim_clean = pipe.claim && claim.maint;
  assign wb_take = claim_dirty || claim_clean;

  // BANK OP CHOICE
  // Copy-out reads go first, then the end of a clean, then fills of the MSHRs in index order.
  logic                wb_maint_q;
  logic                wb_drop_q;
  logic                wb_finish_q;
  logic                wb_finished_q;
  logic                op_finish;
  logic                op_evict;
  logic                op_evict_row;
  logic [   Mshrs-1:0] fill_ready;
  logic                op_fill;
  logic [MshrSelW-1:0] op_mshr;
  logic                op_fill_row;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      fill_ready[m] = valid_q[m] && !uncached_q[m] && !open_q[m] && !fill1_q[m] && !capture_hit[m];
    end
  end

  assign op_evict = wb_valid_q && !(&wb_issued_q);
  assign op_evict_row = wb_issued_q[0];
  assign op_finish = wb_valid_q && wb_maint_q && wb_copied && !wb_finish_q;

  always_comb begin
    op_fill = 1'b0;
    op_mshr = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (fill_ready[m]) begin
        op_fill = 1'b1;
        op_mshr = MshrSelW'(m);
      end
    end
  end

  // A failed refill sends only the row 1 op, which makes the way INVALID.
  assign op_fill_row = fill0_q[op_mshr] || error_q[op_mshr];

  always_comb begin
    op_req_o = '0;
    op_req_o.cached = 1'b0;
    if (op_evict) begin
      op_req_o.op       = BopEvictRead;
      op_req_o.way      = wb_way_q;
      op_req_o.tag      = wb_tag_q;
      op_req_o.bank_set = wb_set_q;
      op_req_o.row      = op_evict_row;
      op_req_o.rtag     = {2'b00, BankW'(Bank), wb_owner_q, op_evict_row ? KindEvict1 : KindEvict0};
    end else if (op_finish) begin
      op_req_o.op                  = BopFill;
      op_req_o.way                 = wb_way_q;
      op_req_o.tag                 = wb_tag_q;
      op_req_o.bank_set            = wb_set_q;
      op_req_o.row                 = 1'b1;
      op_req_o.owner[FillStateBit] = 1'b1;
      op_req_o.owner[FillDropBit]  = wb_drop_q;
      op_req_o.rtag                = {2'b01, BankW'(Bank), 1'b0, KindFill1};
    end else begin
      op_req_o.op = BopFill;
      op_req_o.way = way_q[op_mshr];
      op_req_o.tag = tag_q[op_mshr];
      op_req_o.bank_set = set_q[op_mshr];
      op_req_o.row = op_fill_row;
      op_req_o.strb = '1;
      op_req_o.data = buffer_q[op_mshr][op_fill_row];
      op_req_o.owner[FillDirtyBit] = |{mask_q[op_mshr][0], mask_q[op_mshr][1]};
      op_req_o.owner[FillDropBit] = error_q[op_mshr];
      op_req_o.rtag = {2'b00, BankW'(Bank), op_mshr, op_fill_row ? KindFill1 : KindFill0};
    end
  end

  assign op_valid_o = op_evict || op_finish || op_fill;

  logic op_take;
  logic op_take_evict;
  logic op_take_fill;

  assign op_take = op_valid_o && op_ready_i;
  assign op_take_evict = op_take && op_evict;
  assign op_take_fill = op_take && !op_evict && !op_finish;

  // OP RESPONSES
  // rtag[6] marks the end of a clean; the other responses name an MSHR and a kind.
  logic [         1:0] rsp_kind;
  logic [MshrSelW-1:0] rsp_mshr;
  logic                rsp_line;
  logic                rsp_finish;

  assign rsp_kind   = op_rsp_i.rtag[1:0];
  assign rsp_mshr   = op_rsp_i.rtag[2+:MshrSelW];
  assign rsp_finish = op_rsp_valid_i && op_rsp_i.rtag[6];
  assign rsp_line   = op_rsp_valid_i && !op_rsp_i.rtag[6];

  // READ ADDRESS
  logic [   Mshrs-1:0] ar_want;
  logic [MshrSelW-1:0] ar_pick;

  // Memory never sees a read of a line whose write-back is still outstanding.
  function automatic logic wb_conflict(logic [TagW-1:0] tag, logic [BankSetW-1:0] set);
    return wb_valid_q && (wb_tag_q == tag) && (wb_set_q == set);
  endfunction

  always_comb begin
    ar_pick = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      ar_want[m] = valid_q[m] && ar_wait_q[m] && !(uncached_q[m] && write_q[m]) &&
          !wb_conflict(tag_q[m], set_q[m]);
      if (ar_want[m]) begin
        ar_pick = MshrSelW'(m);
      end
    end
  end

  assign ar_valid_o = |ar_want;
  assign ar_mshr_o = ar_pick;
  assign ar_line_o = !uncached_q[ar_pick];
  assign ar_addr_o = uncached_q[ar_pick] ? (line_addr(
      tag_q[ar_pick], set_q[ar_pick]
  ) | (PaddrW'(row_q[ar_pick]) << RowOffsetW)) : line_addr(
      tag_q[ar_pick], set_q[ar_pick]
  );

  // WRITE ADDRESS
  // The write-back line goes first; an MSHR's write waits for a write-back of its line. A non-cacheable
  // store and the merged stores of a failed refill share the bank's ID 8+b, so one is in flight at a time.
  logic [   Mshrs-1:0] has_stores;
  logic [   Mshrs-1:0] flush_want;
  logic [   Mshrs-1:0] aw_want;
  logic [MshrSelW-1:0] aw_pick;
  logic                aw_wb;
  logic                writer_busy_q;
  logic [MshrSelW-1:0] writer_q;

  always_comb begin
    aw_pick = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      has_stores[m] = |{mask_q[m][0], mask_q[m][1]};
      flush_want[m] = valid_q[m] && !uncached_q[m] && error_q[m] && data_q[m] && !open_q[m]
          && has_stores[m] && !flush_sent_q[m] && !capture_hit[m];
      aw_want[m] = ((valid_q[m] && uncached_q[m] && write_q[m] && ar_wait_q[m]) || flush_want[m])
          && !writer_busy_q && !wb_conflict(tag_q[m], set_q[m]);
      if (aw_want[m]) begin
        aw_pick = MshrSelW'(m);
      end
    end
  end

  assign aw_wb = wb_valid_q && wb_copied && !wb_aw_q;
  assign aw_valid_o = aw_wb || (|aw_want);
  assign aw_store_o = !aw_wb;
  assign aw_line_o = aw_wb || !uncached_q[aw_pick];
  assign aw_addr_o = aw_wb ? line_addr(
      wb_tag_q, wb_set_q
  ) : (line_addr(
      tag_q[aw_pick], set_q[aw_pick]
  ) | (PaddrW'(row_q[aw_pick] && uncached_q[aw_pick]) << RowOffsetW));

  logic aw_take_mshr;

  assign aw_take_mshr = aw_valid_o && !aw_wb && aw_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writer_busy_q <= 1'b0;
    end else if (aw_take_mshr) begin
      writer_busy_q <= 1'b1;
    end else if (b_valid_i && b_store_i) begin
      writer_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take_mshr) begin
      writer_q <= aw_pick;
    end
  end

  // The one non-cacheable store of the bank
  logic [MshrSelW-1:0] store_mshr;

  always_comb begin
    store_mshr = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (valid_q[m] && uncached_q[m] && write_q[m]) begin
        store_mshr = MshrSelW'(m);
      end
    end
  end

  assign wb_row_o = wb_data_q;

  // An uncorrectable word is sent with its strobes off, so memory keeps its older copy of those bytes.
  always_comb begin
    for (int row = 0; row < RowsPerLine; row++) begin
      for (int word = 0; word < WordsPerRow; word++) begin
        wb_strb_o[row][word*WordBytes+:WordBytes] = {WordBytes{!wb_poison_q[row][word]}};
      end
    end
  end

  // A store's one beat is its own row; a failed refill writes both rows under their masks.
  assign store_data_o[0] = buffer_q[writer_q][uncached_q[writer_q]?row_q[writer_q] : 1'b0];
  assign store_strb_o[0] = mask_q[writer_q][uncached_q[writer_q]?row_q[writer_q] : 1'b0];
  assign store_data_o[1] = buffer_q[writer_q][1];
  assign store_strb_o[1] = mask_q[writer_q][1];

  // ANSWERS
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      answerable_o[m] = valid_q[m] && data_q[m] && (uncached_q[m] || !open_q[m]) && !capture_hit[m];
      answer_error_o[m] = error_q[m];
    end
  end

  assign buffer_row_o = buffer_q;
  assign store_done_o = valid_q[store_mshr] && uncached_q[store_mshr] && write_q[store_mshr]
      && store_b_q[store_mshr];
  assign store_error_o = error_q[store_mshr];
  assign store_rtag_o = rtag_q[store_mshr];

  // MSHR UPDATE
  logic [Mshrs-1:0] release_mshr;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      if (uncached_q[m]) begin
        release_mshr[m] = valid_q[m] && (write_q[m]
            ? (store_b_q[m] && store_taken_i && (store_mshr == MshrSelW'(m)))
            : (data_q[m] && !loads_pending_i[m]));
      end else begin
        release_mshr[m] = valid_q[m] && filled_q[m] && !loads_pending_i[m]
            && !(error_q[m] && has_stores[m] && !store_b_q[m]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      open_q    <= '0;
      uncached_q <= '0;
      write_q   <= '0;
      loads_q   <= '0;
      ar_wait_q <= '0;
      beat_q    <= '0;
      data_q    <= '0;
      error_q   <= '0;
      copy_q    <= '0;
      fill0_q   <= '0;
      fill1_q   <= '0;
      filled_q  <= '0;
      store_b_q <= '0;
      flush_sent_q <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        // Allocation
        if (claim_hit[m] && claim.alloc) begin
          valid_q[m]      <= 1'b1;
          open_q[m]       <= !claim.uncached;
          uncached_q[m]   <= claim.uncached;
          write_q[m]      <= claim.write;
          loads_q[m]      <= !claim.write;
          ar_wait_q[m]    <= 1'b1;
          beat_q[m]       <= 1'b0;
          data_q[m]       <= 1'b0;
          error_q[m]      <= 1'b0;
          copy_q[m]       <= claim_dirty;
          fill0_q[m]      <= 1'b0;
          fill1_q[m]      <= 1'b0;
          filled_q[m]     <= 1'b0;
          store_b_q[m]    <= 1'b0;
          flush_sent_q[m] <= 1'b0;
        end else if (release_mshr[m]) begin
          valid_q[m] <= 1'b0;
          open_q[m]  <= 1'b0;
        end else if (valid_q[m]) begin
          if (claim_hit[m] && !claim.write) begin
            loads_q[m] <= 1'b1;
          end

          // Address sent
          if ((ar_valid_o && ar_ready_i && (ar_pick == MshrSelW'(m)))
              || (aw_valid_o && !aw_wb && aw_ready_i && (aw_pick == MshrSelW'(m)))) begin
            ar_wait_q[m] <= 1'b0;
          end

          // Refill or non-cacheable read data
          if (r_valid_i && (r_mshr_i == MshrSelW'(m))) begin
            beat_q[m] <= !beat_q[m];
            if (r_error_i) begin
              error_q[m] <= 1'b1;
            end
            if (r_last_i) begin
              data_q[m] <= 1'b1;
            end
          end

          // Merged stores of a failed refill sent
          if (aw_take_mshr && (aw_pick == MshrSelW'(m)) && !uncached_q[m]) begin
            flush_sent_q[m] <= 1'b1;
          end

          // The MSHR's write answered by memory
          if (b_valid_i && b_store_i && writer_busy_q && (writer_q == MshrSelW'(m))) begin
            store_b_q[m] <= 1'b1;
            if (uncached_q[m]) begin
              error_q[m] <= b_error_i;
            end
          end

          // Copy-out of the victim done
          if (copy_q[m] && wb_copied && (wb_owner_q == MshrSelW'(m))) begin
            copy_q[m] <= 1'b0;
          end

          // Closed once memory data is in and the victim is out; the fill reads the buffer after this.
          if (open_q[m] && data_q[m] && !copy_q[m]) begin
            open_q[m] <= 1'b0;
          end

          // Fill ops
          if (op_take_fill && (op_mshr == MshrSelW'(m))) begin
            if (op_fill_row) begin
              fill1_q[m] <= 1'b1;
            end else begin
              fill0_q[m] <= 1'b1;
            end
          end
          if (rsp_line && (rsp_kind == KindFill1) && (rsp_mshr == MshrSelW'(m))) begin
            filled_q[m] <= 1'b1;
          end
        end
      end
    end
  end

  // LINE BUFFERS
  // A store merges its bytes and marks them; memory data lands only under unmarked bytes.
  logic r_row;

  assign r_row = beat_q[r_mshr_i];

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Mshrs; m++) begin
      if (claim_hit[m] && claim.alloc) begin
        tag_q[m]  <= claim.tag;
        set_q[m]  <= claim.bank_set;
        way_q[m]  <= claim.victim_way;
        row_q[m]  <= claim.row;
        rtag_q[m] <= claim.rtag;
      end
      for (int row = 0; row < RowsPerLine; row++) begin
        for (int lane = 0; lane < RowBytes; lane++) begin
          if (capture_hit[m] && capture_write_q && (capture_row_q == 1'(row))
              && capture_strb_q[lane]) begin
            buffer_q[m][row][lane*8+:8] <= capture_data_q[lane*8+:8];
          end else if (r_valid_i && (r_mshr_i == MshrSelW'(m))
                       && (uncached_q[m] ? (row_q[m] == 1'(row)) : (r_row == 1'(row)))
                       && !mask_q[m][row][lane]) begin
            buffer_q[m][row][lane*8+:8] <= r_data_i[lane*8+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int m = 0; m < Mshrs; m++) begin
        for (int row = 0; row < RowsPerLine; row++) begin
          mask_q[m][row] <= '0;
        end
      end
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        for (int row = 0; row < RowsPerLine; row++) begin
          if (capture_hit[m] && capture_alloc_q) begin
            mask_q[m][row] <= (capture_write_q && (capture_row_q == 1'(row))) ? capture_strb_q : '0;
          end else if (capture_hit[m] && capture_write_q && (capture_row_q == 1'(row))) begin
            mask_q[m][row] <= mask_q[m][row] | capture_strb_q;
          end
        end
      end
    end
  end

  // WRITE-BACK LINE UPDATE
  // A clean's line is released once its write response and its end op have both come back.
  logic wb_b_q;
  logic wb_b_seen;
  logic wb_release;

  assign wb_b_seen  = wb_b_q || (b_valid_i && !b_store_i);
  assign wb_release = wb_valid_q && wb_b_seen && (!wb_maint_q || wb_finished_q || rsp_finish);
  // A write-back for the reconfiguration walk is not the maintenance engine's
  logic wb_walk_q;

  assign maint_done_o = wb_release && wb_maint_q && !wb_walk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_valid_q    <= 1'b0;
      wb_issued_q   <= '0;
      wb_read_q     <= '0;
      wb_aw_q       <= 1'b0;
      wb_b_q        <= 1'b0;
      wb_maint_q    <= 1'b0;
      wb_drop_q     <= 1'b0;
      wb_finish_q   <= 1'b0;
      wb_finished_q <= 1'b0;
      wb_walk_q     <= 1'b0;
    end else begin
      if (wb_take) begin
        wb_valid_q    <= 1'b1;
        wb_issued_q   <= '0;
        wb_read_q     <= '0;
        wb_aw_q       <= 1'b0;
        wb_b_q        <= 1'b0;
        wb_maint_q    <= claim_clean;
        wb_walk_q     <= claim.rtag[ReqTagW-1];
        wb_drop_q     <= claim.drop;
        wb_finish_q   <= 1'b0;
        wb_finished_q <= 1'b0;
      end else if (wb_release) begin
        wb_valid_q <= 1'b0;
        wb_maint_q <= 1'b0;
      end else begin
        if (op_take_evict) begin
          wb_issued_q[op_evict_row] <= 1'b1;
        end
        if (rsp_line && (rsp_kind inside {KindEvict0, KindEvict1})) begin
          wb_read_q[rsp_kind[0]] <= 1'b1;
        end
        if (aw_valid_o && aw_wb && aw_ready_i) begin
          wb_aw_q <= 1'b1;
        end
        if (b_valid_i && !b_store_i) begin
          wb_b_q <= 1'b1;
        end
        if (op_take && op_finish && !op_evict) begin
          wb_finish_q <= 1'b1;
        end
        if (rsp_finish) begin
          wb_finished_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_take) begin
      wb_tag_q   <= claim.victim.tag;
      wb_set_q   <= claim.bank_set;
      wb_way_q   <= claim.victim_way;
      wb_owner_q <= claim.mshr;
    end
    if (rsp_line && (rsp_kind inside {KindEvict0, KindEvict1})) begin
      wb_data_q[rsp_kind[0]]   <= op_rsp_i.data;
      wb_poison_q[rsp_kind[0]] <= (op_rsp_i.resp == BrspEcc) ? op_rsp_i.poison : '0;
    end
  end

  // ERROR EVENTS
  // A refill or non-cacheable read is reported at its last beat, a store or write-back at its response.
  // A read and a write can end in the same cycle, so each has its own output.
  assign read_error_o = r_valid_i && r_last_i && (r_error_i || error_q[r_mshr_i]);
  assign read_error_addr_o = line_addr(tag_q[r_mshr_i], set_q[r_mshr_i]);
  assign write_error_o = b_valid_i && b_error_i;
  assign write_error_addr_o = b_store_i ? line_addr(
      tag_q[writer_q], set_q[writer_q]
  ) : line_addr(
      wb_tag_q, wb_set_q
  );

  // WRITE-BACK LINE FOR MAINTENANCE
  assign pipe.wb_tag = wb_tag_q;
  assign pipe.wb_set = wb_set_q;
  assign pipe.wb_way = wb_way_q;

  logic unused_rsp;
  assign unused_rsp = ^{op_rsp_i.requester, op_rsp_i.rtag[ReqTagW-1:7],
                        op_rsp_i.rtag[5:2+MshrSelW]};

endmodule
