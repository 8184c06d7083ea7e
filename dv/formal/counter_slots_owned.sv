// Formal wrapper of the counter slot table: claims and releases keep one owner a slot, and fires are neither lost nor duplicated.
module counter_slots_owned
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    claim_i,
    input logic [    NumBanks-1:0] release_i,
    input logic [CounterSlotW-1:0] release_slot_i    [NumBanks],
    input logic [    NumBanks-1:0] fire_i,
    input logic [CounterSlotW-1:0] fire_slot_i       [NumBanks],
    input logic [CounterSlotW-1:0] busy_slot_i       [NumBanks],
    input logic                    notify_ready_i,
    input logic                    notify_done_i,
    input logic [CounterSlotW-1:0] notify_done_slot_i,
    input logic [CounterSlotW-1:0] watch_i
);

  localparam int unsigned PendingW = 6;
  localparam int unsigned TotalW = PendingW + 4;
  localparam int unsigned PendingMax = (1 << PendingW) - 1;

  logic    [CounterSlotW-1:0] free_slot;
  logic                       none_free;
  logic    [    NumBanks-1:0] busy;
  logic                       notify_valid;
  notify_t                    notify;
  logic                       overflow;
  logic    [      PaddrW-1:0] overflow_line;
  logic    [    BankSetW-1:0] drop_set      [NumBanks];
  logic    [        WayW-1:0] drop_way      [NumBanks];
  logic    [    NumBanks-1:0] dropped;

  // Lines are not modelled here, so no line is dropped.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_drop
    assign drop_set[bank] = '0;
    assign drop_way[bank] = '0;
  end

  scn_counter_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .claim_i           (claim_i),
      .claim_line_i      ('0),
      .claim_way_i       ('0),
      .free_slot_o       (free_slot),
      .none_free_o       (none_free),
      .release_i         (release_i),
      .release_slot_i    (release_slot_i),
      .drop_i            ('0),
      .drop_set_i        (drop_set),
      .drop_way_i        (drop_way),
      .dropped_o         (dropped),
      .fire_i            (fire_i),
      .fire_slot_i       (fire_slot_i),
      .busy_slot_i       (busy_slot_i),
      .busy_o            (busy),
      .notify_valid_o    (notify_valid),
      .notify_ready_i    (notify_ready_i),
      .notify_o          (notify),
      .notify_done_i     (notify_done_i),
      .notify_done_slot_i(notify_done_slot_i),
      .overflow_o        (overflow),
      .overflow_line_o   (overflow_line)
  );

  // ENVIRONMENT
  // The first cycle is in reset and the watched slot never changes. The banks claim only while a
  // slot is free, fire only slots their lines own, and release an owned slot only when the table
  // calls it idle and no fire names it. NI-out finishes only notifications it has taken.
  logic                       started_q = 1'b0;
  logic [   CounterSlotW-1:0] watch_q;
  logic [NumCounterSlots-1:0] owned_q;
  logic [NumCounterSlots-1:0] taken_q;
  logic                       offer_taken;

  assign offer_taken = notify_valid && notify_ready_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned_q <= '0;
      taken_q <= '0;
    end else begin
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        logic released;
        released = 1'b0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          released |= release_i[bank] && (release_slot_i[bank] == CounterSlotW'(slot));
        end
        if (claim_i && (free_slot == CounterSlotW'(slot))) begin
          owned_q[slot] <= 1'b1;
        end else if (released) begin
          owned_q[slot] <= 1'b0;
        end
        if (offer_taken && (notify.slot == CounterSlotW'(slot))) begin
          taken_q[slot] <= 1'b1;
        end else if (notify_done_i && (notify_done_slot_i == CounterSlotW'(slot))) begin
          taken_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
    if (rst_ni) begin
      assume (!claim_i || !none_free);
      assume (!notify_done_i || taken_q[notify_done_slot_i]);
      for (int bank = 0; bank < NumBanks; bank++) begin
        assume (!fire_i[bank] || owned_q[fire_slot_i[bank]]);
        if (release_i[bank]) begin
          assume (owned_q[release_slot_i[bank]]);
          assume (busy_slot_i[bank] == release_slot_i[bank]);
          assume (!busy[bank]);
          for (int other = 0; other < NumBanks; other++) begin
            assume (!fire_i[other] || (fire_slot_i[other] != release_slot_i[bank]));
            assume ((other == bank) || !release_i[other]
                    || (release_slot_i[other] != release_slot_i[bank]));
          end
        end
      end
    end
  end

  // REFERENCE
  // Fires of the watched slot not yet drained, saturating as the table does, and the fires lost.
  logic [PendingW-1:0] expected_q;
  logic [  TotalW-1:0] expected_total;
  logic                lost;
  logic                lost_q;

  always_comb begin
    expected_total = TotalW'(expected_q);
    for (int bank = 0; bank < NumBanks; bank++) begin
      expected_total += TotalW'(fire_i[bank] && (fire_slot_i[bank] == watch_q));
    end
    expected_total -= TotalW'(notify_done_i && (notify_done_slot_i == watch_q));
  end

  assign lost = (expected_total > TotalW'(PendingMax));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
      lost_q     <= 1'b0;
    end else begin
      expected_q <= lost ? PendingW'(PendingMax) : expected_total[PendingW-1:0];
      lost_q     <= lost;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      // One owner a slot
      assert (none_free == (owned_q == '1));
      assert (!claim_i || !owned_q[free_slot]);
      assert (u_slots.in_use == owned_q);
      assert ((u_slots.drop_busy == '0) && (u_slots.drop_step_q == 2'd0));

      // Every fire pending or drained, each drain offered once
      assert (u_slots.pending[watch_q] == expected_q);
      assert (u_slots.draining == taken_q);
      if (notify_valid && (notify.slot == watch_q)) begin
        assert ((expected_q != '0) && !taken_q[watch_q]);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (busy_slot_i[bank] == watch_q) begin
          assert (busy[bank] == ((expected_q != '0) || taken_q[watch_q]));
        end
      end
      if (lost_q) begin
        assert (overflow);
      end
    end
  end

endmodule
