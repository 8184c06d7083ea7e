// One RDATA data flit from the read rows, moved from the source lanes to the return lanes.
module scn_ni_in_align
  import scn_pkg::*;
(
    input  logic [MaxPacketFlits-1:0][RowW-1:0] rows_i,
    input  logic [MaxPacketFlits-1:0]           bad_i,          // uncorrectable row
    input  logic [    RowOffsetW-1:0]           source_lane_i,
    input  logic [    RowOffsetW-1:0]           dest_lane_i,
    input  logic [    PacketLenW-1:0]           length_i,
    input  logic [               3:0]           index_i,        // data flit sent
    output logic [          RowW-1:0]           data_o,
    output logic                                poison_o
);

  localparam int unsigned IndexW = 5;
  localparam int unsigned SumW = RowOffsetW + PacketLenW;

  logic        [RowOffsetW-1:0] shift;
  logic signed [    IndexW-1:0] low_index;
  logic signed [    IndexW-1:0] high_index;
  logic        [    IndexW-1:0] source_rows;
  logic        [    IndexW-1:0] dest_flits;
  logic        [      SumW-1:0] source_sum;
  logic        [      SumW-1:0] dest_sum;
  logic                         low_in;
  logic                         high_in;
  logic        [      RowW-1:0] low_row;
  logic        [      RowW-1:0] high_row;
  logic                         low_bad;
  logic                         high_bad;

  // Output lane i takes source byte (i + shift) of the row pair starting at low_index.
  assign shift = source_lane_i - dest_lane_i;
  assign low_index = $signed({1'b0, index_i}) - ((source_lane_i < dest_lane_i) ? 5'sd1 : 5'sd0);
  assign high_index = low_index + 5'sd1;

  assign source_sum = SumW'(source_lane_i) + SumW'(length_i);
  assign dest_sum = SumW'(dest_lane_i) + SumW'(length_i);
  assign source_rows = IndexW'(source_sum >> RowOffsetW) + IndexW'(1);
  assign dest_flits = IndexW'(dest_sum >> RowOffsetW) + IndexW'(1);

  assign low_in = (low_index >= 0) && (low_index < $signed(source_rows));
  assign high_in = (high_index >= 0) && (high_index < $signed(source_rows));

  always_comb begin
    low_row  = '0;
    high_row = '0;
    low_bad  = 1'b0;
    high_bad = 1'b0;
    for (int unsigned row = 0; row < MaxPacketFlits; row++) begin
      if (low_in && (low_index[IndexW-2:0] == (IndexW - 1)'(row))) begin
        low_row = rows_i[row];
        low_bad = bad_i[row];
      end
      if (high_in && (high_index[IndexW-2:0] == (IndexW - 1)'(row))) begin
        high_row = rows_i[row];
        high_bad = bad_i[row];
      end
    end
  end

  // FUNNEL SHIFT
  // The upper half of each funnel is shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*RowW-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */
  // The upper half of each funnel is shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*RowBytes-1:0] bad_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RowBytes-1:0] payload;
  logic [RowOffsetW-1:0] first_lane;
  logic [RowOffsetW-1:0] last_lane;

  assign pair = {high_row, low_row} >> (8 * shift);
  assign data_o = pair[RowW-1:0];
  assign bad_pair = {{RowBytes{high_bad}}, {RowBytes{low_bad}}} >> shift;

  // Poison only where a payload byte of this flit came from a bad row
  assign first_lane = (index_i == '0) ? dest_lane_i : '0;
  assign last_lane = (IndexW'(index_i) == dest_flits - IndexW'(1)) ? RowOffsetW'(dest_sum) : '1;

  always_comb begin
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      payload[lane] = (RowOffsetW'(lane) >= first_lane) && (RowOffsetW'(lane) <= last_lane);
    end
  end

  assign poison_o = |(bad_pair[RowBytes-1:0] & payload);

endmodule
