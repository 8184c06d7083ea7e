// Core remote ops: requests from the core port to NI-out, completions from NI-out back.
interface scn_remote_if;
  import scn_pkg::*;

  logic        req_valid;
  logic        req_ready;
  remote_req_t req;

  // Completions always sink: the core port reserved their buffer
  logic        rsp_valid;
  remote_rsp_t rsp;

  modport core(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport ni(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
