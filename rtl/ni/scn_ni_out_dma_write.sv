// DRAM-destination packets of the cache build as write bursts, each credited to its counter after BRESP.
module scn_ni_out_dma_write
  import scn_pkg::*;
#(
    parameter logic [ReqTagW-1:0] AddTag = '0  // rtag of the counter adds, answered and ignored
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // PACKETS WITH A DRAM TARGET
    input  logic  flit_valid_i,
    output logic  flit_ready_o,
    input  flit_t flit_i,

    // WRITE BURSTS
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [  PaddrW-1:0] aw_addr_o,
    output logic [ AxiLenW-1:0] aw_len_o,
    output logic [ DmaTagW-1:0] aw_tag_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    output logic                w_last_o,
    input  logic                b_valid_i,
    input  logic [ DmaTagW-1:0] b_tag_i,
    input  logic                b_error_i,

    // COUNTER LOOKUP
    output logic                     lookup_o,
    output logic        [PaddrW-1:0] lookup_addr_o,
    input  logic                     lookup_grant_i,
    input  region_hit_t              lookup_result_i,
    input  logic                     lookup_epoch_i,
    output logic        [       1:0] unlanded_o,

    // COUNTER ADDS
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,

    // ERRORS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned LaneW = RowOffsetW;
  localparam int unsigned SpanW = PacketLenW + 1;

  // BURSTS IN FLIGHT
  logic [NumDmaBursts-1:0] busy_q;
  logic [NumDmaBursts-1:0] failed_q;
  logic [NumDmaBursts-1:0] mem_error_q;
  logic [      PaddrW-1:0] ack_q        [NumDmaBursts];
  logic [      PaddrW-1:0] addr_q       [NumDmaBursts];
  logic [     DomainW-1:0] owner_q      [NumDmaBursts];
  logic [  PacketLenW-1:0] length_q     [NumDmaBursts];
  logic [NumDmaBursts-1:0] free_first;
  logic [     DmaTagW-1:0] first_free;
  logic [     DmaTagW-1:0] free_tag;
  logic                    tag_free;
  logic                    aw_waiting_q;
  logic [     DmaTagW-1:0] aw_tag_q;

  assign free_first = ~busy_q & (busy_q + 1'b1);
  assign tag_free   = (busy_q != '1);

  always_comb begin
    first_free = '0;
    for (int tag = 0; tag < NumDmaBursts; tag++) begin
      if (free_first[tag]) begin
        first_free |= DmaTagW'(tag);
      end
    end
  end

  // A waiting AW keeps its tag, although a lower one may free meanwhile.
  assign free_tag = aw_waiting_q ? aw_tag_q : first_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= aw_valid_o && !aw_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_tag_q <= free_tag;
  end

  // ADDRESS AND DATA
  // A packet's head flit becomes the AW, and its data flits, already in the target's byte lanes,
  // become the W beats. A poisoned flit is written with no strobe and fails the burst.
  noc_header_t               header;
  logic                      in_data_q;
  logic        [DmaTagW-1:0] cur_tag_q;
  logic        [AxiLenW-1:0] beat_q;
  logic        [AxiLenW-1:0] last_beat_q;
  logic        [  LaneW-1:0] first_lane_q;
  logic        [  LaneW-1:0] end_lane_q;
  logic        [  SpanW-1:0] span;
  logic                      aw_fire;
  logic                      w_fire;
  logic        [  LaneW-1:0] low_lane;
  logic        [  LaneW-1:0] high_lane;

  assign header = noc_header_t'(flit_i.data);

  logic unused_flit;
  assign unused_flit = ^{flit_i.cls, flit_i.head, header};
  assign span = SpanW'(header.target[LaneW-1:0]) + SpanW'(header.length);

  assign aw_valid_o = flit_valid_i && !in_data_q && tag_free;
  assign aw_addr_o = {header.target[PaddrW-1:LaneW], {LaneW{1'b0}}};
  assign aw_len_o = AxiLenW'(span >> LaneW);
  assign aw_tag_o = free_tag;
  assign aw_fire = aw_valid_o && aw_ready_i;

  assign w_valid_o = flit_valid_i && in_data_q;
  assign w_data_o = flit_i.data;
  assign w_last_o = flit_i.tail;
  assign w_fire = w_valid_o && w_ready_i;
  assign flit_ready_o = in_data_q ? w_ready_i : (aw_ready_i && tag_free);

  assign low_lane = (beat_q == '0) ? first_lane_q : '0;
  assign high_lane = (beat_q == last_beat_q) ? end_lane_q : '1;

  always_comb begin
    for (int lane = 0; lane < AxiStrbW; lane++) begin
      w_strb_o[lane] = !flit_i.poison && (LaneW'(lane) >= low_lane) && (LaneW'(lane) <= high_lane);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_data_q <= 1'b0;
    end else if (aw_fire) begin
      in_data_q <= 1'b1;
    end else if (w_fire && flit_i.tail) begin
      in_data_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      cur_tag_q    <= free_tag;
      beat_q       <= '0;
      last_beat_q  <= aw_len_o;
      first_lane_q <= header.target[LaneW-1:0];
      end_lane_q   <= span[LaneW-1:0];
    end else if (w_fire) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // RESPONSES
  // Bursts queue for their counter add in the order of their BRESP; a tag stays busy until its add.
  logic               done_valid;
  logic               done_pop;
  logic [DmaTagW-1:0] tag;

  scn_ni_out_tag_fifo u_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_valid_i),
      .tag_i  (b_tag_i),
      .pop_i  (done_pop),
      .valid_o(done_valid),
      .tag_o  (tag)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (aw_fire) begin
        busy_q[free_tag] <= 1'b1;
      end
      if (done_pop) begin
        busy_q[tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      ack_q[free_tag]    <= header.ack_addr;
      addr_q[free_tag]   <= aw_addr_o;
      owner_q[free_tag]  <= header.domain;
      length_q[free_tag] <= header.length;
      failed_q[free_tag] <= 1'b0;
    end
    if (w_fire && flit_i.poison) begin
      failed_q[cur_tag_q] <= 1'b1;
    end
    if (b_valid_i) begin
      mem_error_q[b_tag_i] <= b_error_i;
    end
  end

  // COUNTER ADDS
  scn_ni_out_counter_add #(
      .BytesW(PacketLenW + 1),
      .AddTag(AddTag)
  ) u_add (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .valid_i        (done_valid),
      .done_o         (done_pop),
      .ack_i          (ack_q[tag]),
      .owner_i        (owner_q[tag]),
      .bytes_i        ((PacketLenW + 1)'(length_q[tag]) + 1'b1),
      .failure_i      (failed_q[tag] || mem_error_q[tag]),
      .memory_error_i (mem_error_q[tag]),
      .memory_addr_i  (addr_q[tag]),
      .refused_i      (1'b0),
      .refused_addr_i ('0),
      .lookup_o       (lookup_o),
      .lookup_addr_o  (lookup_addr_o),
      .lookup_grant_i (lookup_grant_i),
      .lookup_result_i(lookup_result_i),
      .lookup_epoch_i (lookup_epoch_i),
      .unlanded_o     (unlanded_o),
      .bank_valid_o   (bank_valid_o),
      .bank_ready_i   (bank_ready_i),
      .bank_o         (bank_o),
      .bank_req_o     (bank_req_o),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_report_o   (err_report_o)
  );

endmodule
