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
  localparam int unsigned WalkBit = ReqTagW - 1;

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

  // SLICES
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_slice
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
  logic        [NumBanks-1:0] claim_walk;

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
    assign claim_walk[bank] = claim_rtag[bank][WalkBit];
  end

  // BANK OPS
  logic                  engine_valid;
  logic                  engine_ready;
  bank_req_t             engine_req;
  logic      [BankW-1:0] engine_bank;
  logic                  engine_rsp;
  logic                  copy_started;
  logic                  copy_done;
  logic                  unused_walk_ready;

  assign unused_walk_ready = walk_rsp.ready;

  scn_miss_ops u_ops (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_valid_i        (op_valid),
      .op_req_i          (op_req),
      .op_ready_o        (op_ready),
      .op_rsp_valid_o    (op_rsp_valid),
      .slice_maint_done_i(slice_maint_done),
      .claim_valid_i     (claim_valid),
      .claim_maint_i     (claim_maint),
      .claim_walk_i      (claim_walk),
      .walk_valid_i      (walk_req.valid),
      .walk_bank_i       (walk_req.bank),
      .walk_req_i        (walk_req.req),
      .walk_ready_o      (walk_req.ready),
      .walk_rsp_valid_o  (walk_rsp.valid),
      .walk_rsp_o        (walk_rsp.rsp),
      .engine_valid_i    (engine_valid),
      .engine_bank_i     (engine_bank),
      .engine_req_i      (engine_req),
      .engine_ready_o    (engine_ready),
      .engine_rsp_valid_o(engine_rsp),
      .copy_started_o    (copy_started),
      .copy_done_o       (copy_done),
      .bank_valid_o      (bank_req.valid),
      .bank_ready_i      (bank_req.ready),
      .bank_bank_o       (bank_req.bank),
      .bank_req_o        (bank_req.req),
      .bank_rsp_valid_i  (bank_rsp.valid),
      .bank_rsp_i        (bank_rsp.rsp),
      .bank_rsp_ready_o  (bank_rsp.ready)
  );

  // MAINTENANCE ENGINE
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

  // MEMORY SIDE
  scn_miss_memory u_memory (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .ar_valid_i        (ar_valid),
      .ar_ready_o        (ar_ready),
      .ar_mshr_i         (ar_mshr),
      .ar_addr_i         (ar_addr),
      .ar_line_i         (ar_line),
      .r_valid_o         (r_valid),
      .aw_valid_i        (aw_valid),
      .aw_ready_o        (aw_ready),
      .aw_store_i        (aw_store),
      .aw_line_i         (aw_line),
      .aw_addr_i         (aw_addr),
      .wb_row_i          (wb_row),
      .wb_strb_i         (wb_strb),
      .store_data_i      (store_data),
      .store_strb_i      (store_strb),
      .b_valid_o         (b_valid),
      .read_error_i      (read_error),
      .read_error_addr_i (read_error_addr),
      .write_error_i     (write_error),
      .write_error_addr_i(write_error_addr),
      .miss_ar_valid_o   (miss_ar_valid),
      .miss_ar_ready_i   (miss_ar_ready),
      .miss_ar_id_o      (miss_ar_id),
      .miss_ar_addr_o    (miss_ar_addr),
      .miss_ar_len_o     (miss_ar_len),
      .miss_ar_cached_o  (miss_ar_cached),
      .miss_aw_valid_o   (miss_aw_valid),
      .miss_aw_ready_i   (miss_aw_ready),
      .miss_aw_id_o      (miss_aw_id),
      .miss_aw_addr_o    (miss_aw_addr),
      .miss_aw_len_o     (miss_aw_len),
      .miss_aw_cached_o  (miss_aw_cached),
      .miss_w_valid_o    (miss_w_valid),
      .miss_w_ready_i    (miss_w_ready),
      .miss_w_data_o     (miss_w_data),
      .miss_w_strb_o     (miss_w_strb),
      .miss_w_last_o     (miss_w_last),
      .miss_r_valid_i    (miss_r_valid),
      .miss_r_bank_i     (miss_r_id[MshrW-1:MshrSelW]),
      .miss_b_valid_i    (miss_b_valid),
      .miss_b_bank_i     (miss_b_id[BankW-1:0]),
      .read_err_valid_o  (read_err.valid),
      .read_err_report_o (read_err.report),
      .write_err_valid_o (write_err.valid),
      .write_err_report_o(write_err.report)
  );

  // CORE PORT ANSWERS
  scn_miss_answers u_answers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_valid_i  (claim_valid),
      .claim_write_i  (claim_write),
      .claim_maint_i  (claim_maint),
      .claim_mshr_i   (claim_mshr),
      .claim_row_i    (claim_row),
      .claim_rtag_i   (claim_rtag),
      .answerable_i   (answerable),
      .answer_error_i (answer_error),
      .loads_pending_o(loads_pending),
      .buffer_row_i   (buffer_row),
      .store_done_i   (store_done),
      .store_error_i  (store_error),
      .store_rtag_i   (store_rtag),
      .store_taken_o  (store_taken),
      .valid_o        (core_rsp.valid),
      .ready_i        (core_rsp.ready),
      .rsp_o          (core_rsp.rsp)
  );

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
