// One row read from the row buffers; its data and byte mask follow one cycle after the handshake.
interface scn_home_row_read_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic                     valid;
  logic                     ready;
  row_addr_t                addr;
  logic                     rvalid;
  logic      [    RowW-1:0] rdata;
  logic      [RowBytes-1:0] rmask;  // bytes written since the entry or slot was taken

  modport reader(output valid, output addr, input ready, input rvalid, input rdata, input rmask);
  modport rows(input valid, input addr, output ready, output rvalid, output rdata, output rmask);
  modport monitor(input valid, input addr, input ready, input rvalid, input rdata, input rmask);
endinterface
