// One bank pipeline to the event unit: counter slots, fires, commands and drains.
interface scn_event_if;
  import scn_pkg::*;

  // T2: claim a counter slot for a line entering COUNTER
  logic                        slot_claim;
  logic                        slot_grant;
  logic     [CounterSlotW-1:0] slot_granted;
  logic     [      PaddrW-1:0] slot_line;  // line address kept for the drain

  // D1: slot freed by a line leaving COUNTER
  logic                        slot_free;
  logic     [CounterSlotW-1:0] slot_freed;

  // T2: may this slot leave COUNTER now
  logic     [CounterSlotW-1:0] busy_slot;
  logic                        busy;  // fires pending, drain active or add in D1/D2

  // T2: claim a transfer slot for a firing command
  logic                        xfer_claim;
  logic                        xfer_grant;

  // D2: zero crossing of a counter
  logic                        fire;
  logic     [CounterSlotW-1:0] fire_slot;

  // D2: captured command
  logic                        command_valid;
  command_t                    command;

  modport pipe(
      output slot_claim,
      input slot_grant,
      input slot_granted,
      output slot_line,
      output slot_free,
      output slot_freed,
      output busy_slot,
      input busy,
      output xfer_claim,
      input xfer_grant,
      output fire,
      output fire_slot,
      output command_valid,
      output command
  );
  modport event_unit(
      input slot_claim,
      output slot_grant,
      output slot_granted,
      input slot_line,
      input slot_free,
      input slot_freed,
      input busy_slot,
      output busy,
      input xfer_claim,
      output xfer_grant,
      input fire,
      input fire_slot,
      input command_valid,
      input command
  );
endinterface
