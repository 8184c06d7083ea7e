// Miss unit of the cache build: MSHRs, write-back lines, answers to the core and the memory port.
module scn_miss
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // TAG PIPES
    scn_miss_bank_if.miss pipes[NumBanks],

    // BANK OPS, shared with the reconfiguration walk
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp,
    scn_bank_req_if.xbar      walk_req,
    scn_bank_rsp_if.xbar      walk_rsp,

    // RECONFIGURATION BLOCK
    input logic            block_valid_i,
    input logic [WayW-1:0] block_way_i,
    input logic [SetW-1:0] block_set_i,
    input logic [SetW-1:0] block_set_mask_i,

    // MAINTENANCE COMMAND AND STATUS
    input  logic              maint_start_i,
    input  logic              maint_clean_i,
    input  logic              maint_invalidate_i,
    input  logic              maint_set_way_i,
    input  logic [  WayW-1:0] maint_way_i,
    input  logic [PaddrW-1:0] maint_addr_i,
    output logic              maint_busy_o,
    output logic              maint_done_o,
    output logic              maint_refused_o,

    // CORE PORT ANSWERS
    scn_miss_rsp_if.miss core_rsp,

    // NI-OUT DRAM BURSTS
    scn_dma_if.mem dma,

    // ERROR LOG
    scn_err_if.reporter read_err,
    scn_err_if.reporter write_err,

    // MEMORY PORT
    output logic [  MemIdW-1:0] m_axi_awid,
    output logic [  PaddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  MemIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  MemIdW-1:0] m_axi_arid,
    output logic [  PaddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  MemIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned Mshrs = MshrsPerBank;
  localparam int unsigned LoadSlots = 16;  // the core port's read slots
  localparam int unsigned LoadSlotW = $clog2(LoadSlots);
  localparam int unsigned WalkBit = ReqTagW - 1;
  localparam int unsigned MaintBit = ReqTagW - 2;  // maintenance: engine op, or the end of a clean
  localparam int unsigned Requesters = NumBanks + 2;  // slices, the walk, the maintenance engine
  localparam int unsigned WriteOrderDepth = NumMshrs;
  localparam int unsigned WriteOrderPtrW = $clog2(WriteOrderDepth);
  localparam int unsigned WriteOrderCountW = $clog2(WriteOrderDepth + 1);
  localparam int unsigned StoreIdBase = NumBanks;  // write IDs: 0-7 write-back lines, 8-15 stores

  // SLICE SIGNALS
  logic                     op_valid        [NumBanks];
  logic                     op_ready        [NumBanks];
  bank_req_t                op_req          [NumBanks];
  logic                     op_rsp_valid    [NumBanks];
  logic                     ar_valid        [NumBanks];
  logic                     ar_ready        [NumBanks];
  logic      [MshrSelW-1:0] ar_mshr         [NumBanks];
  logic      [  PaddrW-1:0] ar_addr         [NumBanks];
  logic                     ar_line         [NumBanks];
  logic                     r_valid         [NumBanks];
  logic                     aw_valid        [NumBanks];
  logic                     aw_ready        [NumBanks];
  logic                     aw_store        [NumBanks];
  logic                     aw_line         [NumBanks];
  logic      [  PaddrW-1:0] aw_addr         [NumBanks];
  logic      [    RowW-1:0] wb_row          [NumBanks] [RowsPerLine];
  logic      [RowBytes-1:0] wb_strb         [NumBanks] [RowsPerLine];
  logic      [    RowW-1:0] store_data      [NumBanks] [RowsPerLine];
  logic      [RowBytes-1:0] store_strb      [NumBanks] [RowsPerLine];
  logic                     b_valid         [NumBanks];
  logic      [   Mshrs-1:0] answerable      [NumBanks];
  logic      [   Mshrs-1:0] answer_error    [NumBanks];
  logic      [   Mshrs-1:0] loads_pending   [NumBanks];
  logic      [    RowW-1:0] buffer_row      [NumBanks] [      Mshrs] [RowsPerLine];
  logic                     store_done      [NumBanks];
  logic                     store_error     [NumBanks];
  logic      [ ReqTagW-1:0] store_rtag      [NumBanks];
  logic                     store_taken     [NumBanks];
  logic      [NumBanks-1:0] read_error;
  logic      [  PaddrW-1:0] read_error_addr [NumBanks];
  logic      [NumBanks-1:0] write_error;
  logic      [  PaddrW-1:0] write_error_addr[NumBanks];
  logic                     slice_maint_done[NumBanks];

  // AXI MASTER SIGNALS
  logic                     miss_ar_valid;
  logic                     miss_ar_ready;
  logic      [   MshrW-1:0] miss_ar_id;
  logic      [  PaddrW-1:0] miss_ar_addr;
  logic      [ AxiLenW-1:0] miss_ar_len;
  logic                     miss_ar_cached;
  logic                     miss_aw_valid;
  logic                     miss_aw_ready;
  logic      [   MshrW-1:0] miss_aw_id;
  logic      [  PaddrW-1:0] miss_aw_addr;
  logic      [ AxiLenW-1:0] miss_aw_len;
  logic                     miss_aw_cached;
  logic                     miss_w_valid;
  logic                     miss_w_ready;
  logic      [AxiDataW-1:0] miss_w_data;
  logic      [AxiStrbW-1:0] miss_w_strb;
  logic                     miss_w_last;
  logic                     miss_r_valid;
  logic      [   MshrW-1:0] miss_r_id;
  logic      [AxiDataW-1:0] miss_r_data;
  logic                     miss_r_last;
  logic                     miss_r_error;
  logic                     miss_b_valid;
  logic      [   MshrW-1:0] miss_b_id;
  logic                     miss_b_error;

  // RESPONSE ROUTING
  // Answers the tag pipes sent here for waiting loads carry BrspMiss and are dropped.
  logic                     own_rsp;
  logic                     walk_rsp_hit;

  assign bank_rsp.ready = 1'b1;
  logic engine_rsp;
  logic maint_rsp;

  assign maint_rsp = bank_rsp.rsp.rtag[MaintBit] && (bank_rsp.rsp.rtag[1:0] == 2'b00);
  assign own_rsp = bank_rsp.valid && (bank_rsp.rsp.resp != BrspMiss) && !bank_rsp.rsp.rtag[WalkBit]
      && !maint_rsp;
  assign engine_rsp = bank_rsp.valid && (bank_rsp.rsp.resp != BrspMiss) && !bank_rsp.rsp.rtag[WalkBit]
      && maint_rsp;
  assign walk_rsp_hit = bank_rsp.valid && (bank_rsp.rsp.resp != BrspMiss)
      && bank_rsp.rsp.rtag[WalkBit];

  assign walk_rsp.valid = walk_rsp_hit;

  always_comb begin
    walk_rsp.rsp = bank_rsp.rsp;
    walk_rsp.rsp.rtag[WalkBit] = 1'b0;
  end

  logic unused_walk_ready;
  assign unused_walk_ready = walk_rsp.ready;

  // SLICES
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_slice
    assign op_rsp_valid[bank] = own_rsp && (bank_rsp.rsp.rtag[3+:BankW] == BankW'(bank));
    assign r_valid[bank] = miss_r_valid && (miss_r_id[MshrW-1:MshrSelW] == BankW'(bank));
    assign b_valid[bank] = miss_b_valid && (miss_b_id[BankW-1:0] == BankW'(bank));

    scn_miss_slice #(
        .Bank(bank)
    ) u_slice (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .pipe              (pipes[bank]),
        .block_valid_i     (block_valid_i),
        .block_way_i       (block_way_i),
        .block_set_i       (block_set_i),
        .block_set_mask_i  (block_set_mask_i),
        .op_valid_o        (op_valid[bank]),
        .op_ready_i        (op_ready[bank]),
        .op_req_o          (op_req[bank]),
        .op_rsp_valid_i    (op_rsp_valid[bank]),
        .op_rsp_i          (bank_rsp.rsp),
        .ar_valid_o        (ar_valid[bank]),
        .ar_ready_i        (ar_ready[bank]),
        .ar_mshr_o         (ar_mshr[bank]),
        .ar_addr_o         (ar_addr[bank]),
        .ar_line_o         (ar_line[bank]),
        .r_valid_i         (r_valid[bank]),
        .r_mshr_i          (miss_r_id[MshrSelW-1:0]),
        .r_data_i          (miss_r_data),
        .r_last_i          (miss_r_last),
        .r_error_i         (miss_r_error),
        .aw_valid_o        (aw_valid[bank]),
        .aw_ready_i        (aw_ready[bank]),
        .aw_store_o        (aw_store[bank]),
        .aw_line_o         (aw_line[bank]),
        .aw_addr_o         (aw_addr[bank]),
        .wb_row_o          (wb_row[bank]),
        .wb_strb_o         (wb_strb[bank]),
        .store_data_o      (store_data[bank]),
        .store_strb_o      (store_strb[bank]),
        .b_valid_i         (b_valid[bank]),
        .b_store_i         (miss_b_id[BankW]),
        .b_error_i         (miss_b_error),
        .answerable_o      (answerable[bank]),
        .answer_error_o    (answer_error[bank]),
        .loads_pending_i   (loads_pending[bank]),
        .buffer_row_o      (buffer_row[bank]),
        .store_done_o      (store_done[bank]),
        .store_error_o     (store_error[bank]),
        .store_rtag_o      (store_rtag[bank]),
        .store_taken_i     (store_taken[bank]),
        .maint_done_o      (slice_maint_done[bank]),
        .read_error_o      (read_error[bank]),
        .read_error_addr_o (read_error_addr[bank]),
        .write_error_o     (write_error[bank]),
        .write_error_addr_o(write_error_addr[bank])
    );
  end

  // CLAIMS
  // Flat copies of the pipes' claims and views, also read by the bound checker
  logic        [NumBanks-1:0] claim_valid;
  logic        [NumBanks-1:0] claim_alloc;
  logic        [NumBanks-1:0] claim_maint;
  logic        [NumBanks-1:0] claim_write;
  mshr_view_t  [   Mshrs-1:0] claim_view    [NumBanks];
  logic        [MshrSelW-1:0] claim_mshr    [NumBanks];
  logic                       claim_row     [NumBanks];
  logic        [ ReqTagW-1:0] claim_rtag    [NumBanks];
  line_state_e                claim_victim  [NumBanks];
  logic        [ NumWays-1:0] claim_blocked [NumBanks];
  logic        [    WayW-1:0] claim_way     [NumBanks];
  logic                       claim_uncached[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_claim
    assign claim_valid[bank] = pipes[bank].claim;
    assign claim_alloc[bank] = pipes[bank].claim_info.alloc;
    assign claim_write[bank] = pipes[bank].claim_info.write;
    assign claim_maint[bank] = pipes[bank].claim_info.maint;
    assign claim_view[bank] = pipes[bank].view;
    assign claim_mshr[bank] = pipes[bank].claim_info.mshr;
    assign claim_row[bank] = pipes[bank].claim_info.row;
    assign claim_rtag[bank] = pipes[bank].claim_info.rtag;
    assign claim_victim[bank] = pipes[bank].claim_info.victim.state;
    assign claim_blocked[bank] = pipes[bank].blocked_ways;
    assign claim_way[bank] = pipes[bank].claim_info.victim_way;
    assign claim_uncached[bank] = pipes[bank].claim_info.uncached;
  end

  // MAINTENANCE ENGINE
  logic                  engine_valid;
  logic                  engine_ready;
  bank_req_t             engine_req;
  logic      [BankW-1:0] engine_bank;
  logic                  copy_started;
  logic                  copy_done;

  always_comb begin
    copy_started = 1'b0;
    copy_done = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      copy_started |= claim_valid[bank] && claim_maint[bank] && !claim_rtag[bank][WalkBit];
      copy_done |= slice_maint_done[bank];
    end
  end

  scn_miss_maint u_maint (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (maint_start_i),
      .clean_i       (maint_clean_i),
      .invalidate_i  (maint_invalidate_i),
      .set_way_i     (maint_set_way_i),
      .way_i         (maint_way_i),
      .addr_i        (maint_addr_i),
      .busy_o        (maint_busy_o),
      .done_o        (maint_done_o),
      .refused_o     (maint_refused_o),
      .op_valid_o    (engine_valid),
      .op_ready_i    (engine_ready),
      .op_req_o      (engine_req),
      .op_bank_o     (engine_bank),
      .op_rsp_valid_i(engine_rsp),
      .op_rsp_i      (bank_rsp.rsp),
      .copy_started_i(copy_started),
      .copy_done_i   (copy_done)
  );

  // BANK OP ARBITER, slices, the walk and the maintenance engine
  localparam int unsigned GrantW = $clog2(Requesters);
  localparam logic [GrantW-1:0] GrantWalk = GrantW'(NumBanks);
  localparam logic [GrantW-1:0] GrantEngine = GrantW'(NumBanks + 1);

  logic [Requesters-1:0] op_request;
  logic                  op_grant_valid;
  logic [    GrantW-1:0] op_grant;
  logic                  op_take;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      op_request[bank] = op_valid[bank];
    end
    op_request[NumBanks]   = walk_req.valid;
    op_request[NumBanks+1] = engine_valid;
  end

  scn_miss_arbiter #(
      .Width(Requesters)
  ) u_op_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(op_request),
      .take_i   (op_take),
      .valid_o  (op_grant_valid),
      .index_o  (op_grant)
  );

  assign op_take = op_grant_valid && bank_req.ready;
  assign bank_req.valid = op_grant_valid;

  always_comb begin
    if (op_grant == GrantWalk) begin
      bank_req.bank = walk_req.bank;
      bank_req.req = walk_req.req;
      bank_req.req.rtag[WalkBit] = 1'b1;
    end else if (op_grant == GrantEngine) begin
      bank_req.bank = engine_bank;
      bank_req.req = engine_req;
      bank_req.req.rtag = '0;
      bank_req.req.rtag[MaintBit] = 1'b1;
    end else begin
      bank_req.bank = op_grant[BankW-1:0];
      bank_req.req  = op_req[op_grant[BankW-1:0]];
    end
  end

  assign walk_req.ready = op_take && (op_grant == GrantWalk);
  assign engine_ready   = op_take && (op_grant == GrantEngine);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_op_ready
    assign op_ready[bank] = op_take && (op_grant == GrantW'(bank));
  end

  // READ ADDRESS ARBITER
  logic [NumBanks-1:0] ar_request;
  logic                ar_grant_valid;
  logic [   BankW-1:0] ar_grant;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      ar_request[bank] = ar_valid[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(NumBanks)
  ) u_ar_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ar_request),
      .take_i   (miss_ar_ready),
      .valid_o  (ar_grant_valid),
      .index_o  (ar_grant)
  );

  assign miss_ar_valid = ar_grant_valid;
  assign miss_ar_id = {ar_grant, ar_mshr[ar_grant]};
  assign miss_ar_addr = ar_addr[ar_grant];
  assign miss_ar_len = ar_line[ar_grant] ? AxiLenW'(RowsPerLine - 1) : '0;
  assign miss_ar_cached = ar_line[ar_grant];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_ar_ready
    assign ar_ready[bank] = miss_ar_ready && ar_grant_valid && (ar_grant == BankW'(bank));
  end

  // WRITE ADDRESS ARBITER
  logic [NumBanks-1:0] aw_request;
  logic                aw_grant_valid;
  logic [   BankW-1:0] aw_grant;
  logic                aw_take;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      aw_request[bank] = aw_valid[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(NumBanks)
  ) u_aw_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(aw_request),
      .take_i   (aw_take),
      .valid_o  (aw_grant_valid),
      .index_o  (aw_grant)
  );

  assign aw_take = miss_aw_valid && miss_aw_ready;
  assign miss_aw_valid = aw_grant_valid;
  assign miss_aw_id = aw_store[aw_grant] ? MshrW'(StoreIdBase + aw_grant) : MshrW'(aw_grant);
  assign miss_aw_addr = aw_addr[aw_grant];
  assign miss_aw_len = aw_line[aw_grant] ? AxiLenW'(RowsPerLine - 1) : '0;
  assign miss_aw_cached = aw_line[aw_grant];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_aw_ready
    assign aw_ready[bank] = aw_take && (aw_grant == BankW'(bank));
  end

  // WRITE DATA
  // Writes leave in the order their addresses were taken; a line has two beats, a store one.
  logic [           BankW-1:0] worder_bank_q  [WriteOrderDepth];
  logic                        worder_store_q [WriteOrderDepth];
  logic                        worder_line_q  [WriteOrderDepth];
  logic [  WriteOrderPtrW-1:0] worder_head_q;
  logic [  WriteOrderPtrW-1:0] worder_tail_q;
  logic [WriteOrderCountW-1:0] worder_count_q;
  logic                        w_beat_q;
  logic                        w_pop;
  logic [           BankW-1:0] w_bank;
  logic                        w_store;
  logic                        w_line;

  assign w_bank = worder_bank_q[worder_head_q];
  assign w_store = worder_store_q[worder_head_q];
  assign w_line = worder_line_q[worder_head_q];
  assign miss_w_valid = (worder_count_q != '0);
  assign miss_w_data = w_store ? store_data[w_bank][w_beat_q] : wb_row[w_bank][w_beat_q];
  assign miss_w_strb = w_store ? store_strb[w_bank][w_beat_q] : wb_strb[w_bank][w_beat_q];
  assign miss_w_last = !w_line || w_beat_q;
  assign w_pop = miss_w_valid && miss_w_ready && miss_w_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      worder_head_q  <= '0;
      worder_tail_q  <= '0;
      worder_count_q <= '0;
      w_beat_q       <= 1'b0;
    end else begin
      worder_tail_q  <= worder_tail_q + WriteOrderPtrW'(aw_take);
      worder_head_q  <= worder_head_q + WriteOrderPtrW'(w_pop);
      worder_count_q <= worder_count_q + WriteOrderCountW'(aw_take) - WriteOrderCountW'(w_pop);
      if (miss_w_valid && miss_w_ready) begin
        w_beat_q <= !miss_w_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      worder_bank_q[worder_tail_q]  <= aw_grant;
      worder_store_q[worder_tail_q] <= aw_store[aw_grant];
      worder_line_q[worder_tail_q]  <= aw_line[aw_grant];
    end
  end

  // WAITING LOADS
  // One entry per core read slot, so a slot can wait at most once.
  logic [LoadSlots-1:0] load_valid_q;
  logic [    BankW-1:0] load_bank_q  [LoadSlots];
  logic [ MshrSelW-1:0] load_mshr_q  [LoadSlots];
  logic                 load_row_q   [LoadSlots];
  logic [  ReqTagW-1:0] load_rtag_q  [LoadSlots];
  logic [LoadSlots-1:0] load_ready;
  logic [LoadSlots-1:0] load_claim   [ NumBanks];

  // Load claims are registered before they take a slot, so the T2 decision ends here. The registered
  // claim already holds its MSHR as a waiting load.
  logic [ NumBanks-1:0] park_valid_q;
  logic [ MshrSelW-1:0] park_mshr_q  [ NumBanks];
  logic                 park_row_q   [ NumBanks];
  logic [  ReqTagW-1:0] park_rtag_q  [ NumBanks];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
    end else begin
      park_valid_q <= claim_valid & ~claim_write & ~claim_maint;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      park_mshr_q[bank] <= claim_mshr[bank];
      park_row_q[bank]  <= claim_row[bank];
      park_rtag_q[bank] <= claim_rtag[bank];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_load_claim
    always_comb begin
      load_claim[bank] = '0;
      if (park_valid_q[bank]) begin
        load_claim[bank][park_rtag_q[bank][LoadSlotW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LoadSlots; slot++) begin
      load_ready[slot] = load_valid_q[slot] && answerable[load_bank_q[slot]][load_mshr_q[slot]];
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int m = 0; m < Mshrs; m++) begin
        loads_pending[bank][m] = park_valid_q[bank] && (park_mshr_q[bank] == MshrSelW'(m));
        for (int slot = 0; slot < LoadSlots; slot++) begin
          if (load_valid_q[slot] && (load_bank_q[slot] == BankW'(bank))
              && (load_mshr_q[slot] == MshrSelW'(m))) begin
            loads_pending[bank][m] = 1'b1;
          end
        end
      end
    end
  end

  // ANSWER ARBITER, waiting loads and non-cacheable stores
  localparam int unsigned Answers = LoadSlots + NumBanks;
  localparam int unsigned AnswerW = $clog2(Answers);

  logic [  Answers-1:0] answer_request;
  logic                 answer_valid;
  logic [  AnswerW-1:0] answer_pick;
  logic                 answer_take;
  logic                 answer_load;
  logic [LoadSlotW-1:0] answer_slot;
  logic [    BankW-1:0] answer_bank;

  always_comb begin
    answer_request[LoadSlots-1:0] = load_ready;
    for (int bank = 0; bank < NumBanks; bank++) begin
      answer_request[LoadSlots+bank] = store_done[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(Answers)
  ) u_answer_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(answer_request),
      .take_i   (answer_take),
      .valid_o  (answer_valid),
      .index_o  (answer_pick)
  );

  assign answer_take = answer_valid && core_rsp.ready;
  assign answer_load = (answer_pick < AnswerW'(LoadSlots));
  assign answer_slot = answer_pick[LoadSlotW-1:0];
  assign answer_bank = BankW'(answer_pick - AnswerW'(LoadSlots));

  assign core_rsp.valid = answer_valid;

  always_comb begin
    core_rsp.rsp = '0;
    if (answer_load) begin
      core_rsp.rsp.tag = load_rtag_q[answer_slot];
      core_rsp.rsp.error = answer_error[load_bank_q[answer_slot]][load_mshr_q[answer_slot]];
      core_rsp.rsp.data =
          buffer_row[load_bank_q[answer_slot]][load_mshr_q[answer_slot]][load_row_q[answer_slot]];
    end else begin
      core_rsp.rsp.tag   = store_rtag[answer_bank];
      core_rsp.rsp.error = store_error[answer_bank];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_store_taken
    assign store_taken[bank] = answer_take && !answer_load && (answer_bank == BankW'(bank));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < LoadSlots; slot++) begin
        logic claimed;
        claimed = 1'b0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          claimed |= load_claim[bank][slot];
        end
        if (claimed) begin
          load_valid_q[slot] <= 1'b1;
        end else if (answer_take && answer_load && (answer_slot == LoadSlotW'(slot))) begin
          load_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LoadSlots; slot++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (load_claim[bank][slot]) begin
          load_bank_q[slot] <= BankW'(bank);
          load_mshr_q[slot] <= park_mshr_q[bank];
          load_row_q[slot]  <= park_row_q[bank];
          load_rtag_q[slot] <= park_rtag_q[bank];
        end
      end
    end
  end

  // ERROR REPORT
  // At most one read and one write response end per cycle, and each kind has its own reporter, so a
  // bank whose refill and write-back fail together loses neither report.
  logic              read_report_valid_q;
  logic [PaddrW-1:0] read_report_addr_q;
  logic              write_report_valid_q;
  logic [PaddrW-1:0] write_report_addr_q;
  logic [PaddrW-1:0] read_report_addr;
  logic [PaddrW-1:0] write_report_addr;

  always_comb begin
    read_report_addr  = '0;
    write_report_addr = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_report_addr |= {PaddrW{read_error[bank]}} & read_error_addr[bank];
      write_report_addr |= {PaddrW{write_error[bank]}} & write_error_addr[bank];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_report_valid_q  <= 1'b0;
      write_report_valid_q <= 1'b0;
    end else begin
      read_report_valid_q  <= |read_error;
      write_report_valid_q <= |write_error;
    end
  end

  always_ff @(posedge clk_i) begin
    read_report_addr_q  <= read_report_addr;
    write_report_addr_q <= write_report_addr;
  end

  assign read_err.valid = read_report_valid_q;
  assign read_err.report = '{
          cls: ErrLocalAccess,
          addr: read_report_addr_q,
          source: report_source(ReqMiss, tile_id_i, DomainW'(0))
      };

  assign write_err.valid = write_report_valid_q;
  assign write_err.report = '{
          cls: ErrLocalAccess,
          addr: write_report_addr_q,
          source: report_source(ReqMiss, tile_id_i, DomainW'(0))
      };

  // MEMORY PORT
  scn_miss_axi u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .miss_ar_valid_i (miss_ar_valid),
      .miss_ar_ready_o (miss_ar_ready),
      .miss_ar_id_i    (miss_ar_id),
      .miss_ar_addr_i  (miss_ar_addr),
      .miss_ar_len_i   (miss_ar_len),
      .miss_ar_cached_i(miss_ar_cached),
      .miss_aw_valid_i (miss_aw_valid),
      .miss_aw_ready_o (miss_aw_ready),
      .miss_aw_id_i    (miss_aw_id),
      .miss_aw_addr_i  (miss_aw_addr),
      .miss_aw_len_i   (miss_aw_len),
      .miss_aw_cached_i(miss_aw_cached),
      .miss_w_valid_i  (miss_w_valid),
      .miss_w_ready_o  (miss_w_ready),
      .miss_w_data_i   (miss_w_data),
      .miss_w_strb_i   (miss_w_strb),
      .miss_w_last_i   (miss_w_last),
      .miss_r_valid_o  (miss_r_valid),
      .miss_r_id_o     (miss_r_id),
      .miss_r_data_o   (miss_r_data),
      .miss_r_last_o   (miss_r_last),
      .miss_r_error_o  (miss_r_error),
      .miss_b_valid_o  (miss_b_valid),
      .miss_b_id_o     (miss_b_id),
      .miss_b_error_o  (miss_b_error),
      .dma             (dma),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

endmodule
