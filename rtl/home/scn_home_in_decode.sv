// Header of a request-class packet: its kind, the header checks and the sizes of its data.
module scn_home_in_decode
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    localparam int unsigned BlockRowW = $clog2(MaxPacketFlits)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // A request uses only some of the header's fields.
    input  coh_header_t                   header_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      TileW-1:0] tile_id_i,
    output home_kind_e                    kind_o,
    output logic                          malformed_o,
    output logic                          data_o,       // WRITE or PUTM: data flits follow
    output logic        [PacketLineW-1:0] last_line_o,  // lines minus one
    output logic        [  BlockRowW-1:0] last_flit_o,  // data flits minus one
    output logic        [ RowOffsetW-1:0] end_lane_o    // lane of the last byte
);

  localparam logic [PacketLenW-1:0] LineLength = PacketLenW'(LineBytes - 1);

  logic                  write;
  logic                  read;
  logic                  gets;
  logic                  getm;
  logic                  putm;
  logic [           9:0] block_end;  // offset of the last byte in its 256-byte block
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PacketLenW-1:0] lane_end;  // offset of the last byte from the first row
  logic [PacketLenW-1:0] line_end;  // offset of the last byte from the first line
  /* verilator lint_on UNUSEDSIGNAL */

  // KIND
  always_comb begin
    write = header_i.opcode == OpWrite;
    read  = header_i.opcode == OpRead;
    gets  = (header_i.opcode == OpCohRequest) && (header_i.sub_op == SubGets);
    getm  = (header_i.opcode == OpCohRequest) && (header_i.sub_op == SubGetm);
    putm  = (header_i.opcode == OpCohRequest) && (header_i.sub_op == SubPutm);

    unique case (1'b1)
      write:   kind_o = KindWrite;
      read:    kind_o = KindRead;
      getm:    kind_o = KindGetm;
      putm:    kind_o = KindPutm;
      default: kind_o = KindGets;
    endcase
  end

  // SIZES
  assign block_end   = 10'(header_i.target[7:0]) + 10'(header_i.length);
  assign lane_end    = PacketLenW'(header_i.target[RowOffsetW-1:0]) + header_i.length;
  assign line_end    = PacketLenW'(header_i.target[LineOffsetW-1:0]) + header_i.length;
  assign data_o      = write || putm;
  assign last_line_o = (read || write) ? line_end[7:6] : '0;
  assign last_flit_o = putm ? BlockRowW'(RowsPerLine - 1) : lane_end[7:5];
  assign end_lane_o  = lane_end[RowOffsetW-1:0];

  // CHECKS
  // DRAM space takes the place of the own window, and a request may not cross 256 bytes.
  always_comb begin
    malformed_o = !(write || read || gets || getm || putm) || (header_i.dest_tile != tile_id_i)
        || header_i.target[TileBit];
    if (write || read) begin
      malformed_o |= block_end > 10'd255;
      malformed_o |= (header_i.ack_addr != '0) && !header_i.ack_addr[TileBit];
    end
    if (read && !header_i.flags.core) begin
      malformed_o |= !header_i.return_addr[TileBit];
      malformed_o |= (header_i.ack_addr != '0)
          && (header_i.ack_addr[TileBit-1:TileLsb] != header_i.return_addr[TileBit-1:TileLsb]);
    end
    if (gets || getm || putm) begin
      malformed_o |= header_i.target[LineOffsetW-1:0] != '0;
      malformed_o |= header_i.length != (putm ? LineLength : '0);
    end
  end

endmodule
