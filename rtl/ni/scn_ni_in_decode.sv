// Header checks of a received packet, done once at its head flit.
module scn_ni_in_decode
  import scn_pkg::*;
#(
    parameter bit Reply = 1'b0
) (
    input  logic        [TileW-1:0] tile_id_i,
    // Class and poison are the caller's
    /* verilator lint_off UNUSEDSIGNAL */
    input  flit_t                   flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output noc_header_t             header_o,
    output logic                    malformed_o,
    output logic                    failure_o,    // reply: failure or error flag
    output logic        [      3:0] flits_o       // data flits the length asks for
);

  localparam int unsigned BlockOffsetW = $clog2(MaxPacketBytes);

  noc_header_t                             header;
  logic                                    opcode_ok;
  logic                                    uses_payload;
  logic                                    zero_flits;
  logic                                    length_ok;
  logic                                    target_crosses;
  logic                                    return_crosses;
  logic                                    target_window_ok;
  logic                                    ack_used;
  logic                                    ack_window_ok;
  logic                                    read_ack_ok;
  logic                                    return_ok;
  logic                                    count_ok;
  logic        [RowOffsetW+PacketLenW-1:0] lane_sum;

  assign header = noc_header_t'(flit_i.data);
  assign header_o = header;
  assign failure_o = header.flags.failure || header.flags.error;

  // OPCODE AND CLASS
  if (Reply) begin : g_reply
    assign opcode_ok = (header.opcode == OpAck) || (header.opcode == OpRdata);
  end else begin : g_request
    assign opcode_ok = (header.opcode == OpWrite) || (header.opcode == OpRead);
  end

  assign uses_payload = (header.opcode == OpWrite) || (header.opcode == OpRdata);

  // LENGTH AND BOUNDARY
  assign length_ok = !header.length[PacketLenW-1];
  assign target_crosses = ({1'b0, header.target[BlockOffsetW-1:0]}
      + {1'b0, header.length[BlockOffsetW-1:0]}) > (BlockOffsetW + 1)'(MaxPacketBytes - 1);
  assign return_crosses = ({1'b0, header.return_addr[BlockOffsetW-1:0]}
      + {1'b0, header.length[BlockOffsetW-1:0]}) > (BlockOffsetW + 1)'(MaxPacketBytes - 1);

  assign lane_sum = (RowOffsetW + PacketLenW)'(header.target[RowOffsetW-1:0])
      + (RowOffsetW + PacketLenW)'(header.length);
  assign flits_o = 4'(lane_sum >> RowOffsetW) + 4'd1;

  // ADDRESSES
  // A core RDATA echoes the target of its READ, which lies in the sending tile and only places the lanes.
  assign target_window_ok = !header.target[TileBit]
      || (header.target[TileBit-1:TileLsb] == header.dest_tile)
      || (Reply && header.flags.core);
  assign ack_used = !header.flags.core && (header.opcode != OpAck);
  assign ack_window_ok = !ack_used || (header.ack_addr == '0) || header.ack_addr[TileBit];
  assign read_ack_ok = (header.opcode != OpRead) || header.flags.core || (header.ack_addr == '0)
      || (header.ack_addr[TileBit-1:TileLsb] == header.return_addr[TileBit-1:TileLsb]);
  // A non-core READ answers to its return address, which must lie in a tile window.
  assign return_ok = (header.opcode != OpRead) || header.flags.core
      || (header.return_addr[TileBit] && !return_crosses);

  // FLIT COUNT AT THE HEAD
  // Payload packets carry data flits unless a failure RDATA comes without any.
  assign zero_flits = flit_i.tail;
  always_comb begin
    if (!uses_payload) begin
      count_ok = zero_flits;
    end else if ((header.opcode == OpRdata) && failure_o) begin
      count_ok = 1'b1;
    end else begin
      count_ok = !zero_flits;
    end
  end

  assign malformed_o = !opcode_ok || (header.dest_tile != tile_id_i) || !length_ok
      || (uses_payload && target_crosses) || ((header.opcode == OpRead) && target_crosses)
      || !target_window_ok || !ack_window_ok || !read_ack_ok || !return_ok || !count_ok;

endmodule
