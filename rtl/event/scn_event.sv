// Event unit: counter slots and their drain, transfer slot claims, commands and queue follow-on entries.
module scn_event
  import scn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
          scn_event_if.event_unit        pipes [NumBanks],
          scn_bank_event_if.event_unit   banks [NumBanks],
          scn_ni_command_if.event_unit   ni,
          scn_queue_follow_if.event_unit follow,
          scn_err_if.reporter            err
);

  // BANK SIGNALS
  logic          [    NumBanks-1:0] claim;
  logic          [      PaddrW-1:0] claim_line      [NumBanks];
  logic          [        WayW-1:0] claim_way       [NumBanks];
  logic          [    NumBanks-1:0] claim_grant;
  logic          [    NumBanks-1:0] release_valid;
  logic          [CounterSlotW-1:0] release_slot    [NumBanks];
  logic          [    NumBanks-1:0] drop;
  logic          [    NumBanks-1:0] dropped;
  logic          [CounterSlotW-1:0] busy_slot       [NumBanks];
  logic          [    NumBanks-1:0] table_busy;
  logic          [    NumBanks-1:0] busy;
  logic          [    NumBanks-1:0] add_d1;
  logic          [CounterSlotW-1:0] add_d1_slot     [NumBanks];
  logic          [    NumBanks-1:0] add_d2;
  logic          [CounterSlotW-1:0] add_d2_slot     [NumBanks];
  logic          [    NumBanks-1:0] xfer_request;
  logic          [    NumBanks-1:0] xfer_grant;
  logic          [    NumBanks-1:0] fire;
  logic          [CounterSlotW-1:0] fire_slot       [NumBanks];
  logic          [    NumBanks-1:0] command_valid;
  logic          [    NumBanks-1:0] command_poison;
  command_t                         command         [NumBanks];
  logic          [CounterSlotW-1:0] free_slot;
  logic                             none_free;
  logic          [    NumBanks-1:0] follow_claim;
  logic          [    NumBanks-1:0] follow_grant;
  logic          [    NumBanks-1:0] follow_push;
  queue_follow_t                    follow_record   [NumBanks];
  logic          [    NumBanks-1:0] follow_release;
  logic          [        WayW-1:0] follow_query_way[NumBanks];
  logic          [    BankSetW-1:0] follow_query_set[NumBanks];
  logic          [    NumBanks-1:0] follow_pending;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign claim[bank] = pipes[bank].slot_claim;
    assign claim_line[bank] = pipes[bank].slot_line;
    assign release_valid[bank] = pipes[bank].slot_free;
    assign release_slot[bank] = pipes[bank].slot_freed;
    assign drop[bank] = pipes[bank].slot_drop;
    assign pipes[bank].slot_dropped = dropped[bank];
    assign busy_slot[bank] = pipes[bank].busy_slot;
    assign xfer_request[bank] = pipes[bank].xfer_claim;
    assign pipes[bank].slot_none_free = none_free;
    assign add_d1[bank] = banks[bank].add_d1;
    assign add_d1_slot[bank] = banks[bank].add_d1_slot;
    assign add_d2[bank] = banks[bank].add_d2;
    assign add_d2_slot[bank] = banks[bank].add_d2_slot;
    assign fire[bank] = banks[bank].fire;
    assign fire_slot[bank] = banks[bank].fire_slot;
    assign command_valid[bank] = banks[bank].command_valid;
    assign command_poison[bank] = banks[bank].command_poison;
    assign command[bank] = banks[bank].command;

    assign pipes[bank].slot_grant = claim_grant[bank];
    assign pipes[bank].slot_granted = free_slot;
    assign pipes[bank].busy = busy[bank];
    assign pipes[bank].xfer_grant = xfer_grant[bank];

    assign follow_claim[bank] = pipes[bank].follow_claim;
    assign follow_push[bank] = pipes[bank].follow_push;
    assign follow_record[bank] = pipes[bank].follow_record;
    assign follow_release[bank] = pipes[bank].follow_release;
    assign pipes[bank].follow_grant = follow_grant[bank];
    assign follow_query_way[bank] = pipes[bank].follow_query_way;
    assign follow_query_set[bank] = pipes[bank].follow_query_set;
    assign pipes[bank].follow_pending = follow_pending[bank];
  end

  // A claim, a drop and a follow-on query in T2 all name the op's own way.
  assign claim_way = follow_query_way;

  // SLOT CLAIMS AND COMMANDS
  logic              claim_any;
  logic [PaddrW-1:0] granted_line;
  logic [  WayW-1:0] granted_way;

  scn_event_claims u_claims (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .claim_i         (claim),
      .claim_line_i    (claim_line),
      .claim_way_i     (claim_way),
      .none_free_i     (none_free),
      .claim_grant_o   (claim_grant),
      .claim_any_o     (claim_any),
      .granted_line_o  (granted_line),
      .granted_way_o   (granted_way),
      .busy_slot_i     (busy_slot),
      .table_busy_i    (table_busy),
      .add_d1_i        (add_d1),
      .add_d1_slot_i   (add_d1_slot),
      .add_d2_i        (add_d2),
      .add_d2_slot_i   (add_d2_slot),
      .fire_i          (fire),
      .fire_slot_i     (fire_slot),
      .busy_o          (busy),
      .xfer_request_i  (xfer_request),
      .xfer_available_i(ni.xfer_available),
      .xfer_released_i (ni.xfer_released),
      .xfer_grant_o    (xfer_grant),
      .command_valid_i (command_valid),
      .command_poison_i(command_poison),
      .command_i       (command),
      .command_valid_o (ni.command_valid),
      .command_o       (ni.command)
  );

  assign ni.xfer_claimed = ni.command_valid;

  // SLOT TABLE
  logic              overflow;
  logic [PaddrW-1:0] overflow_line;

  scn_counter_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .claim_i           (claim_any),
      .claim_line_i      (granted_line),
      .claim_way_i       (granted_way),
      .free_slot_o       (free_slot),
      .none_free_o       (none_free),
      .release_i         (release_valid),
      .release_slot_i    (release_slot),
      .drop_i            (drop),
      .drop_set_i        (follow_query_set),
      .drop_way_i        (follow_query_way),
      .dropped_o         (dropped),
      .fire_i            (fire),
      .fire_slot_i       (fire_slot),
      .busy_slot_i       (busy_slot),
      .busy_o            (table_busy),
      .notify_valid_o    (ni.notify_valid),
      .notify_ready_i    (ni.notify_ready),
      .notify_o          (ni.notify),
      .notify_done_i     (ni.notify_done),
      .notify_done_slot_i(ni.notify_done_slot),
      .overflow_o        (overflow),
      .overflow_line_o   (overflow_line)
  );

  assign err.valid = overflow;
  assign err.report.cls = ErrFireOverflow;
  assign err.report.addr = overflow_line;
  assign err.report.source = '0;

  // QUEUE FOLLOW-ON ENTRIES
  scn_queue_follow u_follow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_i        (follow_claim),
      .grant_o        (follow_grant),
      .push_i         (follow_push),
      .record_i       (follow_record),
      .release_i      (follow_release),
      .query_way_i    (follow_query_way),
      .query_set_i    (follow_query_set),
      .pending_o      (follow_pending),
      .reserve_i      (follow.reserve),
      .reserve_bank_i (follow.reserve_bank),
      .reserve_ready_o(follow.reserve_ready),
      .valid_o        (follow.valid),
      .record_o       (follow.record),
      .ready_i        (follow.ready),
      .engine_busy_i  (follow.engine_busy),
      .engine_way_i   (follow.engine_way),
      .engine_set_i   (follow.engine_set)
  );

endmodule
