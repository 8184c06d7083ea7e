// One region table lookup port, answered in the same cycle.
interface scn_art_lookup_if;
  import scn_pkg::*;

  logic        [PaddrW-1:0] addr;
  region_hit_t              result;

  modport client(output addr, input result);
  modport table_port(input addr, output result);
endinterface
