// Replies to send, and the cycle the last flit of each left.
interface scn_home_reply_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic                 valid;
  logic                 ready;
  reply_request_t       request;
  logic                 sent;  // the last flit of a reply left this cycle
  logic           [4:0] sent_tag;  // its first entry, or its slot

  modport source(output valid, output request, input ready, input sent, input sent_tag);
  modport sink(input valid, input request, output ready, output sent, output sent_tag);
  modport monitor(input valid, input request, input ready, input sent, input sent_tag);
endinterface
