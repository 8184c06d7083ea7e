// Tile body shared by the cache and spm builds.
module scn_tile
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // CORE PORT, AXI4 SLAVE
    input  logic [ CoreIdW-1:0] s_axi_awid,
    input  logic [  PaddrW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic [AxiUserW-1:0] s_axi_awuser,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [ CoreIdW-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [ CoreIdW-1:0] s_axi_arid,
    input  logic [  PaddrW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic [AxiUserW-1:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [ CoreIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // MEMORY PORT, AXI4 MASTER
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
    output logic                m_axi_rready,

    // NETWORK LINK, OUTPUT
    output logic                  noc_out_valid,
    output logic                  noc_out_class,
    output logic                  noc_out_head,
    output logic                  noc_out_tail,
    output logic                  noc_out_poison,
    output logic [     FlitW-1:0] noc_out_data,
    input  logic [NumClasses-1:0] noc_out_credit,

    // NETWORK LINK, INPUT
    input  logic                  noc_in_valid,
    input  logic                  noc_in_class,
    input  logic                  noc_in_head,
    input  logic                  noc_in_tail,
    input  logic                  noc_in_poison,
    input  logic [     FlitW-1:0] noc_in_data,
    output logic [NumClasses-1:0] noc_in_credit,

    // REGISTERS, APB4
    input  logic                apb_psel,
    input  logic                apb_penable,
    input  logic                apb_pwrite,
    input  logic [ApbAddrW-1:0] apb_paddr,
    input  logic [ApbDataW-1:0] apb_pwdata,
    input  logic [         3:0] apb_pstrb,
    input  logic [         2:0] apb_pprot,
    output logic [ApbDataW-1:0] apb_prdata,
    output logic                apb_pready,
    output logic                apb_pslverr,

    output logic irq_o
);

  localparam int unsigned NumReq = Spm ? NumSpmRequesters : NumRequesters;

  // INTERFACES
  scn_art_lookup_if core_lookup ();
  scn_art_lookup_if ni_in_lookup ();
  scn_art_lookup_if ni_out_lookup ();
  scn_art_config_if csr_art_config ();
  scn_art_config_if art_config ();
  scn_bank_req_if bank_req[NumReq] ();
  scn_bank_rsp_if bank_rsp[NumReq] ();
  scn_bank_port_if bank_port[NumBanks] ();
  scn_data_pipe_if data_pipe[NumBanks] ();
  scn_event_if event_port[NumBanks] ();
  scn_bank_event_if bank_events[NumBanks] ();
  scn_ni_command_if ni_command ();
  scn_queue_follow_if queue_follow ();
  scn_remote_if remote ();
  scn_dma_if dma ();
  scn_err_if err_reports[NumErrReporters] ();
  scn_scrub_if scrub[NumBanks] ();
  scn_miss_bank_if miss_bank[NumBanks] ();
  scn_miss_rsp_if miss_rsp ();
  scn_bank_req_if walk_req ();
  scn_bank_rsp_if walk_rsp ();

  logic        [    NumBanks-1:0] data_ready;
  logic                           init_done;

  // REGISTERS
  logic                           reconf_start;
  logic                           reconf_abort;
  logic                           reconf_aborted;
  logic                           reconf_busy;
  logic                           reconf_done;
  logic                           reconf_refused;
  logic                           reconf_unlock;
  logic        [  RegionIdxW-1:0] reconf_index;
  logic                           maint_start;
  logic                           maint_busy;
  logic                           maint_done;
  logic                           maint_refused;
  logic                           maint_clean;
  logic                           maint_invalidate;
  logic                           maint_set_way;
  logic        [        WayW-1:0] maint_way;
  logic        [      PaddrW-1:0] maint_addr;
  logic        [IncarnationW-1:0] inc_read_data;
  logic        [       TileW-1:0] inc_read_tile;
  logic                           inc_read;
  logic        [IncarnationW-1:0] inc_follow_data;
  logic        [       TileW-1:0] inc_follow_tile;
  logic                           inc_follow_read;
  logic        [IncarnationW-1:0] inc_core_data;
  logic        [       TileW-1:0] inc_core_tile;
  logic                           inc_core_read;
  csr_config_t                    csr_config;

  scn_csr #(
      .Spm          (Spm),
      .ReconfPresent(!Spm),
      .MaintPresent (!Spm)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel              (apb_psel),
      .penable           (apb_penable),
      .pwrite            (apb_pwrite),
      .paddr             (apb_paddr),
      .pwdata            (apb_pwdata),
      .pstrb             (apb_pstrb),
      .pprot             (apb_pprot),
      .prdata            (apb_prdata),
      .pready            (apb_pready),
      .pslverr           (apb_pslverr),
      .tile_id_i         (tile_id_i),
      .init_done_i       (init_done),
      .art_config        (csr_art_config),
      .reconf_start_o    (reconf_start),
      .reconf_abort_o    (reconf_abort),
      .reconf_aborted_i  (reconf_aborted),
      .reconf_unlock_o   (reconf_unlock),
      .reconf_index_o    (reconf_index),
      .reconf_busy_i     (reconf_busy),
      .reconf_done_i     (reconf_done),
      .reconf_refused_i  (reconf_refused),
      .maint_start_o     (maint_start),
      .maint_clean_o     (maint_clean),
      .maint_invalidate_o(maint_invalidate),
      .maint_set_way_o   (maint_set_way),
      .maint_way_o       (maint_way),
      .maint_addr_o      (maint_addr),
      .maint_busy_i      (maint_busy),
      .maint_done_i      (maint_done),
      .maint_refused_i   (maint_refused),
      .scrub             (scrub),
      .err_reports       (err_reports),
      .irq_o             (irq_o),
      .inc_read_i        (inc_read),
      .inc_read_tile_i   (inc_read_tile),
      .inc_read_data_o   (inc_read_data),
      .inc_follow_read_i (inc_follow_read),
      .inc_follow_tile_i (inc_follow_tile),
      .inc_follow_data_o (inc_follow_data),
      .inc_core_read_i   (inc_core_read),
      .inc_core_tile_i   (inc_core_tile),
      .inc_core_data_o   (inc_core_data),
      .config_o          (csr_config)
  );

  // RECONFIGURATION
  logic block_valid;
  logic [WayW-1:0] block_way;
  logic [SetW-1:0] block_set;
  logic [SetW-1:0] block_set_mask;

  if (Spm) begin : g_no_reconfig
    assign art_config.shadow_write = csr_art_config.shadow_write;
    assign art_config.shadow_index = csr_art_config.shadow_index;
    assign art_config.shadow_entry = csr_art_config.shadow_entry;
    assign art_config.commit = csr_art_config.commit;
    assign art_config.commit_index = csr_art_config.commit_index;
    assign art_config.read_index = csr_art_config.read_index;
    assign csr_art_config.read_shadow = art_config.read_shadow;
    assign csr_art_config.read_active = art_config.read_active;
    assign art_config.fence = csr_art_config.fence;
    assign csr_art_config.fence_busy = art_config.fence_busy;
    assign art_config.removed_valid = csr_art_config.removed_valid;
    assign art_config.removed_index = csr_art_config.removed_index;
    assign art_config.removed_entry = csr_art_config.removed_entry;

    // Start and unlock are refused in this build.
    assign reconf_busy = 1'b0;
    assign reconf_done = 1'b0;
    assign reconf_refused = reconf_start;
    assign reconf_aborted = 1'b0;

    logic unused_abort;
    assign unused_abort = reconf_abort;
    assign block_valid = 1'b0;
    assign block_way = '0;
    assign block_set = '0;
    assign block_set_mask = '0;
  end else begin : g_reconfig
    scn_reconfig u_reconfig (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .tile_id_i       (tile_id_i),
        .start_i         (reconf_start),
        .abort_i         (reconf_abort),
        .aborted_o       (reconf_aborted),
        .unlock_i        (reconf_unlock),
        .index_i         (reconf_index),
        .busy_o          (reconf_busy),
        .done_o          (reconf_done),
        .refused_o       (reconf_refused),
        .csr_config      (csr_art_config),
        .art_config      (art_config),
        .bank_req        (walk_req),
        .bank_rsp        (walk_rsp),
        .block_valid_o   (block_valid),
        .block_way_o     (block_way),
        .block_set_o     (block_set),
        .block_set_mask_o(block_set_mask)
    );
  end

  // REGION TABLE
  scn_art u_art (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .core_lookup  (core_lookup),
      .ni_in_lookup (ni_in_lookup),
      .ni_out_lookup(ni_out_lookup),
      .art_config   (art_config)
  );

  // CORE PORT
  scn_core_port #(
      .Spm        (Spm),
      .MissPresent(!Spm)
  ) u_core_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .init_done_i    (init_done),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_aruser   (s_axi_aruser),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .lookup         (core_lookup),
      .bank_req       (bank_req[ReqCore]),
      .bank_rsp       (bank_rsp[ReqCore]),
      .remote         (remote),
      .miss_rsp       (miss_rsp),
      .err            (err_reports[ErrCore]),
      .incarnation_i  (csr_config.incarnation),
      .inc_read_o     (inc_core_read),
      .inc_read_tile_o(inc_core_tile),
      .inc_read_data_i(inc_core_data)
  );

  // CROSSBAR
  scn_bank_xbar #(
      .NumReq(NumReq)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_if     (bank_req),
      .rsp_if     (bank_rsp),
      .bank_if    (bank_port),
      .init_done_o(init_done)
  );

  // BANK PIPELINES
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    scn_tag_pipe #(
        .Spm (Spm),
        .Bank(bank)
    ) u_tag_pipe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .tile_id_i   (tile_id_i),
        .data_ready_i(data_ready[bank]),
        .port        (bank_port[bank]),
        .data_pipe   (data_pipe[bank]),
        .event_port  (event_port[bank]),
        .miss        (miss_bank[bank]),
        .err         (err_reports[ErrTagBase+bank]),
        .scrub       (scrub[bank])
    );

    scn_data_bank #(
        .Spm (Spm),
        .Bank(bank)
    ) u_data_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .tile_id_i(tile_id_i),
        .pipe     (data_pipe[bank]),
        .port     (bank_port[bank]),
        .events   (bank_events[bank]),
        .err      (err_reports[ErrDataBase+bank]),
        .scrub    (scrub[bank]),
        .ready_o  (data_ready[bank])
    );
  end

  // EVENT UNIT
  scn_event u_event (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pipes (event_port),
      .banks (bank_events),
      .ni    (ni_command),
      .follow(queue_follow),
      .err   (err_reports[ErrEvent])
  );

  // NETWORK LINK
  scn_flit_if request_out ();
  scn_flit_if reply_out ();
  scn_flit_if request_in ();
  scn_flit_if reply_in ();
  scn_core_reply_if core_reply ();

  scn_noc_if u_noc_if (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .init_done_i   (init_done),
      .noc_out_valid (noc_out_valid),
      .noc_out_class (noc_out_class),
      .noc_out_head  (noc_out_head),
      .noc_out_tail  (noc_out_tail),
      .noc_out_poison(noc_out_poison),
      .noc_out_data  (noc_out_data),
      .noc_out_credit(noc_out_credit),
      .noc_in_valid  (noc_in_valid),
      .noc_in_class  (noc_in_class),
      .noc_in_head   (noc_in_head),
      .noc_in_tail   (noc_in_tail),
      .noc_in_poison (noc_in_poison),
      .noc_in_data   (noc_in_data),
      .noc_in_credit (noc_in_credit),
      .request_out   (request_out),
      .reply_out     (reply_out),
      .request_in    (request_in),
      .reply_in      (reply_in)
  );

  // NETWORK INPUT
  scn_ni_in u_ni_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .config_i       (csr_config),
      .request_in     (request_in),
      .reply_in       (reply_in),
      .reply_out      (reply_out),
      .bank_req       (bank_req[ReqNiIn]),
      .bank_rsp       (bank_rsp[ReqNiIn]),
      .art_lookup     (ni_in_lookup),
      .core_reply     (core_reply),
      .follow         (queue_follow),
      .err            (err_reports[ErrNiIn]),
      .inc_read_o     (inc_follow_read),
      .inc_read_tile_o(inc_follow_tile),
      .inc_read_data_i(inc_follow_data)
  );

  // NETWORK OUTPUT
  scn_ni_out #(
      .Spm(Spm)
  ) u_ni_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .config_i       (csr_config),
      .command        (ni_command),
      .remote         (remote),
      .core_reply     (core_reply),
      .lookup         (ni_out_lookup),
      .bank_req       (bank_req[ReqNiOut]),
      .bank_rsp       (bank_rsp[ReqNiOut]),
      .inc_read_tile_o(inc_read_tile),
      .inc_read_o     (inc_read),
      .inc_read_data_i(inc_read_data),
      .request_out    (request_out),
      .dma            (dma),
      .err            (err_reports[ErrNiOut])
  );

  // MISS UNIT AND MEMORY PORT
  if (Spm) begin : g_no_miss
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_idle_bank
      assign miss_bank[bank].view = '0;
      assign miss_bank[bank].wb_free = 1'b0;
      assign miss_bank[bank].wb_tag = '0;
      assign miss_bank[bank].wb_set = '0;
      assign miss_bank[bank].wb_way = '0;
      assign miss_bank[bank].blocked_ways = '0;

      logic unused_claim;
      assign unused_claim = ^{
          miss_bank[bank].blocked_set, miss_bank[bank].claim, miss_bank[bank].claim_info
      };
    end
    assign maint_busy = 1'b0;
    assign maint_done = 1'b0;
    assign maint_refused = maint_start;
    assign miss_rsp.valid = 1'b0;
    assign miss_rsp.rsp = '0;
    assign err_reports[ErrMissRead].valid = 1'b0;
    assign err_reports[ErrMissRead].report = '0;
    assign err_reports[ErrMissWrite].valid = 1'b0;
    assign err_reports[ErrMissWrite].report = '0;
    assign walk_req.valid = 1'b0;
    assign walk_req.bank = '0;
    assign walk_req.req = '0;
    assign walk_rsp.ready = 1'b1;
    assign walk_rsp.valid = 1'b0;
    assign walk_rsp.rsp = '0;
    assign dma.ar_ready = 1'b0;
    assign dma.r_valid = 1'b0;
    assign dma.r_data = '0;
    assign dma.r_tag = '0;
    assign dma.r_last = 1'b0;
    assign dma.r_error = 1'b0;
    assign dma.aw_ready = 1'b0;
    assign dma.w_ready = 1'b0;
    assign dma.b_valid = 1'b0;
    assign dma.b_tag = '0;
    assign dma.b_error = 1'b0;

    assign m_axi_awid = '0;
    assign m_axi_awaddr = '0;
    assign m_axi_awlen = '0;
    assign m_axi_awsize = '0;
    assign m_axi_awburst = '0;
    assign m_axi_awlock = 1'b0;
    assign m_axi_awcache = '0;
    assign m_axi_awprot = '0;
    assign m_axi_awvalid = 1'b0;
    assign m_axi_wdata = '0;
    assign m_axi_wstrb = '0;
    assign m_axi_wlast = 1'b0;
    assign m_axi_wvalid = 1'b0;
    assign m_axi_bready = 1'b0;
    assign m_axi_arid = '0;
    assign m_axi_araddr = '0;
    assign m_axi_arlen = '0;
    assign m_axi_arsize = '0;
    assign m_axi_arburst = '0;
    assign m_axi_arlock = 1'b0;
    assign m_axi_arcache = '0;
    assign m_axi_arprot = '0;
    assign m_axi_arvalid = 1'b0;
    assign m_axi_rready = 1'b0;

    // The spm build has no memory port
    logic unused_memory;
    assign unused_memory = ^{
        m_axi_awready,
        m_axi_wready,
        m_axi_bid,
        m_axi_bresp,
        m_axi_bvalid,
        m_axi_arready,
        m_axi_rid,
        m_axi_rdata,
        m_axi_rresp,
        m_axi_rlast,
        m_axi_rvalid,
        maint_clean,
        maint_invalidate,
        maint_set_way,
        maint_way,
        maint_addr,
        block_valid,
        block_way,
        block_set,
        block_set_mask,
        miss_rsp.ready,
        dma.ar_valid,
        dma.ar_addr,
        dma.ar_len,
        dma.ar_tag,
        dma.aw_valid,
        dma.aw_addr,
        dma.aw_len,
        dma.aw_tag,
        dma.w_valid,
        dma.w_data,
        dma.w_strb,
        dma.w_last
    };
  end else begin : g_miss
    scn_miss u_miss (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .tile_id_i         (tile_id_i),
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
        .read_err          (err_reports[ErrMissRead]),
        .write_err         (err_reports[ErrMissWrite]),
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
  end

  // Reconfiguration outputs that only the cache build uses
  logic unused_inputs;
  assign unused_inputs = ^{reconf_unlock, reconf_index};

endmodule
