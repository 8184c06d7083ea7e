// Counter slot table: ownership, pending-fire counts and the notification drain.
module scn_counter_slots
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Claim granted this cycle takes the lowest free slot
    input  logic                    claim_i,
    input  logic [      PaddrW-1:0] claim_line_i,
    input  logic [        WayW-1:0] claim_way_i,
    output logic [CounterSlotW-1:0] free_slot_o,
    output logic                    none_free_o,

    // Lines leaving COUNTER
    input logic [    NumBanks-1:0] release_i,
    input logic [CounterSlotW-1:0] release_slot_i[NumBanks],

    // Lines of uncorrectable tag entries, named by set and way, one a bank at a time
    input  logic [NumBanks-1:0] drop_i,
    input  logic [BankSetW-1:0] drop_set_i[NumBanks],
    input  logic [    WayW-1:0] drop_way_i[NumBanks],
    output logic [NumBanks-1:0] dropped_o,

    // Zero crossings, several may name one slot
    input logic [    NumBanks-1:0] fire_i,
    input logic [CounterSlotW-1:0] fire_slot_i[NumBanks],

    // Pending fires or drain of the queried slots
    input  logic [CounterSlotW-1:0] busy_slot_i[NumBanks],
    output logic [    NumBanks-1:0] busy_o,

    // Drain to NI-out
    output logic                       notify_valid_o,
    input  logic                       notify_ready_i,
    output notify_t                    notify_o,
    input  logic                       notify_done_i,
    input  logic    [CounterSlotW-1:0] notify_done_slot_i,

    output logic              overflow_o,
    output logic [PaddrW-1:0] overflow_line_o
);

  localparam int unsigned PendingW = 6;
  localparam int unsigned FireSumW = $clog2(NumBanks + 1);
  localparam int unsigned TotalW = PendingW + 1;
  localparam logic [PendingW-1:0] PendingMax = '1;

  // TABLE
  logic [NumCounterSlots-1:0] in_use;
  logic [NumCounterSlots-1:0] draining;
  logic [       PendingW-1:0] pending     [NumCounterSlots];
  logic [         PaddrW-1:0] line        [NumCounterSlots];
  logic [           WayW-1:0] way         [NumCounterSlots];

  // FREE SLOT
  logic [NumCounterSlots-1:0] free_onehot;

  assign free_onehot = ~in_use & (in_use + 1'b1);
  assign none_free_o = &in_use;

  always_comb begin
    free_slot_o = '0;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      if (free_onehot[slot]) begin
        free_slot_o |= CounterSlotW'(slot);
      end
    end
  end

  // PER-SLOT EVENTS
  logic [NumCounterSlots-1:0] drop_free;
  logic [NumCounterSlots-1:0] claimed;
  logic [NumCounterSlots-1:0] released;
  logic [NumCounterSlots-1:0] done;
  logic [NumCounterSlots-1:0] overflow;
  logic [NumCounterSlots-1:0] slot_busy;
  logic [       FireSumW-1:0] fires     [NumCounterSlots];
  logic [         TotalW-1:0] total     [NumCounterSlots];

  always_comb begin
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      claimed[slot]   = claim_i && free_onehot[slot];
      slot_busy[slot] = (pending[slot] != '0) || draining[slot];
      fires[slot]     = '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (fire_i[bank] && (fire_slot_i[bank] == CounterSlotW'(slot))) begin
          fires[slot] = fires[slot] + 1'b1;
        end
      end
      done[slot] = notify_done_i && (notify_done_slot_i == CounterSlotW'(slot));
      total[slot] = TotalW'(pending[slot]) + TotalW'(fires[slot]) - TotalW'(done[slot]);
      overflow[slot] = (total[slot] > TotalW'(PendingMax));
    end
  end

  always_comb begin
    released = drop_free;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (release_i[bank] && (release_slot_i[bank] == CounterSlotW'(slot))) begin
          released[slot] = 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_busy
    assign busy_o[bank] = slot_busy[busy_slot_i[bank]];
  end

  // DRAIN PICK
  logic                       offer_valid;
  logic [NumCounterSlots-1:0] drain_ready;
  logic [NumCounterSlots-1:0] drain_pick;
  logic [   CounterSlotW-1:0] pick_slot;
  logic [         PaddrW-1:0] pick_line;

  always_comb begin
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      drain_ready[slot] = (pending[slot] != '0) && !draining[slot];
    end
  end

  scn_event_arbiter #(
      .Width(NumCounterSlots)
  ) u_drain_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(drain_ready),
      .enable_i (!offer_valid),
      .grant_o  (drain_pick)
  );

  always_comb begin
    pick_slot = '0;
    pick_line = '0;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      if (drain_pick[slot]) begin
        pick_slot |= CounterSlotW'(slot);
        pick_line |= line[slot];
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_use   <= '0;
      draining <= '0;
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        pending[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        if (claimed[slot]) begin
          in_use[slot] <= 1'b1;
        end else if (released[slot]) begin
          in_use[slot] <= 1'b0;
        end

        if (offer_valid && notify_ready_i && (notify_o.slot == CounterSlotW'(slot))) begin
          draining[slot] <= 1'b1;
        end else if (done[slot]) begin
          draining[slot] <= 1'b0;
        end

        // A count past the maximum saturates, and the lost fires are logged.
        pending[slot] <= overflow[slot] ? PendingMax : total[slot][PendingW-1:0];
      end
    end
  end

  // The line is written one cycle after the claim, so the grant reaches only the in-use flags. Nothing
  // fires on a slot in its first cycle, so it is neither drained nor reported before its line is in.
  logic [NumCounterSlots-1:0] claimed_q;
  logic [         PaddrW-1:0] claim_line_q;
  logic [           WayW-1:0] claim_way_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= claimed;
    end
  end

  always_ff @(posedge clk_i) begin
    claim_line_q <= claim_line_i;
    claim_way_q  <= claim_way_i;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      if (claimed_q[slot]) begin
        line[slot] <= claim_line_q;
        way[slot]  <= claim_way_q;
      end
    end
  end

  // DROPPED LINES
  // A walk that meets an uncorrectable entry cannot read the slot number in it, so the slot is found
  // by the set and way of its line and freed once idle. The walk's op is refused until then. Drops are
  // rare, so one is served at a time and a single compare port looks at every slot.
  typedef enum logic [1:0] {
    DropIdle,
    DropMatch,
    DropWait
  } drop_step_e;

  logic       [       NumBanks-1:0] drop_busy;
  logic       [       BankSetW-1:0] drop_set    [NumBanks];
  logic       [           WayW-1:0] drop_way    [NumBanks];
  logic       [       NumBanks-1:0] drop_pick;
  drop_step_e                       drop_step_q;
  logic       [          BankW-1:0] drop_bank_q;
  logic       [           SetW-1:0] match_set_q;
  logic       [           WayW-1:0] match_way_q;
  logic       [NumCounterSlots-1:0] drop_match;
  logic       [   CounterSlotW-1:0] drop_slot;
  logic       [   CounterSlotW-1:0] drop_slot_q;
  logic                             drop_finish;

  assign dropped_o = ~drop_busy;

  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_drop_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(drop_busy),
      .enable_i (drop_step_q == DropIdle),
      .grant_o  (drop_pick)
  );

  // A slot claimed last cycle has its line written only now, so it cannot match.
  always_comb begin
    drop_slot = '0;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      drop_match[slot] = in_use[slot] && !claimed_q[slot]
          && (line[slot][SetLsb+:SetW] == match_set_q) && (way[slot] == match_way_q);
      if (drop_match[slot]) begin
        drop_slot |= CounterSlotW'(slot);
      end
    end
  end

  // Fires of adds decided before the entry turned bad reach the table by the wait step.
  always_comb begin
    drop_free = '0;
    drop_free[drop_slot_q] = (drop_step_q == DropWait) && !slot_busy[drop_slot_q]
        && (fires[drop_slot_q] == '0);
  end

  assign drop_finish = ((drop_step_q == DropMatch) && (drop_match == '0)) || (drop_free != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_busy   <= '0;
      drop_step_q <= DropIdle;
      drop_bank_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (drop_i[bank]) begin
          drop_busy[bank] <= 1'b1;
        end else if (drop_finish && (drop_bank_q == BankW'(bank))) begin
          drop_busy[bank] <= 1'b0;
        end
      end

      unique case (drop_step_q)
        DropIdle: begin
          if (drop_pick != '0) begin
            drop_step_q <= DropMatch;
          end
        end
        DropMatch: begin
          drop_step_q <= (drop_match == '0) ? DropIdle : DropWait;
        end
        DropWait: begin
          if (drop_finish) begin
            drop_step_q <= DropIdle;
          end
        end
        default: begin
          drop_step_q <= DropIdle;
        end
      endcase

      for (int bank = 0; bank < NumBanks; bank++) begin
        if (drop_pick[bank]) begin
          drop_bank_q <= BankW'(bank);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (drop_i[bank]) begin
        drop_set[bank] <= drop_set_i[bank];
        drop_way[bank] <= drop_way_i[bank];
      end
      if (drop_pick[bank]) begin
        match_set_q <= {drop_set[bank], BankW'(bank)};
        match_way_q <= drop_way[bank];
      end
    end
    if (drop_step_q == DropMatch) begin
      drop_slot_q <= drop_slot;
    end
  end

  // OFFER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offer_valid <= 1'b0;
    end else if (offer_valid) begin
      offer_valid <= !notify_ready_i;
    end else begin
      offer_valid <= (drain_pick != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!offer_valid) begin
      notify_o.slot      <= pick_slot;
      notify_o.line_addr <= pick_line;
    end
  end

  assign notify_valid_o = offer_valid;

  // OVERFLOW REPORT
  logic [NumCounterSlots-1:0] overflow_first;
  logic [         PaddrW-1:0] overflow_line;

  assign overflow_first = overflow & (~overflow + 1'b1);

  always_comb begin
    overflow_line = '0;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      if (overflow_first[slot]) begin
        overflow_line |= line[slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overflow_o <= 1'b0;
    end else begin
      overflow_o <= (overflow != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    overflow_line_o <= overflow_line;
  end

endmodule
