// Cache build of the tile L2: cache, scratchpad and network interface behind flat ports.
module scn_cache_top
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             mem_rst_ni,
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


  // TILE TO ISOLATOR
  logic [  MemIdW-1:0] tile_axi_awid;
  logic [  PaddrW-1:0] tile_axi_awaddr;
  logic [         7:0] tile_axi_awlen;
  logic [         2:0] tile_axi_awsize;
  logic [         1:0] tile_axi_awburst;
  logic                tile_axi_awlock;
  logic [         3:0] tile_axi_awcache;
  logic [         2:0] tile_axi_awprot;
  logic                tile_axi_awvalid;
  logic                tile_axi_awready;
  logic [AxiDataW-1:0] tile_axi_wdata;
  logic [AxiStrbW-1:0] tile_axi_wstrb;
  logic                tile_axi_wlast;
  logic                tile_axi_wvalid;
  logic                tile_axi_wready;
  logic [  MemIdW-1:0] tile_axi_bid;
  logic [         1:0] tile_axi_bresp;
  logic                tile_axi_bvalid;
  logic                tile_axi_bready;
  logic [  MemIdW-1:0] tile_axi_arid;
  logic [  PaddrW-1:0] tile_axi_araddr;
  logic [         7:0] tile_axi_arlen;
  logic [         2:0] tile_axi_arsize;
  logic [         1:0] tile_axi_arburst;
  logic                tile_axi_arlock;
  logic [         3:0] tile_axi_arcache;
  logic [         2:0] tile_axi_arprot;
  logic                tile_axi_arvalid;
  logic                tile_axi_arready;
  logic [  MemIdW-1:0] tile_axi_rid;
  logic [AxiDataW-1:0] tile_axi_rdata;
  logic [         1:0] tile_axi_rresp;
  logic                tile_axi_rlast;
  logic                tile_axi_rvalid;
  logic                tile_axi_rready;

  scn_tile #(
      .Spm(1'b0)
  ) u_tile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awuser  (s_axi_awuser),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_aruser  (s_axi_aruser),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axi_awid    (tile_axi_awid),
      .m_axi_awaddr  (tile_axi_awaddr),
      .m_axi_awlen   (tile_axi_awlen),
      .m_axi_awsize  (tile_axi_awsize),
      .m_axi_awburst (tile_axi_awburst),
      .m_axi_awlock  (tile_axi_awlock),
      .m_axi_awcache (tile_axi_awcache),
      .m_axi_awprot  (tile_axi_awprot),
      .m_axi_awvalid (tile_axi_awvalid),
      .m_axi_awready (tile_axi_awready),
      .m_axi_wdata   (tile_axi_wdata),
      .m_axi_wstrb   (tile_axi_wstrb),
      .m_axi_wlast   (tile_axi_wlast),
      .m_axi_wvalid  (tile_axi_wvalid),
      .m_axi_wready  (tile_axi_wready),
      .m_axi_bid     (tile_axi_bid),
      .m_axi_bresp   (tile_axi_bresp),
      .m_axi_bvalid  (tile_axi_bvalid),
      .m_axi_bready  (tile_axi_bready),
      .m_axi_arid    (tile_axi_arid),
      .m_axi_araddr  (tile_axi_araddr),
      .m_axi_arlen   (tile_axi_arlen),
      .m_axi_arsize  (tile_axi_arsize),
      .m_axi_arburst (tile_axi_arburst),
      .m_axi_arlock  (tile_axi_arlock),
      .m_axi_arcache (tile_axi_arcache),
      .m_axi_arprot  (tile_axi_arprot),
      .m_axi_arvalid (tile_axi_arvalid),
      .m_axi_arready (tile_axi_arready),
      .m_axi_rid     (tile_axi_rid),
      .m_axi_rdata   (tile_axi_rdata),
      .m_axi_rresp   (tile_axi_rresp),
      .m_axi_rlast   (tile_axi_rlast),
      .m_axi_rvalid  (tile_axi_rvalid),
      .m_axi_rready  (tile_axi_rready),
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
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq_o         (irq_o)
  );

  // MEMORY PORT ISOLATION
  scn_mem_isolator u_isolator (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mem_rst_ni(mem_rst_ni),
      .s_axi_awid(tile_axi_awid),
      .s_axi_awaddr(tile_axi_awaddr),
      .s_axi_awlen(tile_axi_awlen),
      .s_axi_awsize(tile_axi_awsize),
      .s_axi_awburst(tile_axi_awburst),
      .s_axi_awlock(tile_axi_awlock),
      .s_axi_awcache(tile_axi_awcache),
      .s_axi_awprot(tile_axi_awprot),
      .s_axi_awvalid(tile_axi_awvalid),
      .s_axi_awready(tile_axi_awready),
      .s_axi_wdata(tile_axi_wdata),
      .s_axi_wstrb(tile_axi_wstrb),
      .s_axi_wlast(tile_axi_wlast),
      .s_axi_wvalid(tile_axi_wvalid),
      .s_axi_wready(tile_axi_wready),
      .s_axi_bid(tile_axi_bid),
      .s_axi_bresp(tile_axi_bresp),
      .s_axi_bvalid(tile_axi_bvalid),
      .s_axi_bready(tile_axi_bready),
      .s_axi_arid(tile_axi_arid),
      .s_axi_araddr(tile_axi_araddr),
      .s_axi_arlen(tile_axi_arlen),
      .s_axi_arsize(tile_axi_arsize),
      .s_axi_arburst(tile_axi_arburst),
      .s_axi_arlock(tile_axi_arlock),
      .s_axi_arcache(tile_axi_arcache),
      .s_axi_arprot(tile_axi_arprot),
      .s_axi_arvalid(tile_axi_arvalid),
      .s_axi_arready(tile_axi_arready),
      .s_axi_rid(tile_axi_rid),
      .s_axi_rdata(tile_axi_rdata),
      .s_axi_rresp(tile_axi_rresp),
      .s_axi_rlast(tile_axi_rlast),
      .s_axi_rvalid(tile_axi_rvalid),
      .s_axi_rready(tile_axi_rready),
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

endmodule
