// Event unit to NI-out: commands into reserved transfer slots and counter drains.
interface scn_ni_command_if;
  import scn_pkg::*;

  // Commands never wait: their transfer slot was claimed at T2
  logic                        command_valid;
  command_t                    command;

  // Transfer slots free for new claims
  logic                        xfer_available;
  logic                        xfer_claimed;
  logic                        xfer_released;

  // Pending-fire drain
  logic                        notify_valid;
  logic                        notify_ready;
  notify_t                     notify;
  logic                        notify_done;
  logic     [CounterSlotW-1:0] notify_done_slot;

  modport event_unit(
      output command_valid,
      output command,
      input xfer_available,
      output xfer_claimed,
      input xfer_released,
      output notify_valid,
      input notify_ready,
      output notify,
      input notify_done,
      input notify_done_slot
  );
  modport ni_out(
      input command_valid,
      input command,
      output xfer_available,
      input xfer_claimed,
      output xfer_released,
      input notify_valid,
      output notify_ready,
      input notify,
      output notify_done,
      output notify_done_slot
  );
endinterface
