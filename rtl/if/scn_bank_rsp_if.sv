// Crossbar return arbiter to requester: at most one row per cycle.
interface scn_bank_rsp_if;
  import scn_pkg::*;

  logic      valid;
  logic      ready;
  bank_rsp_t rsp;

  modport xbar(output valid, output rsp, input ready);
  modport requester(input valid, input rsp, output ready);
  modport monitor(input valid, input rsp, input ready);
endinterface
