// Flit stream inside the tile, one class, valid and ready.
interface scn_flit_if;
  import scn_pkg::*;

  logic  valid;
  logic  ready;
  flit_t flit;

  modport source(output valid, output flit, input ready);
  modport sink(input valid, input flit, output ready);
  modport monitor(input valid, input flit, input ready);
endinterface
