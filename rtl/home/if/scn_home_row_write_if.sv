// One row written into the row buffers. Over writes every strobed byte; under writes only the strobed
// bytes that no earlier write of the line has set.
interface scn_home_row_write_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic                     valid;
  logic                     ready;
  row_addr_t                addr;
  logic      [    RowW-1:0] data;
  logic      [RowBytes-1:0] strb;
  logic                     over;

  modport writer(output valid, output addr, output data, output strb, output over, input ready);
  modport rows(input valid, input addr, input data, input strb, input over, output ready);
  modport monitor(input valid, input addr, input data, input strb, input over, input ready);
endinterface
