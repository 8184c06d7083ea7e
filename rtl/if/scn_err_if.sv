// One error reporter into the error log.
interface scn_err_if;
  import scn_pkg::*;

  logic        valid;
  err_report_t report;

  modport reporter(output valid, output report);
  modport log(input valid, input report);
endinterface
