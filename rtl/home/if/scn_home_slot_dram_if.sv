// DRAM bursts of the packet slots and their completions.
interface scn_home_slot_dram_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  localparam int unsigned BlockByteW = $clog2(MaxPacketBytes);

  logic                   valid;
  logic                   ready;
  logic                   write;
  logic [    NcSlotW-1:0] slot;
  logic [      TileW-1:0] tile;  // requester, or the source of the data
  logic [      LineW-1:0] first_line;
  logic [PacketLineW-1:0] last_line;
  logic [ BlockByteW-1:0] first_byte;  // the packet's bytes within its 256-byte block
  logic [ BlockByteW-1:0] last_byte;

  logic                   done;  // always taken
  logic                   done_write;
  logic [    NcSlotW-1:0] done_slot;
  logic                   done_error;  // a beat or the response was not OKAY

  modport slots(
      output valid,
      output write,
      output slot,
      output tile,
      output first_line,
      output last_line,
      output first_byte,
      output last_byte,
      input ready,
      input done,
      input done_write,
      input done_slot,
      input done_error
  );
  modport mem(
      input valid,
      input write,
      input slot,
      input tile,
      input first_line,
      input last_line,
      input first_byte,
      input last_byte,
      output ready,
      output done,
      output done_write,
      output done_slot,
      output done_error
  );
  modport monitor(
      input valid,
      input write,
      input slot,
      input tile,
      input first_line,
      input last_line,
      input first_byte,
      input last_byte,
      input ready,
      input done,
      input done_write,
      input done_slot,
      input done_error
  );
endinterface
