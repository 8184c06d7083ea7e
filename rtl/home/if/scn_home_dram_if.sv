// DRAM bursts of the entries and their completions.
interface scn_home_dram_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic           valid;
  logic           ready;
  dram_request_t  request;
  logic           done;  // always taken
  dram_response_t response;

  modport source(output valid, output request, input ready, input done, input response);
  modport sink(input valid, input request, output ready, output done, output response);
  modport monitor(input valid, input request, input ready, input done, input response);
endinterface
