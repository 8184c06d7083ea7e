// Crossbar to one bank pipeline: the X-stage grant, the T2 nack and the bank's output FIFO.
interface scn_bank_port_if;
  import scn_pkg::*;

  // X stage
  logic       grant;
  requester_e grant_requester;
  bank_req_t  grant_req;

  // T2 nack of the core op in T2; core ops in T1 and X die with it
  logic       nack;

  // Output FIFO head
  logic       rsp_valid;
  logic       rsp_pop;
  bank_rsp_t  rsp;

  // Tag initialisation walk finished
  logic       ready;

  // Patrol scrubber: one row check in a cycle with no queue head
  logic       scrub_request;
  logic       scrub_row;
  logic       scrub_grant;

  modport xbar(
      output grant,
      output grant_requester,
      output grant_req,
      input nack,
      input rsp_valid,
      output rsp_pop,
      input rsp,
      input ready,
      input scrub_request,
      input scrub_row,
      output scrub_grant
  );
  modport pipe(
      input grant,
      input grant_requester,
      input grant_req,
      output nack,
      output ready,
      output scrub_request,
      output scrub_row,
      input scrub_grant
  );
  modport fifo(output rsp_valid, output rsp, input rsp_pop);
  modport monitor(
      input grant,
      input grant_requester,
      input grant_req,
      input nack,
      input rsp_valid,
      input rsp_pop,
      input rsp,
      input ready,
      input scrub_request,
      input scrub_row,
      input scrub_grant
  );
endinterface
