// Probes of one entry, and the cycle its last probe left.
interface scn_home_probe_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic                        valid;
  logic                        ready;
  probe_request_t              request;
  logic                        sent;  // the last probe of entry sent_entry left this cycle
  logic           [EntryW-1:0] sent_entry;

  modport source(output valid, output request, input ready, input sent, input sent_entry);
  modport sink(input valid, input request, output ready, output sent, output sent_entry);
  modport monitor(input valid, input request, input ready, input sent, input sent_entry);
endinterface
