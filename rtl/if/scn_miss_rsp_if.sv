// Miss unit to core port: answers of waiting loads and non-cacheable beats.
interface scn_miss_rsp_if;
  import scn_pkg::*;

  logic        valid;
  logic        ready;
  remote_rsp_t rsp;  // tag is the bank op's rtag

  modport miss(output valid, output rsp, input ready);
  modport core(input valid, input rsp, output ready);
endinterface
