// Write data of the memory unit: beats of each write burst read from the rows, in address order.
module scn_home_mem_write
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Ids = 32,
    localparam int unsigned CountW = $clog2(Ids + 1),
    localparam int unsigned BlockByteW = $clog2(MaxPacketBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    // BURSTS IN ADDRESS ORDER
    input  logic              issue_i,
    input  logic [MemIdW-1:0] id_i,
    output logic [MemIdW-1:0] head_id_o,
    output logic [CountW-1:0] count_o,

    // THE HEAD BURST'S RECORD
    input logic slot_owner_i,
    input logic [PacketLineW-1:0] first_line_i,  // line within its 256-byte block
    input logic [PacketLineW-1:0] last_line_i,
    input logic [LinesPerPacket-1:0][EntryW-1:0] entries_i,
    input logic [LinesPerPacket-1:0][WordsPerLine-1:0] word_poison_i,
    input logic [NcSlotW-1:0] slot_i,
    input logic [BlockByteW-1:0] first_byte_i,
    input logic [BlockByteW-1:0] last_byte_i,

    // ROWS
    scn_home_row_read_if.reader rows_read,

    // WRITE DATA CHANNEL
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready
);

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BlockRowW = $clog2(SlotRows);
  localparam int unsigned BeatW = $clog2(LinesPerPacket * RowsPerLine);
  localparam int unsigned WordsPerRowW = WordsPerLine / RowsPerLine;
  localparam int unsigned WordBytes = WordW / 8;

  // Bytes from first to last of a 256-byte block that fall in block row `row`
  function automatic logic [RowBytes-1:0] row_bytes(
      logic [BlockRowW-1:0] row, logic [BlockByteW-1:0] first, logic [BlockByteW-1:0] last);
    logic [RowBytes-1:0] bytes;
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      bytes[lane] = ({row, RowOffsetW'(lane)} >= first) && ({row, RowOffsetW'(lane)} <= last);
    end
    return bytes;
  endfunction

  // ORDER
  logic order_valid;
  logic order_pop;

  assign order_valid = (count_o != '0);

  scn_home_mem_fifo #(
      .Width(MemIdW),
      .Depth(Ids)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue_i),
      .data_i (id_i),
      .pop_i  (order_pop),
      .data_o (head_id_o),
      .count_o(count_o)
  );

  // BEATS
  // Beats outside a slot's packet carry no strobe and read no row. Entry words marked poisoned are sent
  // with their strobes off.
  logic      [       BeatW-1:0] beat_q;
  logic                         beat_last;
  logic      [   BlockRowW-1:0] block_row;
  logic      [   BlockRowW-1:0] first_row;
  logic      [   BlockRowW-1:0] last_row;
  logic                         in_packet;
  logic                         needs_row;
  row_addr_t                    row;
  logic      [    RowBytes-1:0] allowed;
  logic      [WordsPerLine-1:0] line_poison;
  logic      [WordsPerRowW-1:0] poison;
  logic                         room;
  logic                         step;
  logic      [   OutCountW-1:0] out_count;
  logic                         stage_valid_q;
  logic                         stage_row_q;
  logic                         stage_last_q;
  logic      [    RowBytes-1:0] stage_allowed_q;

  assign beat_last = (beat_q == {last_line_i, 1'b1});
  assign block_row = {first_line_i, 1'b0} + beat_q;
  assign first_row = first_byte_i[BlockByteW-1:RowOffsetW];
  assign last_row = last_byte_i[BlockByteW-1:RowOffsetW];
  assign in_packet = (block_row >= first_row) && (block_row <= last_row);
  assign needs_row = !slot_owner_i || in_packet;
  assign line_poison = word_poison_i[beat_q[BeatW-1:1]];
  assign poison = beat_q[0] ? line_poison[WordsPerLine-1:WordsPerRowW] : line_poison[WordsPerRowW-1:0];

  always_comb begin
    row     = '0;
    allowed = '0;
    if (slot_owner_i) begin
      row.pool  = PoolNcWrite;
      row.index = {slot_i, block_row - first_row};
      allowed   = row_bytes(block_row, first_byte_i, last_byte_i);
    end else begin
      row.pool  = PoolEntry;
      row.index = RowIndexW'({entries_i[beat_q[BeatW-1:1]], beat_q[0]});
      for (int unsigned word = 0; word < WordsPerRowW; word++) begin
        allowed[word*WordBytes+:WordBytes] = {WordBytes{!poison[word]}};
      end
    end
  end

  assign room = (out_count + OutCountW'(stage_valid_q)) < OutCountW'(OutDepth);
  assign rows_read.valid = order_valid && room && needs_row;
  assign rows_read.addr = row;
  assign step = order_valid && room && (!needs_row || rows_read.ready);
  assign order_pop = step && beat_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q        <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      if (step) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
      stage_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      stage_row_q     <= needs_row;
      stage_last_q    <= beat_last;
      stage_allowed_q <= allowed;
    end
  end

  // WRITE DATA CHANNEL
  // The row arrives one cycle after its read and goes to a three-beat queue that drives the port.
  logic [AxiDataW-1:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;

  assign m_axi_wvalid = (out_count != '0);
  assign beat_data = stage_row_q ? rows_read.rdata : '0;
  assign beat_strb = stage_row_q ? (rows_read.rmask & stage_allowed_q) : '0;

  scn_home_mem_fifo #(
      .Width(AxiDataW + AxiStrbW + 1),
      .Depth(OutDepth)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_valid_q),
      .data_i ({beat_data, beat_strb, stage_last_q}),
      .pop_i  (m_axi_wvalid && m_axi_wready),
      .data_o ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .count_o(out_count)
  );

endmodule
