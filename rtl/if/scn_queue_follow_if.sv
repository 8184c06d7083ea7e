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

  // Descriptor line of the record NI-in works on, until its bank op has been taken or answered
  logic                      engine_busy;
  logic          [ WayW-1:0] engine_way;
  logic          [ SetW-1:0] engine_set;

  modport event_unit(
      input reserve,
      input reserve_bank,
      output reserve_ready,
      output valid,
      output record,
      input ready,
      input engine_busy,
      input engine_way,
      input engine_set
  );
  modport ni_in(
      output reserve,
      output reserve_bank,
      input reserve_ready,
      input valid,
      input record,
      output ready,
      output engine_busy,
      output engine_way,
      output engine_set
  );
endinterface
