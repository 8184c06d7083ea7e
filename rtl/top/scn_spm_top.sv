// Scratchpad build of the tile L2: all ways scratchpad and event lines, DRAM reached over the network.
module scn_spm_top
  import scn_pkg::*;
(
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

  // NO MEMORY PORT IN THIS BUILD
  logic [  MemIdW-1:0] m_axi_awid;
  logic [  PaddrW-1:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic                m_axi_awlock;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic                m_axi_awvalid;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_wvalid;
  logic                m_axi_bready;
  logic [  MemIdW-1:0] m_axi_arid;
  logic [  PaddrW-1:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic                m_axi_arlock;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic                m_axi_arvalid;
  logic                m_axi_rready;

  logic                unused_memory_port;
  assign unused_memory_port = ^{
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awlock,
      m_axi_awcache,
      m_axi_awprot,
      m_axi_awvalid,
      m_axi_wdata,
      m_axi_wstrb,
      m_axi_wlast,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arlock,
      m_axi_arcache,
      m_axi_arprot,
      m_axi_arvalid,
      m_axi_rready
  };

  scn_tile #(
      .Spm(1'b1)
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
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready ('0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  ('0),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  ('0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready ('0),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   ('0),
      .m_axi_rlast   ('0),
      .m_axi_rvalid  ('0),
      .m_axi_rready  (m_axi_rready),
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

endmodule
