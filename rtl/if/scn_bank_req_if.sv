// Requester to crossbar: one op into the per-bank queue of its line's bank.
interface scn_bank_req_if;
  import scn_pkg::*;

  logic                  valid;
  logic                  ready;
  logic      [BankW-1:0] bank;
  bank_req_t             req;

  modport requester(output valid, output bank, output req, input ready);
  modport xbar(input valid, input bank, input req, output ready);
  modport monitor(input valid, input bank, input req, input ready);
endinterface
