// Scrub registers to one bank: enable, interval and pass control out, checks and findings back.
interface scn_scrub_if;
  import scn_pkg::*;

  logic                      enable;
  logic [ScrubIntervalW-1:0] interval;
  logic                      resume;  // every bank has finished the pass
  logic                      parked;  // this bank has finished the pass
  logic                      checked;  // a row check was granted
  logic                      tag_corrected;
  logic                      tag_uncorrectable;
  logic                      data_corrected;
  logic                      data_uncorrectable;

  modport control(
      output enable,
      output interval,
      output resume,
      input parked,
      input checked,
      input tag_corrected,
      input tag_uncorrectable,
      input data_corrected,
      input data_uncorrectable
  );
  modport pipe(
      input enable,
      input interval,
      input resume,
      output parked,
      output checked,
      output tag_corrected,
      output tag_uncorrectable
  );
  modport data(output data_corrected, output data_uncorrectable);
endinterface
