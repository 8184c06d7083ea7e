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

  localparam int unsigned XferCountW = $clog2(NumXferSlots + 1);

  // BANK SIGNALS
  logic          [    NumBanks-1:0] claim;
  logic          [      PaddrW-1:0] claim_line      [NumBanks];
  logic          [    NumBanks-1:0] claim_grant;
  logic          [    NumBanks-1:0] release_valid;
  logic          [CounterSlotW-1:0] release_slot    [NumBanks];
  logic          [CounterSlotW-1:0] busy_slot       [NumBanks];
  logic          [    NumBanks-1:0] table_busy;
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
    logic add_busy;

    assign claim[bank] = pipes[bank].slot_claim;
    assign claim_line[bank] = pipes[bank].slot_line;
    assign release_valid[bank] = pipes[bank].slot_free;
    assign release_slot[bank] = pipes[bank].slot_freed;
    assign busy_slot[bank] = pipes[bank].busy_slot;
    assign xfer_request[bank] = pipes[bank].xfer_claim;
    assign pipes[bank].slot_none_free = none_free;
    assign fire[bank] = banks[bank].fire;
    assign fire_slot[bank] = banks[bank].fire_slot;
    assign command_valid[bank] = banks[bank].command_valid;
    assign command_poison[bank] = banks[bank].command_poison;
    assign command[bank] = banks[bank].command;

    // A counter line lives in one bank, so only that bank's adds can still fire its slot.
    assign add_busy = (banks[bank].add_d1 && (banks[bank].add_d1_slot == busy_slot[bank]))
        || (banks[bank].add_d2 && (banks[bank].add_d2_slot == busy_slot[bank]))
        || (banks[bank].fire && (banks[bank].fire_slot == busy_slot[bank]));

    assign pipes[bank].slot_grant = claim_grant[bank];
    assign pipes[bank].slot_granted = free_slot;
    assign pipes[bank].busy = table_busy[bank] || add_busy;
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

  // COUNTER SLOT CLAIMS
  logic              claim_any;
  logic [PaddrW-1:0] granted_line;

  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_claim_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(claim),
      .enable_i (!none_free),
      .grant_o  (claim_grant)
  );

  assign claim_any = (claim_grant != '0);


  always_comb begin
    granted_line = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (claim_grant[bank]) begin
        granted_line |= claim_line[bank];
      end
    end
  end

  // SLOT TABLE
  logic              overflow;
  logic [PaddrW-1:0] overflow_line;

  scn_counter_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .claim_i           (claim_any),
      .claim_line_i      (granted_line),
      .free_slot_o       (free_slot),
      .none_free_o       (none_free),
      .release_i         (release_valid),
      .release_slot_i    (release_slot),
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

  // TRANSFER SLOTS
  // A claim holds a transfer slot until NI-out releases it; a poisoned command never reaches NI-out and
  // hands its slot back here.
  logic [XferCountW-1:0] xfer_free;
  logic                  xfer_taken;
  logic                  command_dropped;

  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_xfer_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(xfer_request),
      .enable_i ((xfer_free != '0) && ni.xfer_available),
      .grant_o  (xfer_grant)
  );

  assign xfer_taken = (xfer_grant != '0);
  assign command_dropped = |(command_valid & command_poison);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      xfer_free <= XferCountW'(NumXferSlots);
    end else begin
      xfer_free <= xfer_free - XferCountW'(xfer_taken) + XferCountW'(ni.xfer_released)
          + XferCountW'(command_dropped);
    end
  end

  // COMMANDS
  // Transfer claims are granted one a cycle and every pipe takes equally long from T2 to D3, so at most
  // one command arrives per cycle.
  logic [NumBanks-1:0] command_live;

  assign command_live = command_valid & ~command_poison;

  always_comb begin
    ni.command = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (command_live[bank]) begin
        ni.command |= command[bank];
      end
    end
  end

  assign ni.command_valid = (command_live != '0);
  assign ni.xfer_claimed  = ni.command_valid;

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
