// Memory-port isolator: the memory side keeps to the AXI rules while the tile alone is reset.
module scn_mem_isolator
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

    // TILE SIDE
    input  logic [  MemIdW-1:0] s_axi_awid,
    input  logic [  PaddrW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [  MemIdW-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [  MemIdW-1:0] s_axi_arid,
    input  logic [  PaddrW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [  MemIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // MEMORY SIDE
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

  // One transaction per ID and channel, so the counts never pass the number of IDs.
  localparam int unsigned MaxOutstanding = 1 << MemIdW;
  localparam int unsigned CountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned BurstPtrW = $clog2(MaxOutstanding);
  localparam int unsigned AddressW = MemIdW + PaddrW + 8 + 3 + 2 + 1 + 4 + 3;
  localparam int unsigned WriteW = AxiDataW + AxiStrbW + 1;

  // ISOLATION STATE
  logic              drain_q;
  logic [CountW-1:0] reads_q;
  logic [CountW-1:0] writes_q;
  logic [CountW-1:0] bursts_q;  // write addresses taken whose data is not complete
  logic              idle;
  logic              isolating;

  assign idle = (reads_q == '0) && (writes_q == '0) && (bursts_q == '0);
  assign isolating = !rst_ni || !mem_rst_ni || (drain_q && !idle);

  always_ff @(posedge clk_i) begin
    if (!mem_rst_ni) begin
      drain_q <= 1'b0;
    end else if (!rst_ni) begin
      drain_q <= 1'b1;
    end else if (idle) begin
      drain_q <= 1'b0;
    end
  end

  // ADDRESS SLICES
  logic aw_slice_ready;
  logic aw_take;
  logic ar_slice_ready;
  logic ar_take;

  assign s_axi_awready = !isolating && aw_slice_ready && (writes_q != CountW'(MaxOutstanding))
      && (bursts_q != CountW'(MaxOutstanding));
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign s_axi_arready = !isolating && ar_slice_ready && (reads_q != CountW'(MaxOutstanding));
  assign ar_take = s_axi_arvalid && s_axi_arready;

  scn_mem_slice #(
      .Width(AddressW)
  ) u_aw_slice (
      .clk_i(clk_i),
      .mem_rst_ni(mem_rst_ni),
      .valid_i(aw_take),
      .ready_o(aw_slice_ready),
      .data_i({
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awlock,
        s_axi_awcache,
        s_axi_awprot
      }),
      .valid_o(m_axi_awvalid),
      .ready_i(m_axi_awready),
      .data_o({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      })
  );

  scn_mem_slice #(
      .Width(AddressW)
  ) u_ar_slice (
      .clk_i(clk_i),
      .mem_rst_ni(mem_rst_ni),
      .valid_i(ar_take),
      .ready_o(ar_slice_ready),
      .data_i({
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arlock,
        s_axi_arcache,
        s_axi_arprot
      }),
      .valid_o(m_axi_arvalid),
      .ready_i(m_axi_arready),
      .data_o({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      })
  );

  // BURST LENGTHS IN ADDRESS ORDER
  logic [  AxiLenW-1:0] burst_len_q  [MaxOutstanding];
  logic [BurstPtrW-1:0] burst_head_q;
  logic [BurstPtrW-1:0] burst_tail_q;
  logic [  AxiLenW-1:0] beat_q;
  logic                 beat_last;

  assign beat_last = (beat_q == burst_len_q[burst_head_q]);

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      burst_len_q[burst_tail_q] <= s_axi_awlen;
    end
  end

  // WRITE DATA SLICE
  // While isolating, the beats still owed to bursts already taken are made here with no strobes.
  logic                w_slice_ready;
  logic                w_valid;
  logic [AxiDataW-1:0] w_data;
  logic [AxiStrbW-1:0] w_strb;
  logic                w_last;
  logic                w_take;

  assign s_axi_wready = !isolating && w_slice_ready && (bursts_q != '0);
  assign w_valid = (bursts_q != '0) && (isolating || s_axi_wvalid);
  assign w_data = isolating ? '0 : s_axi_wdata;
  assign w_strb = isolating ? '0 : s_axi_wstrb;
  assign w_last = isolating ? beat_last : s_axi_wlast;
  assign w_take = w_valid && w_slice_ready;

  scn_mem_slice #(
      .Width(WriteW)
  ) u_w_slice (
      .clk_i     (clk_i),
      .mem_rst_ni(mem_rst_ni),
      .valid_i   (w_valid),
      .ready_o   (w_slice_ready),
      .data_i    ({w_data, w_strb, w_last}),
      .valid_o   (m_axi_wvalid),
      .ready_i   (m_axi_wready),
      .data_o    ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // RESPONSES
  // Old responses are taken and dropped; the tile sees none while isolating.
  logic r_done;
  logic b_done;

  assign s_axi_rid = m_axi_rid;
  assign s_axi_rdata = m_axi_rdata;
  assign s_axi_rresp = m_axi_rresp;
  assign s_axi_rlast = m_axi_rlast;
  assign s_axi_rvalid = m_axi_rvalid && !isolating;
  assign m_axi_rready = mem_rst_ni && (isolating || s_axi_rready);
  assign r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  assign s_axi_bid = m_axi_bid;
  assign s_axi_bresp = m_axi_bresp;
  assign s_axi_bvalid = m_axi_bvalid && !isolating;
  assign m_axi_bready = mem_rst_ni && (isolating || s_axi_bready);
  assign b_done = m_axi_bvalid && m_axi_bready;

  // COUNTERS
  always_ff @(posedge clk_i) begin
    if (!mem_rst_ni) begin
      reads_q      <= '0;
      writes_q     <= '0;
      bursts_q     <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      beat_q       <= '0;
    end else begin
      reads_q <= reads_q + CountW'(ar_take) - CountW'(r_done);
      writes_q <= writes_q + CountW'(aw_take) - CountW'(b_done);
      bursts_q <= bursts_q + CountW'(aw_take) - CountW'(w_take && beat_last);
      burst_tail_q <= burst_tail_q + BurstPtrW'(aw_take);
      burst_head_q <= burst_head_q + BurstPtrW'(w_take && beat_last);
      if (w_take) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
    end
  end

endmodule
