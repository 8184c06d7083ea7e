// One region table lookup port, answered in the same cycle.
interface scn_art_lookup_if;
  import scn_pkg::*;

  logic        [PaddrW-1:0] addr;
  logic                     counter_drain;  // a drain's lookup of its counter line
  region_hit_t              result;

  // WRITE FENCE
  // A lookup of this cycle belongs to epoch. The client keeps, per epoch, whether a write it looked
  // up then has not yet been answered by its bank.
  logic                     epoch;
  logic        [       1:0] unlanded;

  modport client(output addr, output counter_drain, output unlanded, input result, input epoch);
  modport table_port(input addr, input counter_drain, input unlanded, output result, output epoch);
endinterface
