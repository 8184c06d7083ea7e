// Event unit to NI-in: queue follow-on records and the entries NI-in reserves for queue writes.
interface scn_queue_follow_if;
  import scn_pkg::*;

  // Reservation before a possible queue write issues, taken while reserve and reserve_ready are high
  logic                      reserve;
  logic          [BankW-1:0] reserve_bank;
  logic                      reserve_ready;

  // Records in bank FIFO order
  logic                      valid;
  queue_follow_t             record;
  logic                      ready;

  modport event_unit(
      input reserve,
      input reserve_bank,
      output reserve_ready,
      output valid,
      output record,
      input ready
  );
  modport ni_in(
      output reserve,
      output reserve_bank,
      input reserve_ready,
      input valid,
      input record,
      output ready
  );
endinterface
