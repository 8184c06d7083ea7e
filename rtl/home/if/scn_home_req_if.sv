// Request taken off the input: coherent requests into entries, non-coherent ones into packet slots.
interface scn_home_req_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic valid;
  logic ready;  // may depend on request, never on valid
  home_request_t request;
  logic [LinesPerPacket-1:0][EntryW-1:0] entries;  // entries taken, line by line, in the accepting cycle
  logic [NcSlotW-1:0] slot;  // packet slot taken, in the accepting cycle

  modport source(output valid, output request, input ready, input entries, input slot);
  modport sink(input valid, input request, output ready, output entries, output slot);
  modport monitor(input valid, input request, input ready, input entries, input slot);
endinterface
