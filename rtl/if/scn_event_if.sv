// One tag pipe to the event unit: counter and transfer slots, busy query and queue follow-on entries.
interface scn_event_if;
  import scn_pkg::*;

  // T2: claim a counter slot for a line entering COUNTER
  logic slot_claim;
  logic slot_grant;
  logic [CounterSlotW-1:0] slot_granted;
  logic [PaddrW-1:0] slot_line;  // line address kept for the drain
  logic slot_none_free;  // a denied claim is final only when no slot is free

  // D1: slot freed by a line leaving COUNTER
  logic slot_free;
  logic [CounterSlotW-1:0] slot_freed;

  // T2: free the slot of the line at the op's set and way, whose tag entry is uncorrectable
  logic slot_drop;
  logic slot_dropped;  // the bank's last drop is done, flopped

  // T1: may this slot leave COUNTER, answered for T2
  logic [CounterSlotW-1:0] busy_slot;
  logic busy;  // fires pending, drain active or add in D1/D2

  // T2: claim a transfer slot for a firing command
  logic xfer_claim;
  logic xfer_grant;

  // T2: queue follow-on entries of this bank
  logic follow_claim;  // core queue op asks for an entry
  logic follow_grant;
  logic follow_push;  // record of a passing queue op
  queue_follow_t follow_record;
  logic follow_release;  // NI-in entry reserved and not used

  // T2: does a follow-on record of this line wait in the bank's FIFO or in NI-in
  logic [WayW-1:0] follow_query_way;
  logic [BankSetW-1:0] follow_query_set;
  logic follow_pending;

  modport pipe(
      output slot_claim,
      input slot_grant,
      input slot_granted,
      output slot_line,
      input slot_none_free,
      output slot_free,
      output slot_freed,
      output slot_drop,
      input slot_dropped,
      output busy_slot,
      input busy,
      output xfer_claim,
      input xfer_grant,
      output follow_claim,
      input follow_grant,
      output follow_push,
      output follow_record,
      output follow_release,
      output follow_query_way,
      output follow_query_set,
      input follow_pending
  );
  modport event_unit(
      input slot_claim,
      output slot_grant,
      output slot_granted,
      input slot_line,
      output slot_none_free,
      input slot_free,
      input slot_freed,
      input slot_drop,
      output slot_dropped,
      input busy_slot,
      output busy,
      input xfer_claim,
      output xfer_grant,
      input follow_claim,
      output follow_grant,
      input follow_push,
      input follow_record,
      input follow_release,
      input follow_query_way,
      input follow_query_set,
      output follow_pending
  );
endinterface
