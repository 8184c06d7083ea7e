// Event unit with its bank, NI-out, queue follow-on and error interfaces as flat ports, a layout top.
module scn_event_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TAG PIPES
    input logic [NumBanks-1:0] pipes_slot_claim_i,
    output logic [NumBanks-1:0] pipes_slot_grant_o,
    output logic [NumBanks-1:0][CounterSlotW-1:0] pipes_slot_granted_o,
    input logic [NumBanks-1:0][PaddrW-1:0] pipes_slot_line_i,
    output logic [NumBanks-1:0] pipes_slot_none_free_o,
    input logic [NumBanks-1:0] pipes_slot_free_i,
    input logic [NumBanks-1:0][CounterSlotW-1:0] pipes_slot_freed_i,
    input logic [NumBanks-1:0] pipes_slot_drop_i,
    output logic [NumBanks-1:0] pipes_slot_dropped_o,
    input logic [NumBanks-1:0][CounterSlotW-1:0] pipes_busy_slot_i,
    output logic [NumBanks-1:0] pipes_busy_o,
    input logic [NumBanks-1:0] pipes_xfer_claim_i,
    output logic [NumBanks-1:0] pipes_xfer_grant_o,
    input logic [NumBanks-1:0] pipes_follow_claim_i,
    output logic [NumBanks-1:0] pipes_follow_grant_o,
    input logic [NumBanks-1:0] pipes_follow_push_i,
    input queue_follow_t [NumBanks-1:0] pipes_follow_record_i,
    input logic [NumBanks-1:0] pipes_follow_release_i,
    input logic [NumBanks-1:0][WayW-1:0] pipes_follow_query_way_i,
    input logic [NumBanks-1:0][BankSetW-1:0] pipes_follow_query_set_i,
    output logic [NumBanks-1:0] pipes_follow_pending_o,

    // DATA BANKS
    input logic [NumBanks-1:0] banks_add_d1_i,
    input logic [NumBanks-1:0][CounterSlotW-1:0] banks_add_d1_slot_i,
    input logic [NumBanks-1:0] banks_add_d2_i,
    input logic [NumBanks-1:0][CounterSlotW-1:0] banks_add_d2_slot_i,
    input logic [NumBanks-1:0] banks_fire_i,
    input logic [NumBanks-1:0][CounterSlotW-1:0] banks_fire_slot_i,
    input logic [NumBanks-1:0] banks_command_valid_i,
    input logic [NumBanks-1:0] banks_command_poison_i,
    input command_t [NumBanks-1:0] banks_command_i,

    // NETWORK OUTPUT
    output logic ni_command_valid_o,
    output command_t ni_command_o,
    input logic ni_xfer_available_i,
    output logic ni_xfer_claimed_o,
    input logic ni_xfer_released_i,
    output logic ni_notify_valid_o,
    input logic ni_notify_ready_i,
    output notify_t ni_notify_o,
    input logic ni_notify_done_i,
    input logic [CounterSlotW-1:0] ni_notify_done_slot_i,

    // QUEUE FOLLOW-ON
    input logic follow_reserve_i,
    input logic [BankW-1:0] follow_reserve_bank_i,
    output logic follow_reserve_ready_o,
    output logic follow_valid_o,
    output queue_follow_t follow_record_o,
    input logic follow_ready_i,
    input logic follow_engine_busy_i,
    input logic [WayW-1:0] follow_engine_way_i,
    input logic [SetW-1:0] follow_engine_set_i,

    // ERROR REPORTS
    output logic err_valid_o,
    output err_report_t err_report_o
);

  scn_event_if pipes[NumBanks] ();
  scn_bank_event_if banks[NumBanks] ();
  scn_ni_command_if ni ();
  scn_queue_follow_if follow ();
  scn_err_if err ();

  for (genvar i = 0; i < NumBanks; i++) begin : g_pipes
    assign pipes[i].slot_claim = pipes_slot_claim_i[i];
    assign pipes_slot_grant_o[i] = pipes[i].slot_grant;
    assign pipes_slot_granted_o[i] = pipes[i].slot_granted;
    assign pipes[i].slot_line = pipes_slot_line_i[i];
    assign pipes_slot_none_free_o[i] = pipes[i].slot_none_free;
    assign pipes[i].slot_free = pipes_slot_free_i[i];
    assign pipes[i].slot_freed = pipes_slot_freed_i[i];
    assign pipes[i].slot_drop = pipes_slot_drop_i[i];
    assign pipes_slot_dropped_o[i] = pipes[i].slot_dropped;
    assign pipes[i].busy_slot = pipes_busy_slot_i[i];
    assign pipes_busy_o[i] = pipes[i].busy;
    assign pipes[i].xfer_claim = pipes_xfer_claim_i[i];
    assign pipes_xfer_grant_o[i] = pipes[i].xfer_grant;
    assign pipes[i].follow_claim = pipes_follow_claim_i[i];
    assign pipes_follow_grant_o[i] = pipes[i].follow_grant;
    assign pipes[i].follow_push = pipes_follow_push_i[i];
    assign pipes[i].follow_record = pipes_follow_record_i[i];
    assign pipes[i].follow_release = pipes_follow_release_i[i];
    assign pipes[i].follow_query_way = pipes_follow_query_way_i[i];
    assign pipes[i].follow_query_set = pipes_follow_query_set_i[i];
    assign pipes_follow_pending_o[i] = pipes[i].follow_pending;
  end

  for (genvar i = 0; i < NumBanks; i++) begin : g_banks
    assign banks[i].add_d1 = banks_add_d1_i[i];
    assign banks[i].add_d1_slot = banks_add_d1_slot_i[i];
    assign banks[i].add_d2 = banks_add_d2_i[i];
    assign banks[i].add_d2_slot = banks_add_d2_slot_i[i];
    assign banks[i].fire = banks_fire_i[i];
    assign banks[i].fire_slot = banks_fire_slot_i[i];
    assign banks[i].command_valid = banks_command_valid_i[i];
    assign banks[i].command_poison = banks_command_poison_i[i];
    assign banks[i].command = banks_command_i[i];
  end

  assign ni_command_valid_o = ni.command_valid;
  assign ni_command_o = ni.command;
  assign ni.xfer_available = ni_xfer_available_i;
  assign ni_xfer_claimed_o = ni.xfer_claimed;
  assign ni.xfer_released = ni_xfer_released_i;
  assign ni_notify_valid_o = ni.notify_valid;
  assign ni.notify_ready = ni_notify_ready_i;
  assign ni_notify_o = ni.notify;
  assign ni.notify_done = ni_notify_done_i;
  assign ni.notify_done_slot = ni_notify_done_slot_i;

  assign follow.reserve = follow_reserve_i;
  assign follow.reserve_bank = follow_reserve_bank_i;
  assign follow_reserve_ready_o = follow.reserve_ready;
  assign follow_valid_o = follow.valid;
  assign follow_record_o = follow.record;
  assign follow.ready = follow_ready_i;
  assign follow.engine_busy = follow_engine_busy_i;
  assign follow.engine_way = follow_engine_way_i;
  assign follow.engine_set = follow_engine_set_i;

  assign err_valid_o = err.valid;
  assign err_report_o = err.report;

  scn_event u_event (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pipes(pipes),
      .banks(banks),
      .ni(ni),
      .follow(follow),
      .err(err)
  );

endmodule
