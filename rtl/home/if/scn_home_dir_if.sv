// Directory ops of the transaction entries: pending ops, the entry table, grants and outcomes.
interface scn_home_dir_if;
  import scn_pkg::*;
  import scn_home_pkg::*;
  import scn_home_dir_pkg::*;

  logic         [HomeEntries-1:0] end_pending;
  logic         [HomeEntries-1:0] start_pending;
  logic                           lookup_valid;  // oldest entry whose lookup waits
  logic         [     EntryW-1:0] lookup_entry;
  dir_view_t    [HomeEntries-1:0] view;

  logic                           grant_valid;
  dir_op_e                        grant_op;
  logic         [     EntryW-1:0] grant_entry;
  dir_outcome_t                   outcome;  // applied to the entries at the end of the cycle

  modport entries(
      output end_pending,
      output start_pending,
      output lookup_valid,
      output lookup_entry,
      output view,
      input grant_valid,
      input grant_op,
      input grant_entry,
      input outcome
  );
  modport pipeline(
      input end_pending,
      input start_pending,
      input lookup_valid,
      input lookup_entry,
      input view,
      output grant_valid,
      output grant_op,
      output grant_entry,
      output outcome
  );
  modport monitor(
      input end_pending,
      input start_pending,
      input lookup_valid,
      input lookup_entry,
      input view,
      input grant_valid,
      input grant_op,
      input grant_entry,
      input outcome
  );
endinterface
