// NI-in to NI-out: replies that complete a core remote op, checked against its generation there.
interface scn_core_reply_if;
  import scn_pkg::*;

  logic                valid;
  logic                error;  // failure ACK, poison or remote fault
  logic [CoreTagW-1:0] tag;
  logic [    RowW-1:0] data;

  modport ni_in(output valid, output error, output tag, output data);
  modport ni_out(input valid, input error, input tag, input data);
endinterface
