// AXI master of the miss unit with its DRAM interface as flat ports, a layout top.
module scn_miss_axi_pnr
  import scn_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                miss_ar_valid_i,
    output logic                miss_ar_ready_o,
    input  logic [   MshrW-1:0] miss_ar_id_i,
    input  logic [  PaddrW-1:0] miss_ar_addr_i,
    input  logic [ AxiLenW-1:0] miss_ar_len_i,
    input  logic                miss_ar_cached_i,
    input  logic                miss_aw_valid_i,
    output logic                miss_aw_ready_o,
    input  logic [   MshrW-1:0] miss_aw_id_i,
    input  logic [  PaddrW-1:0] miss_aw_addr_i,
    input  logic [ AxiLenW-1:0] miss_aw_len_i,
    input  logic                miss_aw_cached_i,
    input  logic                miss_w_valid_i,
    output logic                miss_w_ready_o,
    input  logic [AxiDataW-1:0] miss_w_data_i,
    input  logic [AxiStrbW-1:0] miss_w_strb_i,
    input  logic                miss_w_last_i,
    output logic                miss_r_valid_o,
    output logic [   MshrW-1:0] miss_r_id_o,
    output logic [AxiDataW-1:0] miss_r_data_o,
    output logic                miss_r_last_o,
    output logic                miss_r_error_o,
    output logic                miss_b_valid_o,
    output logic [   MshrW-1:0] miss_b_id_o,
    output logic                miss_b_error_o,

    // DRAM BURSTS
    input  logic                dma_ar_valid_i,
    output logic                dma_ar_ready_o,
    input  logic [  PaddrW-1:0] dma_ar_addr_i,
    input  logic [ AxiLenW-1:0] dma_ar_len_i,
    input  logic [ DmaTagW-1:0] dma_ar_tag_i,
    output logic                dma_r_valid_o,
    output logic [AxiDataW-1:0] dma_r_data_o,
    output logic [ DmaTagW-1:0] dma_r_tag_o,
    output logic                dma_r_last_o,
    output logic                dma_r_error_o,
    input  logic                dma_aw_valid_i,
    output logic                dma_aw_ready_o,
    input  logic [  PaddrW-1:0] dma_aw_addr_i,
    input  logic [ AxiLenW-1:0] dma_aw_len_i,
    input  logic [ DmaTagW-1:0] dma_aw_tag_i,
    input  logic                dma_w_valid_i,
    output logic                dma_w_ready_o,
    input  logic [AxiDataW-1:0] dma_w_data_i,
    input  logic [AxiStrbW-1:0] dma_w_strb_i,
    input  logic                dma_w_last_i,
    output logic                dma_b_valid_o,
    output logic [ DmaTagW-1:0] dma_b_tag_o,
    output logic                dma_b_error_o,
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

  scn_dma_if dma ();

  assign dma.ar_valid = dma_ar_valid_i;
  assign dma_ar_ready_o = dma.ar_ready;
  assign dma.ar_addr = dma_ar_addr_i;
  assign dma.ar_len = dma_ar_len_i;
  assign dma.ar_tag = dma_ar_tag_i;
  assign dma_r_valid_o = dma.r_valid;
  assign dma_r_data_o = dma.r_data;
  assign dma_r_tag_o = dma.r_tag;
  assign dma_r_last_o = dma.r_last;
  assign dma_r_error_o = dma.r_error;
  assign dma.aw_valid = dma_aw_valid_i;
  assign dma_aw_ready_o = dma.aw_ready;
  assign dma.aw_addr = dma_aw_addr_i;
  assign dma.aw_len = dma_aw_len_i;
  assign dma.aw_tag = dma_aw_tag_i;
  assign dma.w_valid = dma_w_valid_i;
  assign dma_w_ready_o = dma.w_ready;
  assign dma.w_data = dma_w_data_i;
  assign dma.w_strb = dma_w_strb_i;
  assign dma.w_last = dma_w_last_i;
  assign dma_b_valid_o = dma.b_valid;
  assign dma_b_tag_o = dma.b_tag;
  assign dma_b_error_o = dma.b_error;

  scn_miss_axi u_miss_axi (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .miss_ar_valid_i(miss_ar_valid_i),
      .miss_ar_ready_o(miss_ar_ready_o),
      .miss_ar_id_i(miss_ar_id_i),
      .miss_ar_addr_i(miss_ar_addr_i),
      .miss_ar_len_i(miss_ar_len_i),
      .miss_ar_cached_i(miss_ar_cached_i),
      .miss_aw_valid_i(miss_aw_valid_i),
      .miss_aw_ready_o(miss_aw_ready_o),
      .miss_aw_id_i(miss_aw_id_i),
      .miss_aw_addr_i(miss_aw_addr_i),
      .miss_aw_len_i(miss_aw_len_i),
      .miss_aw_cached_i(miss_aw_cached_i),
      .miss_w_valid_i(miss_w_valid_i),
      .miss_w_ready_o(miss_w_ready_o),
      .miss_w_data_i(miss_w_data_i),
      .miss_w_strb_i(miss_w_strb_i),
      .miss_w_last_i(miss_w_last_i),
      .miss_r_valid_o(miss_r_valid_o),
      .miss_r_id_o(miss_r_id_o),
      .miss_r_data_o(miss_r_data_o),
      .miss_r_last_o(miss_r_last_o),
      .miss_r_error_o(miss_r_error_o),
      .miss_b_valid_o(miss_b_valid_o),
      .miss_b_id_o(miss_b_id_o),
      .miss_b_error_o(miss_b_error_o),
      .dma(dma),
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
