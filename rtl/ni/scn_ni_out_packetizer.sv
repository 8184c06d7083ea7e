// Transfer packets onto the flit stream: header, then source rows shifted to the target's byte lanes.
module scn_ni_out_packetizer
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // HEAD PACKET
    input  logic                         head_valid_i,
    input  noc_header_t                  head_header_i,
    input  logic                         head_local_i,
    input  logic        [RowOffsetW-1:0] head_source_lane_i,
    output logic                         head_pop_o,

    // SOURCE ROWS IN ORDER
    input  logic            row_valid_i,
    input  logic            row_poison_i,
    input  logic [RowW-1:0] row_data_i,
    output logic            row_pop_o,

    // FLITS
    output logic  flit_valid_o,
    input  logic  flit_ready_i,
    output flit_t flit_o
);

  localparam int unsigned LaneW = RowOffsetW;
  localparam int unsigned CountW = $clog2(MaxPacketFlits + 2);
  localparam int unsigned ShiftW = LaneW + 1;
  localparam int unsigned SpanW = PacketLenW + 1;

  // PACKET SHAPE
  // Flit k of the payload takes a 64-byte window of two source rows shifted right by `shift` bytes.
  // When the target lane is at or above the source lane the window is {row k, row k-1} and row k
  // is taken with flit k; otherwise it is {row k+1, row k}, so row 0 is taken before the first flit.
  logic [ LaneW-1:0] source_lane;
  logic [ LaneW-1:0] target_lane;
  logic [CountW-1:0] rows;
  logic [CountW-1:0] flits;
  logic              take_first;
  logic [ShiftW-1:0] shift;

  assign source_lane = head_source_lane_i;
  assign target_lane = head_header_i.target[LaneW-1:0];
  assign rows = CountW'((SpanW'(source_lane) + SpanW'(head_header_i.length)) >> LaneW) + 1'b1;
  assign flits = CountW'((SpanW'(target_lane) + SpanW'(head_header_i.length)) >> LaneW) + 1'b1;
  assign take_first = (target_lane >= source_lane);
  assign shift = take_first ? ShiftW'(RowBytes) - ShiftW'(target_lane - source_lane)
                            : ShiftW'(source_lane - target_lane);

  // STATE
  logic              data_q;
  logic              primed_q;
  logic [CountW-1:0] flit_q;
  logic [  RowW-1:0] hold_q;
  logic              hold_poison_q;
  logic              prime;
  logic              need_row;
  logic              rows_ready;
  logic              fire;
  logic              last_flit;
  logic [2*RowW-1:0] window;
  logic [  RowW-1:0] payload;
  logic              payload_poison;

  assign need_row = take_first ? (flit_q < rows) : ((flit_q + 1'b1) < rows);
  assign prime = head_valid_i && head_local_i && !take_first && !primed_q && row_valid_i;
  assign rows_ready = (take_first || primed_q) && (!need_row || row_valid_i);
  assign last_flit = (flit_q == flits - 1'b1);

  // Without a row to take, the upper half repeats the held row so a waiting flit stays unchanged.
  assign window = {need_row ? row_data_i : hold_q, hold_q};
  assign payload = RowW'(window >> {shift, 3'b000});

  // The held row adds bytes unless it is the missing row before the first, or the shift skips it.
  always_comb begin
    if (take_first) begin
      payload_poison = ((flit_q != '0) && (shift != ShiftW'(RowBytes)) && hold_poison_q)
          || (need_row && row_poison_i);
    end else begin
      payload_poison = hold_poison_q || (need_row && row_poison_i);
    end
  end

  always_comb begin
    flit_o     = '0;
    flit_o.cls = ClassRequest;
    if (!data_q) begin
      flit_valid_o = head_valid_i;
      flit_o.head  = 1'b1;
      flit_o.tail  = !head_local_i;
      flit_o.data  = head_header_i;
    end else begin
      flit_valid_o  = rows_ready;
      flit_o.tail   = last_flit;
      flit_o.poison = payload_poison;
      flit_o.data   = payload;
    end
  end

  assign fire = flit_valid_o && flit_ready_i;
  assign head_pop_o = fire && flit_o.tail;
  assign row_pop_o = prime || (data_q && fire && need_row);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q   <= 1'b0;
      primed_q <= 1'b0;
      flit_q   <= '0;
    end else begin
      if (prime) begin
        primed_q <= 1'b1;
      end
      if (fire && !data_q && head_local_i) begin
        data_q <= 1'b1;
        flit_q <= '0;
      end
      if (fire && data_q) begin
        flit_q <= flit_q + 1'b1;
        if (last_flit) begin
          data_q   <= 1'b0;
          primed_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_pop_o) begin
      hold_q        <= row_data_i;
      hold_poison_q <= row_poison_i;
    end
  end

endmodule
