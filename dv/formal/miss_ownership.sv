// Formal wrapper of one bank's T2 decode and miss slice: one MSHR a line, and a way under refill or write-back stays EVICTING.
module miss_ownership
  import scn_pkg::*;
#(
    parameter bit Poison = 1'b0,  // tag entries may turn uncorrectable
    parameter bit Induction = 1'b0  // only the properties that close by induction
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag set taken at reset, and uncorrectable entries
    input tag_payload_t [NumWays-1:0] init_i,
    input logic         [NumWays-1:0] poison_i,

    // Ops offered to T2 besides the slice's own
    input logic                      valid_i,
    input requester_e                requester_i,
    input bank_op_e                  op_i,
    input logic                      cached_i,
    input logic                      uncached_i,
    input logic       [         2:0] tag_i,
    input logic       [    WayW-1:0] way_i,
    input logic                      row_i,
    input logic       [RowBytes-1:0] strb_i,
    input logic       [         7:0] data_i,
    input logic       [ ReqTagW-1:0] rtag_i,

    // Event unit answers
    input logic                    slot_grant_i,
    input logic                    slot_none_free_i,
    input logic [CounterSlotW-1:0] slot_granted_i,
    input logic                    busy_i,
    input logic                    xfer_grant_i,
    input logic                    follow_grant_i,
    input logic                    follow_pending_i,

    // Reconfiguration block
    input logic            block_valid_i,
    input logic [WayW-1:0] block_way_i,

    // Bank op port, memory and core answers
    input logic                    op_ready_i,
    input logic                    ar_ready_i,
    input logic                    r_valid_i,
    input logic [    MshrSelW-1:0] r_mshr_i,
    input logic [             1:0] r_sample_i,
    input logic                    r_error_i,
    input logic                    aw_ready_i,
    input logic                    b_valid_i,
    input logic                    b_store_i,
    input logic                    b_error_i,
    input logic [MshrsPerBank-1:0] loads_pending_i,
    input logic                    store_taken_i
);

  localparam int unsigned Mshrs = MshrsPerBank;

  scn_miss_bank_if pipe ();

  // T2 REQUEST
  // A slice op that the port takes enters T2 in place of an offered op.
  logic       op_valid;
  bank_req_t  op_req;
  logic       op_take;
  logic       t2_valid;
  requester_e t2_requester;
  bank_req_t  t2_req;

  assign op_take = op_valid && op_ready_i;

  always_comb begin
    if (op_take) begin
      t2_valid     = 1'b1;
      t2_requester = ReqMiss;
      t2_req       = op_req;
    end else begin
      t2_valid        = valid_i;
      t2_requester    = requester_i;
      t2_req          = '0;
      t2_req.op       = op_i;
      t2_req.cached   = cached_i;
      t2_req.uncached = uncached_i;
      t2_req.tag      = TagW'(tag_i);
      t2_req.way      = way_i;
      t2_req.row      = row_i;
      t2_req.strb     = strb_i;
      t2_req.data     = {WordsPerRow{WordW'(data_i)}};
      t2_req.rtag     = rtag_i;
    end
  end

  // TAG SET, one set of the bank, written as T2 decides
  tag_payload_t [NumWays-1:0] payload_q;
  logic         [  PlruW-1:0] plru_q;
  logic                       nack;
  data_op_t                   data_op;
  tag_payload_t               meta;
  logic                       change;
  logic                       heal;
  logic         [   WayW-1:0] way;
  logic                       touch;
  logic         [  PlruW-1:0] plru_next;
  logic                       claim;
  miss_claim_t                claim_info;
  logic         [NumWays-1:0] match;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      match[w] = (payload_q[w].state inside {StClean, StDirty, StEvicting}) && (payload_q[w].tag == t2_req.tag);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  scn_tag_decode #(
      .Spm (1'b0),
      .Bank(0)
  ) u_decode (
      .valid_i            (t2_valid),
      .requester_i        (t2_requester),
      .req_i              (t2_req),
      .tile_id_i          ('0),
      .payload_i          (payload_q),
      .match_i            (match),
      .poison_i           (Poison ? poison_i : '0),
      .pending_add_valid_i('0),
      .pending_add_slot_i ('0),
      .slot_grant_i       (slot_grant_i),
      .slot_none_free_i   (slot_none_free_i),
      .slot_granted_i     (slot_granted_i),
      .busy_i             (busy_i),
      .xfer_grant_i       (xfer_grant_i),
      .follow_grant_i     (follow_grant_i),
      .follow_pending_i   (follow_pending_i),
      .mshr_i             (pipe.view),
      .wb_free_i          (pipe.wb_free),
      .wb_tag_i           (pipe.wb_tag),
      .wb_set_i           (pipe.wb_set),
      .wb_way_i           (pipe.wb_way),
      .blocked_i          (pipe.blocked_ways),
      .plru_i             (plru_q),
      .slot_claim_o       (),
      .slot_line_o        (),
      .xfer_claim_o       (),
      .slot_free_o        (),
      .slot_freed_o       (),
      .slot_denied_o      (),
      .follow_claim_o     (),
      .follow_push_o      (),
      .follow_record_o    (),
      .follow_release_o   (),
      .claim_o            (claim),
      .claim_info_o       (claim_info),
      .touch_o            (touch),
      .plru_o             (plru_next),
      .nack_o             (nack),
      .data_op_o          (data_op),
      .meta_o             (meta),
      .change_o           (change),
      .heal_o             (heal),
      .way_o              (way),
      .refused_o          (),
      .refused_addr_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pipe.claim       = claim;
  assign pipe.claim_info  = claim_info;
  assign pipe.blocked_set = t2_req.bank_set;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      payload_q <= init_i;
      plru_q    <= '0;
    end else begin
      if (change) begin
        payload_q[way] <= meta;
      end
      if (touch) begin
        plru_q <= plru_next;
      end
    end
  end

  // MISS SLICE
  logic                     ar_valid;
  logic      [MshrSelW-1:0] ar_mshr;
  logic      [  PaddrW-1:0] ar_addr;
  logic                     ar_line;
  logic                     aw_valid;
  logic                     aw_store;
  logic                     aw_line;
  logic      [  PaddrW-1:0] aw_addr;
  logic      [    RowW-1:0] wb_row           [RowsPerLine];
  logic      [RowBytes-1:0] wb_strb          [RowsPerLine];
  logic      [    RowW-1:0] store_data       [RowsPerLine];
  logic      [RowBytes-1:0] store_strb       [RowsPerLine];
  logic      [   Mshrs-1:0] answerable;
  logic      [   Mshrs-1:0] answer_error;
  logic      [    RowW-1:0] buffer_row       [      Mshrs] [RowsPerLine];
  logic                     store_done;
  logic                     store_error;
  logic      [ ReqTagW-1:0] store_rtag;
  logic                     maint_done;
  logic                     read_error;
  logic      [  PaddrW-1:0] read_error_addr;
  logic                     write_error;
  logic      [  PaddrW-1:0] write_error_addr;
  logic                     rsp_valid_q;
  logic                     r_last;
  bank_rsp_t                rsp_q;

  scn_miss_slice #(
      .Bank(0)
  ) u_slice (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pipe              (pipe),
      .block_valid_i     (block_valid_i),
      .block_way_i       (block_way_i),
      .block_set_i       ('0),
      .block_set_mask_i  ('0),
      .op_valid_o        (op_valid),
      .op_ready_i        (op_ready_i),
      .op_req_o          (op_req),
      .op_rsp_valid_i    (rsp_valid_q),
      .op_rsp_i          (rsp_q),
      .ar_valid_o        (ar_valid),
      .ar_ready_i        (ar_ready_i),
      .ar_mshr_o         (ar_mshr),
      .ar_addr_o         (ar_addr),
      .ar_line_o         (ar_line),
      .r_valid_i         (r_valid_i),
      .r_mshr_i          (r_mshr_i),
      .r_data_i          (AxiDataW'(r_sample_i)),
      .r_last_i          (r_last),
      .r_error_i         (r_error_i),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready_i),
      .aw_store_o        (aw_store),
      .aw_line_o         (aw_line),
      .aw_addr_o         (aw_addr),
      .wb_row_o          (wb_row),
      .wb_strb_o         (wb_strb),
      .store_data_o      (store_data),
      .store_strb_o      (store_strb),
      .b_valid_i         (b_valid_i),
      .b_store_i         (b_store_i),
      .b_error_i         (b_error_i),
      .answerable_o      (answerable),
      .answer_error_o    (answer_error),
      .loads_pending_i   (loads_pending_i),
      .buffer_row_o      (buffer_row),
      .store_done_o      (store_done),
      .store_error_o     (store_error),
      .store_rtag_o      (store_rtag),
      .store_taken_i     (store_taken_i),
      .maint_done_o      (maint_done),
      .read_error_o      (read_error),
      .read_error_addr_o (read_error_addr),
      .write_error_o     (write_error),
      .write_error_addr_o(write_error_addr)
  );

  // The data bank answers a slice op one cycle after T2.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= op_take && (data_op.resp != BrspMiss);
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q.requester <= ReqMiss;
    rsp_q.rtag      <= data_op.rtag;
    rsp_q.resp      <= data_op.resp;
    rsp_q.data      <= '0;
  end

  // ENVIRONMENT
  // The first cycle is in reset, which loads any tag set without EVICTING ways or two copies of a
  // line, with tags below eight. Every op is on set 0 of bank 0. The slice's own fill and
  // copy-out ops come only from the slice. Maintenance ops come through the miss unit, and only a
  // clean or invalidate names its line by address. Memory answers only reads and writes in flight, a
  // line in two beats and a single beat alone, and the core takes only a finished store.
  logic             started_q = 1'b0;
  logic [Mshrs-1:0] reading_q;
  logic [Mshrs-1:0] line_q;
  logic [Mshrs-1:0] beat_q;
  logic             wb_writing_q;
  logic             store_writing_q;

  assign r_last = !line_q[r_mshr_i] || beat_q[r_mshr_i];

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      reading_q       <= '0;
      beat_q          <= '0;
      wb_writing_q    <= 1'b0;
      store_writing_q <= 1'b0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        if (ar_valid && ar_ready_i && (ar_mshr == MshrSelW'(m))) begin
          reading_q[m] <= 1'b1;
          line_q[m]    <= ar_line;
          beat_q[m]    <= 1'b0;
        end else if (r_valid_i && (r_mshr_i == MshrSelW'(m))) begin
          beat_q[m] <= !r_last;
          if (r_last) begin
            reading_q[m] <= 1'b0;
          end
        end
      end
      if (aw_valid && aw_ready_i && !aw_store) begin
        wb_writing_q <= 1'b1;
      end else if (b_valid_i && !b_store_i) begin
        wb_writing_q <= 1'b0;
      end
      if (aw_valid && aw_ready_i && aw_store) begin
        store_writing_q <= 1'b1;
      end else if (b_valid_i && b_store_i) begin
        store_writing_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      for (int w = 0; w < NumWays; w++) begin
        assume (init_i[w].state != StEvicting);
        assume (state_locked(init_i[w].state) || (init_i[w].tag < TagW'(8)));
        for (int other = 0; other < w; other++) begin
          assume (!((init_i[w].state inside {StClean, StDirty})
                    && (init_i[other].state inside {StClean, StDirty})
                    && (init_i[w].tag == init_i[other].tag)));
        end
      end
    end else begin
      assume (!(op_i inside {BopFill, BopEvictRead}));
      assume ((op_i != BopMaint) || ((requester_i == ReqMiss) && (!cached_i
              || (maint_op_e'(data_i[StateW-1:0]) inside {MaintClean, MaintInvalidate, MaintCleanInvalidate}))));
      assume (!r_valid_i || reading_q[r_mshr_i]);
      assume (!b_valid_i || (b_store_i ? store_writing_q : wb_writing_q));
      assume (!store_taken_i || store_done);
    end
  end

  // PROPERTIES
  // One MSHR a line and a fill after its copy-out close by induction with the invariants below. The
  // ownership of ways is proved to a bound, by the tasks without Induction.
  logic [   Mshrs-1:0] refilling;
  logic                fill_answer;
  logic [MshrSelW-1:0] fill_answer_mshr;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      refilling[m] = u_slice.valid_q[m] && !u_slice.uncached_q[m] && !u_slice.fill1_q[m];
    end
  end

  // Op tags as the slice sets them: the end of a clean, else an MSHR and a kind
  localparam int unsigned FinishTagBit = 6;
  localparam logic [1:0] KindFill1 = 2'd3;

  assign fill_answer = rsp_valid_q && !rsp_q.rtag[FinishTagBit] && (rsp_q.rtag[1:0] == KindFill1);
  assign fill_answer_mshr = rsp_q.rtag[2+:MshrSelW];

  always_comb begin
    if (started_q && rst_ni) begin
      // One MSHR a line
      assert (!(u_slice.valid_q[0] && u_slice.valid_q[1] && (u_slice.tag_q[0] == u_slice.tag_q[1])
                && (u_slice.set_q[0] == u_slice.set_q[1])));

      // A fill follows the copy-out of its victim
      if (op_take && (op_req.op == BopFill) && !op_req.owner[FillStateBit]) begin
        assert (!u_slice.copy_q[op_req.rtag[2+:MshrSelW]]);
      end

      // Merged stores stay in the line the row 1 fill installs DIRTY, or in a write memory has answered, and
      // that fill rewrites an uncorrectable entry of its way
      if (op_take && (op_req.op == BopFill) && !op_req.owner[FillStateBit] && op_req.row) begin
        if (u_slice.has_stores[op_req.rtag[2+:MshrSelW]]) begin
          assert (op_req.owner[FillDirtyBit]
                  && (op_req.owner[FillDropBit] == u_slice.error_q[op_req.rtag[2+:MshrSelW]]));
        end
        if (Poison && poison_i[op_req.way]) begin
          assert (heal);
        end
      end
      for (int m = 0; m < Mshrs; m++) begin
        if (u_slice.release_mshr[m] && !u_slice.uncached_q[m] && u_slice.has_stores[m]) begin
          assert (u_slice.filled_q[m] && (!u_slice.error_q[m] || u_slice.store_b_q[m]));
        end
      end

      // Invariants, as the miss slice checker asserts them, and the answer of a row 1 fill
      for (int m = 0; m < Mshrs; m++) begin
        if (u_slice.copy_q[m]) begin
          assert (u_slice.valid_q[m] && u_slice.open_q[m] && !u_slice.uncached_q[m]);
        end
        if (u_slice.valid_q[m] && !u_slice.uncached_q[m] && (u_slice.fill0_q[m] || u_slice.fill1_q[m])) begin
          assert (!u_slice.open_q[m]);
        end
        if (u_slice.valid_q[m] && u_slice.filled_q[m]) begin
          assert (u_slice.fill1_q[m]);
        end
        if (fill_answer && (fill_answer_mshr == MshrSelW'(m))) begin
          assert (u_slice.valid_q[m] && !u_slice.uncached_q[m] && u_slice.fill1_q[m]
                  && !u_slice.filled_q[m]);
        end
      end

      if (!Induction) begin
        // One refill a way
        assert (!(refilling[0] && refilling[1] && (u_slice.way_q[0] == u_slice.way_q[1])));

        // A way under refill or copy-out stays EVICTING, so it is never a victim nor converted
        for (int m = 0; m < Mshrs; m++) begin
          if (refilling[m]) begin
            assert (payload_q[u_slice.way_q[m]].state == StEvicting);
          end
        end
        if (u_slice.wb_valid_q && !(&u_slice.wb_read_q)) begin
          assert (payload_q[u_slice.wb_way_q].state == StEvicting);
        end

        // Fills and copy-out reads meet their reserved way
        if (op_take) begin
          assert (payload_q[op_req.way].state == StEvicting);
        end
      end
    end
  end

endmodule
