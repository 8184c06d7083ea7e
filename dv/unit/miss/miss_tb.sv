// Miss unit with the crossbar and eight bank pipelines, driven at the core requester port.
module miss_tb
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CORE REQUESTER
    input  logic                core_valid,
    output logic                core_ready,
    input  logic [   BankW-1:0] core_bank,
    input  logic                core_uncached,
    input  logic                core_write,
    input  logic [    TagW-1:0] core_tag,
    input  logic [BankSetW-1:0] core_bank_set,
    input  logic                core_row,
    input  logic [RowBytes-1:0] core_strb,
    input  logic [    RowW-1:0] core_data,
    input  logic [ ReqTagW-1:0] core_rtag,
    output logic                ready,

    // BANK RETURNS TO THE CORE
    output logic               rsp_valid,
    output logic [ReqTagW-1:0] rsp_rtag,
    output logic [        1:0] rsp_resp,
    output logic [   RowW-1:0] rsp_data,

    // MISS UNIT ANSWERS
    output logic               answer_valid,
    input  logic               answer_ready,
    output logic [ReqTagW-1:0] answer_tag,
    output logic               answer_error,
    output logic [   RowW-1:0] answer_data,

    // WALK OPS, harmless unlocks of unlocked lines
    input  logic                walk_valid,
    output logic                walk_ready,
    input  logic [   BankW-1:0] walk_bank,
    input  logic [BankSetW-1:0] walk_bank_set,
    input  logic [    WayW-1:0] walk_way,
    input  logic [ ReqTagW-1:0] walk_rtag,
    input  logic                walk_lock,       // lock the line, else unlock it
    output logic                walk_rsp_valid,
    output logic [ ReqTagW-1:0] walk_rsp_rtag,
    output logic [         1:0] walk_rsp_resp,

    // DRAM BURSTS, as NI-out would issue them
    input  logic                dma_ar_valid,
    output logic                dma_ar_ready,
    input  logic [  PaddrW-1:0] dma_ar_addr,
    input  logic [ AxiLenW-1:0] dma_ar_len,
    input  logic [ DmaTagW-1:0] dma_ar_tag,
    output logic                dma_r_valid,
    output logic [AxiDataW-1:0] dma_r_data,
    output logic [ DmaTagW-1:0] dma_r_tag,
    output logic                dma_r_last,
    output logic                dma_r_error,
    input  logic                dma_aw_valid,
    output logic                dma_aw_ready,
    input  logic [  PaddrW-1:0] dma_aw_addr,
    input  logic [ AxiLenW-1:0] dma_aw_len,
    input  logic [ DmaTagW-1:0] dma_aw_tag,
    input  logic                dma_w_valid,
    output logic                dma_w_ready,
    input  logic [AxiDataW-1:0] dma_w_data,
    input  logic [AxiStrbW-1:0] dma_w_strb,
    input  logic                dma_w_last,
    output logic                dma_b_valid,
    output logic [ DmaTagW-1:0] dma_b_tag,
    output logic                dma_b_error,

    // MAINTENANCE
    input  logic              maint_start,
    input  logic              maint_clean,
    input  logic              maint_invalidate,
    input  logic              maint_set_way,
    input  logic [  WayW-1:0] maint_way,
    input  logic [PaddrW-1:0] maint_addr,
    output logic              maint_busy,
    output logic              maint_done,
    output logic              maint_refused,

    // RECONFIGURATION BLOCK
    input logic            block_valid,
    input logic [WayW-1:0] block_way,
    input logic [SetW-1:0] block_set,
    input logic [SetW-1:0] block_set_mask,

    // BANK ERROR REPORTS
    output logic [NumBanks-1:0]             tag_err_valid,
    output logic [NumBanks-1:0]             tag_err_uncorrected,
    output logic [NumBanks-1:0][PaddrW-1:0] tag_err_addr,
    output logic [NumBanks-1:0]             data_err_valid,
    output logic [NumBanks-1:0]             data_err_uncorrected,
    output logic [NumBanks-1:0][PaddrW-1:0] data_err_addr,

    output logic              read_err_valid,
    output logic [PaddrW-1:0] read_err_addr,
    output logic              write_err_valid,
    output logic [PaddrW-1:0] write_err_addr,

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

  localparam logic [TileW-1:0] Tile = TileW'(5);

  scn_bank_req_if bank_req[NumRequesters] ();
  scn_bank_rsp_if bank_rsp[NumRequesters] ();
  scn_bank_port_if bank_port[NumBanks] ();
  scn_data_pipe_if data_pipe[NumBanks] ();
  scn_event_if event_port[NumBanks] ();
  scn_bank_event_if bank_events[NumBanks] ();
  scn_err_if tag_err[NumBanks] ();
  scn_err_if data_err[NumBanks] ();
  scn_miss_bank_if miss_bank[NumBanks] ();
  scn_bank_req_if walk_req ();
  scn_bank_rsp_if walk_rsp ();
  scn_miss_rsp_if miss_rsp ();
  scn_dma_if dma ();
  scn_err_if read_err ();
  scn_err_if write_err ();

  // CORE REQUESTER
  assign bank_req[ReqCore].valid = core_valid;
  assign bank_req[ReqCore].bank = core_bank;
  assign core_ready = bank_req[ReqCore].ready;

  always_comb begin
    bank_req[ReqCore].req          = '0;
    bank_req[ReqCore].req.uncached = core_uncached;
    bank_req[ReqCore].req.op       = core_write ? BopWrite : BopRead;
    bank_req[ReqCore].req.cached   = !core_uncached;
    bank_req[ReqCore].req.tag      = core_tag;
    bank_req[ReqCore].req.bank_set = core_bank_set;
    bank_req[ReqCore].req.row      = core_row;
    bank_req[ReqCore].req.strb     = core_strb;
    bank_req[ReqCore].req.data     = core_data;
    bank_req[ReqCore].req.rtag     = core_rtag;
  end

  assign bank_rsp[ReqCore].ready = 1'b1;
  assign rsp_valid = bank_rsp[ReqCore].valid;
  assign rsp_rtag = bank_rsp[ReqCore].rsp.rtag;
  assign rsp_resp = bank_rsp[ReqCore].rsp.resp;
  assign rsp_data = bank_rsp[ReqCore].rsp.data;

  // NI-IN AND NI-OUT IDLE
  for (genvar r = ReqNiIn; r <= ReqNiOut; r++) begin : g_idle_requester
    assign bank_req[r].valid = 1'b0;
    assign bank_req[r].bank  = '0;
    assign bank_req[r].req   = '0;
    assign bank_rsp[r].ready = 1'b1;
  end

  // CROSSBAR AND BANKS
  scn_bank_xbar u_xbar (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_if (bank_req),
      .rsp_if (bank_rsp),
      .bank_if(bank_port)
  );

  logic [NumBanks-1:0] data_ready;
  logic [NumBanks-1:0] bank_ready;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_ready[bank] = bank_port[bank].ready;

    // No event lines here
    assign event_port[bank].slot_grant = 1'b0;
    assign event_port[bank].slot_granted = '0;
    assign event_port[bank].slot_none_free = 1'b1;
    assign event_port[bank].slot_dropped = 1'b1;
    assign event_port[bank].busy = 1'b0;
    assign event_port[bank].xfer_grant = 1'b0;
    assign event_port[bank].follow_grant = 1'b0;

    // Patrol scrubber off
    scn_scrub_if scrub ();
    assign scrub.enable   = 1'b0;
    assign scrub.interval = '0;
    assign scrub.resume   = 1'b0;

    scn_tag_pipe #(
        .Spm (1'b0),
        .Bank(bank)
    ) u_tag_pipe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .tile_id_i   (Tile),
        .data_ready_i(data_ready[bank]),
        .port        (bank_port[bank]),
        .data_pipe   (data_pipe[bank]),
        .event_port  (event_port[bank]),
        .miss        (miss_bank[bank]),
        .err         (tag_err[bank]),
        .scrub       (scrub)
    );

    scn_data_bank #(
        .Spm (1'b0),
        .Bank(bank)
    ) u_data_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .tile_id_i(Tile),
        .pipe     (data_pipe[bank]),
        .port     (bank_port[bank]),
        .events   (bank_events[bank]),
        .scrub    (scrub),
        .err      (data_err[bank]),
        .ready_o  (data_ready[bank])
    );
  end

  assign ready = &bank_ready;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_err
    assign tag_err_valid[bank] = tag_err[bank].valid;
    assign tag_err_uncorrected[bank] = (tag_err[bank].report.cls == ErrEccUncorrected);
    assign tag_err_addr[bank] = tag_err[bank].report.addr;
    assign data_err_valid[bank] = data_err[bank].valid;
    assign data_err_uncorrected[bank] = (data_err[bank].report.cls == ErrEccUncorrected);
    assign data_err_addr[bank] = data_err[bank].report.addr;
  end

  // WALK
  assign walk_req.valid = walk_valid;
  assign walk_req.bank = walk_bank;
  assign walk_ready = walk_req.ready;

  always_comb begin
    walk_req.req          = '0;
    walk_req.req.op       = BopMaint;
    walk_req.req.way      = walk_way;
    walk_req.req.bank_set = walk_bank_set;
    walk_req.req.data     = RowW'(walk_lock ? MaintLock : MaintUnlock);
    walk_req.req.rtag     = walk_rtag;
  end

  assign walk_rsp.ready = 1'b1;
  assign walk_rsp_valid = walk_rsp.valid;
  assign walk_rsp_rtag = walk_rsp.rsp.rtag;
  assign walk_rsp_resp = walk_rsp.rsp.resp;

  // DRAM BURSTS
  assign dma.ar_valid = dma_ar_valid;
  assign dma_ar_ready = dma.ar_ready;
  assign dma.ar_addr = dma_ar_addr;
  assign dma.ar_len = dma_ar_len;
  assign dma.ar_tag = dma_ar_tag;
  assign dma_r_valid = dma.r_valid;
  assign dma_r_data = dma.r_data;
  assign dma_r_tag = dma.r_tag;
  assign dma_r_last = dma.r_last;
  assign dma_r_error = dma.r_error;
  assign dma.aw_valid = dma_aw_valid;
  assign dma_aw_ready = dma.aw_ready;
  assign dma.aw_addr = dma_aw_addr;
  assign dma.aw_len = dma_aw_len;
  assign dma.aw_tag = dma_aw_tag;
  assign dma.w_valid = dma_w_valid;
  assign dma_w_ready = dma.w_ready;
  assign dma.w_data = dma_w_data;
  assign dma.w_strb = dma_w_strb;
  assign dma.w_last = dma_w_last;
  assign dma_b_valid = dma.b_valid;
  assign dma_b_tag = dma.b_tag;
  assign dma_b_error = dma.b_error;

  // MISS UNIT
  scn_miss u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (Tile),
      .pipes             (miss_bank),
      .bank_req          (bank_req[ReqMiss]),
      .bank_rsp          (bank_rsp[ReqMiss]),
      .walk_req          (walk_req),
      .walk_rsp          (walk_rsp),
      .block_valid_i     (block_valid),
      .block_way_i       (block_way),
      .block_set_i       (block_set),
      .block_set_mask_i  (block_set_mask),
      .maint_start_i     (maint_start),
      .maint_clean_i     (maint_clean),
      .maint_invalidate_i(maint_invalidate),
      .maint_set_way_i   (maint_set_way),
      .maint_way_i       (maint_way),
      .maint_addr_i      (maint_addr),
      .maint_busy_o      (maint_busy),
      .maint_done_o      (maint_done),
      .maint_refused_o   (maint_refused),
      .core_rsp          (miss_rsp),
      .dma               (dma),
      .read_err          (read_err),
      .write_err         (write_err),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready)
  );

  assign answer_valid = miss_rsp.valid;
  assign miss_rsp.ready = answer_ready;
  assign answer_tag = miss_rsp.rsp.tag;
  assign answer_error = miss_rsp.rsp.error;
  assign answer_data = miss_rsp.rsp.data;
  assign read_err_valid = read_err.valid;
  assign read_err_addr = read_err.report.addr;
  assign write_err_valid = write_err.valid;
  assign write_err_addr = write_err.report.addr;

endmodule
