// AXI4 master of the memory port: the miss unit and NI-out's DRAM bursts share its channels.
module scn_miss_axi
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MISS UNIT, IDs 0 to 15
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

    // NI-OUT DRAM BURSTS, IDs 16 to 31
    scn_dma_if.mem dma,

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

  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [2:0] SizeRow = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned OrderDepth = 2 * NumMshrs;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  // ADDRESS CHANNELS
  logic               ar_cached;
  logic               aw_cached;
  logic [AxiLenW-1:0] ar_len;
  logic [AxiLenW-1:0] aw_len;

  scn_miss_address u_read_address (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .miss_valid_i (miss_ar_valid_i),
      .miss_ready_o (miss_ar_ready_o),
      .miss_id_i    (miss_ar_id_i),
      .miss_addr_i  (miss_ar_addr_i),
      .miss_len_i   (miss_ar_len_i),
      .miss_cached_i(miss_ar_cached_i),
      .dma_valid_i  (dma.ar_valid),
      .dma_ready_o  (dma.ar_ready),
      .dma_tag_i    (dma.ar_tag),
      .dma_addr_i   (dma.ar_addr),
      .dma_len_i    (dma.ar_len),
      .valid_o      (m_axi_arvalid),
      .ready_i      (m_axi_arready),
      .id_o         (m_axi_arid),
      .addr_o       (m_axi_araddr),
      .len_o        (ar_len),
      .cached_o     (ar_cached)
  );

  scn_miss_address u_write_address (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .miss_valid_i (miss_aw_valid_i),
      .miss_ready_o (miss_aw_ready_o),
      .miss_id_i    (miss_aw_id_i),
      .miss_addr_i  (miss_aw_addr_i),
      .miss_len_i   (miss_aw_len_i),
      .miss_cached_i(miss_aw_cached_i),
      .dma_valid_i  (dma.aw_valid),
      .dma_ready_o  (dma.aw_ready),
      .dma_tag_i    (dma.aw_tag),
      .dma_addr_i   (dma.aw_addr),
      .dma_len_i    (dma.aw_len),
      .valid_o      (m_axi_awvalid),
      .ready_i      (m_axi_awready),
      .id_o         (m_axi_awid),
      .addr_o       (m_axi_awaddr),
      .len_o        (aw_len),
      .cached_o     (aw_cached)
  );

  assign m_axi_arlen   = ar_len;
  assign m_axi_arsize  = SizeRow;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = ar_cached ? CacheModifiable : 4'b0000;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_awlen   = aw_len;
  assign m_axi_awsize  = SizeRow;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = aw_cached ? CacheModifiable : 4'b0000;
  assign m_axi_awprot  = 3'b000;

  // WRITE DATA IN ADDRESS ORDER
  // Each side has at most 16 writes outstanding, so 32 entries never fill.
  logic [ OrderDepth-1:0] order_dma_q;
  logic [  OrderPtrW-1:0] order_head_q;
  logic [  OrderPtrW-1:0] order_tail_q;
  logic [OrderCountW-1:0] order_count_q;
  logic                   order_push;
  logic                   order_pop;
  logic                   w_dma;

  assign order_push = m_axi_awvalid && m_axi_awready;
  assign w_dma = order_dma_q[order_head_q];
  assign order_pop = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_dma_q   <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_dma_q[order_tail_q] <= m_axi_awid[MemIdW-1];
      end
      order_tail_q  <= order_tail_q + OrderPtrW'(order_push);
      order_head_q  <= order_head_q + OrderPtrW'(order_pop);
      order_count_q <= order_count_q + OrderCountW'(order_push) - OrderCountW'(order_pop);
    end
  end

  logic order_valid;

  assign order_valid = (order_count_q != '0);
  assign m_axi_wvalid = rst_ni && order_valid && (w_dma ? dma.w_valid : miss_w_valid_i);
  assign m_axi_wdata = w_dma ? dma.w_data : miss_w_data_i;
  assign m_axi_wstrb = w_dma ? dma.w_strb : miss_w_strb_i;
  assign m_axi_wlast = w_dma ? dma.w_last : miss_w_last_i;
  assign dma.w_ready = order_valid && w_dma && m_axi_wready;
  assign miss_w_ready_o = order_valid && !w_dma && m_axi_wready;

  // RESPONSES BY ID
  // Both sides always sink their responses; in reset the port takes nothing.
  logic r_dma;
  logic b_dma;

  assign m_axi_rready = rst_ni;
  assign m_axi_bready = rst_ni;
  assign r_dma = m_axi_rid[MemIdW-1];
  assign b_dma = m_axi_bid[MemIdW-1];

  assign miss_r_valid_o = m_axi_rvalid && m_axi_rready && !r_dma;
  assign miss_r_id_o = m_axi_rid[MshrW-1:0];
  assign miss_r_data_o = m_axi_rdata;
  assign miss_r_last_o = m_axi_rlast;
  assign miss_r_error_o = (m_axi_rresp != 2'b00);
  assign dma.r_valid = m_axi_rvalid && m_axi_rready && r_dma;
  assign dma.r_tag = m_axi_rid[DmaTagW-1:0];
  assign dma.r_data = m_axi_rdata;
  assign dma.r_last = m_axi_rlast;
  assign dma.r_error = (m_axi_rresp != 2'b00);

  assign miss_b_valid_o = m_axi_bvalid && m_axi_bready && !b_dma;
  assign miss_b_id_o = m_axi_bid[MshrW-1:0];
  assign miss_b_error_o = (m_axi_bresp != 2'b00);
  assign dma.b_valid = m_axi_bvalid && m_axi_bready && b_dma;
  assign dma.b_tag = m_axi_bid[DmaTagW-1:0];
  assign dma.b_error = (m_axi_bresp != 2'b00);

endmodule
