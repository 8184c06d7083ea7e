// PROBE_ACK and UNBLOCK headers from the input, matched against the entries in the same cycle.
interface scn_home_answer_if;
  import scn_pkg::*;
  import scn_home_pkg::*;

  logic valid;  // always taken
  home_answer_t answer;
  logic stale;  // no entry waits for it: drop and log
  logic take_data;  // a dirty answer the entry takes: its data flits go to the entry's rows
  logic rows_done;  // both rows of a taken dirty answer are written
  logic [EntryW-1:0] rows_entry;

  modport source(
      output valid,
      output answer,
      input stale,
      input take_data,
      output rows_done,
      output rows_entry
  );
  modport sink(
      input valid,
      input answer,
      output stale,
      output take_data,
      input rows_done,
      input rows_entry
  );
  modport monitor(
      input valid,
      input answer,
      input stale,
      input take_data,
      input rows_done,
      input rows_entry
  );
endinterface
