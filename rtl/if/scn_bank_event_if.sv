// Data bank to event unit: counter adds in flight, zero crossings and captured commands.
interface scn_bank_event_if;
  import scn_pkg::*;

  // D1 and D2: counter adds not yet past their zero test
  logic                        add_d1;
  logic     [CounterSlotW-1:0] add_d1_slot;
  logic                        add_d2;
  logic     [CounterSlotW-1:0] add_d2_slot;

  // D3: zero crossing found in D2
  logic                        fire;
  logic     [CounterSlotW-1:0] fire_slot;

  // D3: command captured in D2; poison returns the transfer slot unused
  logic                        command_valid;
  logic                        command_poison;
  command_t                    command;

  modport data(
      output add_d1,
      output add_d1_slot,
      output add_d2,
      output add_d2_slot,
      output fire,
      output fire_slot,
      output command_valid,
      output command_poison,
      output command
  );
  modport event_unit(
      input add_d1,
      input add_d1_slot,
      input add_d2,
      input add_d2_slot,
      input fire,
      input fire_slot,
      input command_valid,
      input command_poison,
      input command
  );
endinterface
