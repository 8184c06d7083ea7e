// Counter slot table: ownership, pending-fire counts and the notification drain.
module scn_counter_slots
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Claim granted this cycle takes the lowest free slot
    input  logic                    claim_i,
    input  logic [      PaddrW-1:0] claim_line_i,
    output logic [CounterSlotW-1:0] free_slot_o,
    output logic                    none_free_o,

    // Lines leaving COUNTER
    input logic [    NumBanks-1:0] release_i,
    input logic [CounterSlotW-1:0] release_slot_i[NumBanks],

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
  logic [NumCounterSlots-1:0] claimed;
  logic [NumCounterSlots-1:0] released;
  logic [NumCounterSlots-1:0] done;
  logic [NumCounterSlots-1:0] overflow;
  logic [NumCounterSlots-1:0] slot_busy;
  logic [       FireSumW-1:0] fires     [NumCounterSlots];
  logic [         TotalW-1:0] total     [NumCounterSlots];

  always_comb begin
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      claimed[slot]  = claim_i && free_onehot[slot];
      released[slot] = 1'b0;
      fires[slot]    = '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (release_i[bank] && (release_slot_i[bank] == CounterSlotW'(slot))) begin
          released[slot] = 1'b1;
        end
        if (fire_i[bank] && (fire_slot_i[bank] == CounterSlotW'(slot))) begin
          fires[slot] = fires[slot] + 1'b1;
        end
      end
      done[slot] = notify_done_i && (notify_done_slot_i == CounterSlotW'(slot));
      total[slot] = TotalW'(pending[slot]) + TotalW'(fires[slot]) - TotalW'(done[slot]);
      overflow[slot] = (total[slot] > TotalW'(PendingMax));
      slot_busy[slot] = (pending[slot] != '0) || draining[slot];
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      claimed_q <= claimed;
    end
  end

  always_ff @(posedge clk_i) begin
    claim_line_q <= claim_line_i;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      if (claimed_q[slot]) begin
        line[slot] <= claim_line_q;
      end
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
