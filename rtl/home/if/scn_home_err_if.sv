// One error reporter into the memory tile's log.
interface scn_home_err_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic             valid;
  home_err_report_t report;

  modport reporter(output valid, output report);
  modport log(input valid, input report);
endinterface
