// Memory tile: the home agent of directory coherence and the packet slots behind flat ports.
module scn_mem_top
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             mem_rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // NETWORK LINK, OUTPUT
    output logic                   noc_out_valid,
    output logic [ HomeClassW-1:0] noc_out_class,
    output logic                   noc_out_head,
    output logic                   noc_out_tail,
    output logic                   noc_out_poison,
    output logic [      FlitW-1:0] noc_out_data,
    input  logic [HomeClasses-1:0] noc_out_credit,

    // NETWORK LINK, INPUT
    input  logic                   noc_in_valid,
    input  logic [ HomeClassW-1:0] noc_in_class,
    input  logic                   noc_in_head,
    input  logic                   noc_in_tail,
    input  logic                   noc_in_poison,
    input  logic [      FlitW-1:0] noc_in_data,
    output logic [HomeClasses-1:0] noc_in_credit,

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

  // CONFIGURATION, COUNTS AND STATUS
  home_config_t home_config;
  home_counts_t in_counts;
  home_counts_t dir_counts;
  home_counts_t probe_counts;
  home_counts_t counts;
  logic         init_done;
  logic         entries_idle;
  logic         slots_outstanding;
  logic         mem_outstanding;

  assign counts = in_counts | dir_counts | probe_counts;

  // UNIT INTERFACES
  scn_flit_if request_in ();
  scn_flit_if reply_in ();
  scn_flit_if probe_in ();
  scn_flit_if reply_out ();
  scn_flit_if probe_out ();
  logic  bad_class;
  flit_t bad_class_flit;

  scn_home_req_if coh_req ();
  scn_home_req_if nc_req ();
  scn_home_answer_if answers ();
  scn_home_dir_if dir ();
  scn_home_probe_if probes ();
  scn_home_dram_if dram ();
  scn_home_slot_dram_if slot_dram ();
  scn_home_busy_if busy ();
  scn_home_reply_if entry_replies ();
  scn_home_reply_if slot_replies ();
  scn_home_row_write_if in_write ();
  scn_home_row_write_if mem_write ();
  scn_home_row_read_if out_read ();
  scn_home_row_read_if mem_read ();
  scn_home_err_if err_reports[HomeErrReporters] ();

  // LINK
  scn_home_link u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .noc_out_valid   (noc_out_valid),
      .noc_out_class   (noc_out_class),
      .noc_out_head    (noc_out_head),
      .noc_out_tail    (noc_out_tail),
      .noc_out_poison  (noc_out_poison),
      .noc_out_data    (noc_out_data),
      .noc_out_credit  (noc_out_credit),
      .noc_in_valid    (noc_in_valid),
      .noc_in_class    (noc_in_class),
      .noc_in_head     (noc_in_head),
      .noc_in_tail     (noc_in_tail),
      .noc_in_poison   (noc_in_poison),
      .noc_in_data     (noc_in_data),
      .noc_in_credit   (noc_in_credit),
      .reply_out       (reply_out),
      .probe_out       (probe_out),
      .request_in      (request_in),
      .reply_in        (reply_in),
      .probe_in        (probe_in),
      .bad_class_o     (bad_class),
      .bad_class_flit_o(bad_class_flit)
  );

  // INPUT
  scn_home_in u_in (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_id_i       (tile_id_i),
      .config_i        (home_config),
      .request_in      (request_in),
      .reply_in        (reply_in),
      .probe_in        (probe_in),
      .bad_class_i     (bad_class),
      .bad_class_flit_i(bad_class_flit),
      .coh_req         (coh_req),
      .nc_req          (nc_req),
      .answers         (answers),
      .row_write       (in_write),
      .err             (err_reports[HomeErrIn]),
      .counts_o        (in_counts)
  );

  // TRANSACTION ENTRIES AND DIRECTORY
  scn_home_tbe u_tbe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .config_i   (home_config),
      .init_done_i(init_done),
      .req        (coh_req),
      .answer     (answers),
      .probe      (probes),
      .dram       (dram),
      .reply      (entry_replies),
      .busy       (busy),
      .dir        (dir),
      .err        (err_reports[HomeErrTbe]),
      .idle_o     (entries_idle)
  );

  scn_home_dir u_dir (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .config_i   (home_config),
      .dir        (dir),
      .err        (err_reports[HomeErrDir]),
      .counts_o   (dir_counts),
      .init_done_o(init_done)
  );

  // PACKET SLOTS
  scn_home_nc u_nc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .requests     (nc_req),
      .busy         (busy),
      .dram         (slot_dram),
      .replies      (slot_replies),
      .outstanding_o(slots_outstanding)
  );

  // ROW BUFFERS
  scn_home_rows u_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_write     (in_write),
      .mem_write    (mem_write),
      .out_read     (out_read),
      .mem_read     (mem_read),
      .requests     (coh_req),
      .slot_requests(nc_req)
  );

  // PROBES AND REPLIES
  scn_home_probe u_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .incarnation_i(home_config.incarnation),
      .tile_number_i(home_config.tile_number),
      .probe        (probes),
      .flit_out     (probe_out),
      .counts_o     (probe_counts)
  );

  scn_home_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .incarnation_i(home_config.incarnation),
      .entry_reply  (entry_replies),
      .slot_reply   (slot_replies),
      .row_read     (out_read),
      .flit_out     (reply_out)
  );

  // MEMORY PORT
  logic [  MemIdW-1:0] home_axi_awid;
  logic [  PaddrW-1:0] home_axi_awaddr;
  logic [         7:0] home_axi_awlen;
  logic [         2:0] home_axi_awsize;
  logic [         1:0] home_axi_awburst;
  logic                home_axi_awlock;
  logic [         3:0] home_axi_awcache;
  logic [         2:0] home_axi_awprot;
  logic                home_axi_awvalid;
  logic                home_axi_awready;
  logic [AxiDataW-1:0] home_axi_wdata;
  logic [AxiStrbW-1:0] home_axi_wstrb;
  logic                home_axi_wlast;
  logic                home_axi_wvalid;
  logic                home_axi_wready;
  logic [  MemIdW-1:0] home_axi_bid;
  logic [         1:0] home_axi_bresp;
  logic                home_axi_bvalid;
  logic                home_axi_bready;
  logic [  MemIdW-1:0] home_axi_arid;
  logic [  PaddrW-1:0] home_axi_araddr;
  logic [         7:0] home_axi_arlen;
  logic [         2:0] home_axi_arsize;
  logic [         1:0] home_axi_arburst;
  logic                home_axi_arlock;
  logic [         3:0] home_axi_arcache;
  logic [         2:0] home_axi_arprot;
  logic                home_axi_arvalid;
  logic                home_axi_arready;
  logic [  MemIdW-1:0] home_axi_rid;
  logic [AxiDataW-1:0] home_axi_rdata;
  logic [         1:0] home_axi_rresp;
  logic                home_axi_rlast;
  logic                home_axi_rvalid;
  logic                home_axi_rready;


  scn_home_mem u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dram         (dram),
      .slots        (slot_dram),
      .rows_write   (mem_write),
      .rows_read    (mem_read),
      .err          (err_reports[HomeErrMem]),
      .outstanding_o(mem_outstanding),
      .m_axi_awid   (home_axi_awid),
      .m_axi_awaddr (home_axi_awaddr),
      .m_axi_awlen  (home_axi_awlen),
      .m_axi_awsize (home_axi_awsize),
      .m_axi_awburst(home_axi_awburst),
      .m_axi_awlock (home_axi_awlock),
      .m_axi_awcache(home_axi_awcache),
      .m_axi_awprot (home_axi_awprot),
      .m_axi_awvalid(home_axi_awvalid),
      .m_axi_awready(home_axi_awready),
      .m_axi_wdata  (home_axi_wdata),
      .m_axi_wstrb  (home_axi_wstrb),
      .m_axi_wlast  (home_axi_wlast),
      .m_axi_wvalid (home_axi_wvalid),
      .m_axi_wready (home_axi_wready),
      .m_axi_bid    (home_axi_bid),
      .m_axi_bresp  (home_axi_bresp),
      .m_axi_bvalid (home_axi_bvalid),
      .m_axi_bready (home_axi_bready),
      .m_axi_arid   (home_axi_arid),
      .m_axi_araddr (home_axi_araddr),
      .m_axi_arlen  (home_axi_arlen),
      .m_axi_arsize (home_axi_arsize),
      .m_axi_arburst(home_axi_arburst),
      .m_axi_arlock (home_axi_arlock),
      .m_axi_arcache(home_axi_arcache),
      .m_axi_arprot (home_axi_arprot),
      .m_axi_arvalid(home_axi_arvalid),
      .m_axi_arready(home_axi_arready),
      .m_axi_rid    (home_axi_rid),
      .m_axi_rdata  (home_axi_rdata),
      .m_axi_rresp  (home_axi_rresp),
      .m_axi_rlast  (home_axi_rlast),
      .m_axi_rvalid (home_axi_rvalid),
      .m_axi_rready (home_axi_rready)
  );

  // MEMORY PORT ISOLATION
  scn_mem_isolator u_isolator (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mem_rst_ni(mem_rst_ni),
      .s_axi_awid(home_axi_awid),
      .s_axi_awaddr(home_axi_awaddr),
      .s_axi_awlen(home_axi_awlen),
      .s_axi_awsize(home_axi_awsize),
      .s_axi_awburst(home_axi_awburst),
      .s_axi_awlock(home_axi_awlock),
      .s_axi_awcache(home_axi_awcache),
      .s_axi_awprot(home_axi_awprot),
      .s_axi_awvalid(home_axi_awvalid),
      .s_axi_awready(home_axi_awready),
      .s_axi_wdata(home_axi_wdata),
      .s_axi_wstrb(home_axi_wstrb),
      .s_axi_wlast(home_axi_wlast),
      .s_axi_wvalid(home_axi_wvalid),
      .s_axi_wready(home_axi_wready),
      .s_axi_bid(home_axi_bid),
      .s_axi_bresp(home_axi_bresp),
      .s_axi_bvalid(home_axi_bvalid),
      .s_axi_bready(home_axi_bready),
      .s_axi_arid(home_axi_arid),
      .s_axi_araddr(home_axi_araddr),
      .s_axi_arlen(home_axi_arlen),
      .s_axi_arsize(home_axi_arsize),
      .s_axi_arburst(home_axi_arburst),
      .s_axi_arlock(home_axi_arlock),
      .s_axi_arcache(home_axi_arcache),
      .s_axi_arprot(home_axi_arprot),
      .s_axi_arvalid(home_axi_arvalid),
      .s_axi_arready(home_axi_arready),
      .s_axi_rid(home_axi_rid),
      .s_axi_rdata(home_axi_rdata),
      .s_axi_rresp(home_axi_rresp),
      .s_axi_rlast(home_axi_rlast),
      .s_axi_rvalid(home_axi_rvalid),
      .s_axi_rready(home_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );


  // REGISTERS
  scn_home_csr u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .tile_id_i  (tile_id_i),
      .init_done_i(init_done),
      .idle_i     (entries_idle && !slots_outstanding && !mem_outstanding),
      .counts_i   (counts),
      .err_reports(err_reports),
      .irq_o      (irq_o),
      .config_o   (home_config)
  );

endmodule
