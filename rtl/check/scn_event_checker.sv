// Assertions on the event unit: slot ownership, pending counts, fire conservation and one command a cycle.
module scn_event_checker
  import scn_pkg::*;
#(
    parameter int unsigned PendingW = 6
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic    [              NumBanks-1:0] claim,
    input logic    [              NumBanks-1:0] claim_grant,
    input logic                                 claim_any,
    input logic    [          CounterSlotW-1:0] free_slot,
    input logic    [                PaddrW-1:0] granted_line,
    input logic    [              NumBanks-1:0] release_valid,
    input logic    [          CounterSlotW-1:0] release_slot     [       NumBanks],
    input logic    [              NumBanks-1:0] drop,
    input logic    [              NumBanks-1:0] dropped,
    input logic    [       NumCounterSlots-1:0] drop_free,
    input logic    [              NumBanks-1:0] fire,
    input logic    [          CounterSlotW-1:0] fire_slot        [       NumBanks],
    input logic    [              NumBanks-1:0] command_valid,
    input logic    [              NumBanks-1:0] xfer_request,
    input logic    [              NumBanks-1:0] xfer_grant,
    input logic    [$clog2(NumXferSlots+1)-1:0] xfer_free,
    input logic    [                  WayW-1:0] claim_way        [       NumBanks],
    input logic    [       NumCounterSlots-1:0] in_use,
    input logic    [       NumCounterSlots-1:0] draining,
    input logic    [              PendingW-1:0] pending          [NumCounterSlots],
    input logic    [                PendingW:0] total            [NumCounterSlots],
    input logic    [       NumCounterSlots-1:0] overflow,
    input logic                                 notify_valid,
    input logic                                 notify_ready,
    input notify_t                              notify,
    input logic                                 notify_done,
    input logic    [          CounterSlotW-1:0] notify_done_slot,
    input logic                                 overflow_reported
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  localparam int unsigned PendingMax = (1 << PendingW) - 1;

  // CLAIMS
  a_one_claim :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(
      claim_grant
  ) && ((claim_grant & ~claim) == '0))
  else $error("event: claim grant without claim or to several banks");

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!checks_on) claim_any |-> !in_use[free_slot])
  else $error("event: slot %0d granted while in use", free_slot);

  // A counter line is the tag entry holding its slot, named by set and way, because the spm build can
  // hold one address in several ways. A slot freed in the claim's cycle names no line.
  typedef struct packed {
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } entry_t;

  entry_t                       granted_entry;
  entry_t                       owner_q       [NumCounterSlots];
  logic   [NumCounterSlots-1:0] freed_now;

  always_comb begin
    granted_entry = '{set: granted_line[SetLsb+:SetW], way: '0};
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (claim_grant[bank]) begin
        granted_entry.way |= claim_way[bank];
      end
    end
  end

  always_comb begin
    freed_now = drop_free;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (release_valid[bank]) begin
        freed_now[release_slot[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_any) begin
      owner_q[free_slot] <= granted_entry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (checks_on && claim_any) begin
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        a_one_line :
        assert (!(in_use[slot] && !freed_now[slot] && (owner_q[slot] == granted_entry)))
        else
          $error("event: line %h of way %0d claims a second slot", granted_line, granted_entry.way);
      end
    end
  end

  // FREES AND FIRES
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_release_idle :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        release_valid[bank] |-> in_use[release_slot[bank]] && (pending[release_slot[bank]] == '0)
            && !draining[release_slot[bank]])
    else $error("event: slot %0d freed while not idle", release_slot[bank]);

    a_drop_one_at_a_time :
    assert property (@(posedge clk_i) disable iff (!checks_on) drop[bank] |-> dropped[bank])
    else $error("event: bank %0d dropped a line before its last drop was done", bank);

    a_fire_owned :
    assert property (@(posedge clk_i) disable iff (!checks_on) fire[bank] |-> in_use[fire_slot[bank]])
    else $error("event: fire on free slot %0d", fire_slot[bank]);
  end

  // A slot found by a dropped line's set and way is freed only when idle, and no fire meets it.
  always_ff @(posedge clk_i) begin
    if (checks_on) begin
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        if (drop_free[slot]) begin
          a_drop_free_idle :
          assert (in_use[slot] && (pending[slot] == '0) && !draining[slot])
          else $error("event: slot %0d of a dropped line freed while not idle", slot);
          for (int bank = 0; bank < NumBanks; bank++) begin
            a_drop_free_no_fire :
            assert (!(fire[bank] && (fire_slot[bank] == CounterSlotW'(slot))))
            else $error("event: slot %0d of a dropped line freed under a fire", slot);
          end
        end
      end
    end
  end

  // A drop takes at most three steps of the slot table, one a cycle, and only a busy slot or a fire
  // stalls a step. Cycles without either are counted, so the bound holds whatever the other banks ask.
  localparam int unsigned DropBound = 4 * NumBanks;
  localparam int unsigned QuietW = $clog2(DropBound + 1);

  logic slots_quiet;

  always_comb begin
    slots_quiet = (draining == '0) && (fire == '0);
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      slots_quiet &= pending[slot] == '0;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_drop_bound
    logic [QuietW-1:0] quiet_cycles_q;

    always_ff @(posedge clk_i) begin
      if (!checks_on || dropped[bank]) begin
        quiet_cycles_q <= '0;
      end else if (slots_quiet && (quiet_cycles_q != QuietW'(DropBound))) begin
        quiet_cycles_q <= quiet_cycles_q + 1'b1;
      end
    end

    a_drop_bounded :
    assert property (@(posedge clk_i) disable iff (!checks_on) quiet_cycles_q < QuietW'(DropBound))
    else $error("event: drop of bank %0d open for %0d quiet cycles", bank, DropBound);
  end

  // PENDING COUNTS
  a_done_pending :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      notify_done |-> (pending[notify_done_slot] != '0) && draining[notify_done_slot])
  else $error("event: drain done for slot %0d without a pending fire", notify_done_slot);

  always_ff @(posedge clk_i) begin
    if (checks_on) begin
      for (int slot = 0; slot < NumCounterSlots; slot++) begin
        a_pending_owned :
        assert ((pending[slot] == '0 && !draining[slot]) || in_use[slot])
        else $error("event: pending fires on free slot %0d", slot);
      end
    end
  end

  a_notify_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      notify_valid && !notify_ready |=> notify_valid && $stable(
      notify
  ))
  else $error("event: notification changed before it was taken");

  // Every accepted fire is pending or drained; saturated fires are counted as lost.
  longint unsigned fires_in;
  longint unsigned fires_lost;
  longint unsigned drained;
  longint unsigned pending_sum;
  longint unsigned lost_now;

  always_comb begin
    pending_sum = 0;
    lost_now = 0;
    for (int slot = 0; slot < NumCounterSlots; slot++) begin
      pending_sum += longint'(pending[slot]);
      if (overflow[slot]) begin
        lost_now += longint'(total[slot]) - longint'(PendingMax);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fires_in   <= 0;
      fires_lost <= 0;
      drained    <= 0;
    end else begin
      fires_in   <= fires_in + longint'($countones(fire));
      drained    <= drained + longint'(notify_done);
      fires_lost <= fires_lost + lost_now;
    end
  end

  a_conservation :
  assert property (@(posedge clk_i) disable iff (!checks_on) fires_in == pending_sum + drained + fires_lost)
  else
    $error(
        "event: fires in %0d, pending %0d, drained %0d, lost %0d",
        fires_in,
        pending_sum,
        drained,
        fires_lost
    );

  // COMMANDS AND TRANSFER SLOTS
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(command_valid))
  else $error("event: several commands in one cycle");

  a_one_xfer :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(
      xfer_grant
  ) && ((xfer_grant & ~xfer_request) == '0))
  else $error("event: transfer grant without claim or to several banks");

  a_xfer_count :
  assert property (@(posedge clk_i) disable iff (!checks_on) xfer_free <= ($clog2(
      NumXferSlots + 1
  ))'(NumXferSlots))
  else $error("event: more free transfer slots than exist");

  // COVER POINTS
  c_all_counter_slots :
  cover property (@(posedge clk_i) disable iff (!checks_on) in_use == '1);
  c_all_transfer_slots :
  cover property (@(posedge clk_i) disable iff (!checks_on) xfer_free == '0);
  c_pending_saturated :
  cover property (@(posedge clk_i) disable iff (!checks_on) overflow != '0);

  // FORMAL PROPERTIES
  // Each is also an assertion of a proof in dv/formal. A slot changes owner only by a claim or a
  // release of it or a reset, a notification is offered only for pending fires that NI-out does not
  // hold, and lost fires are reported.
  // The events of the cycle before are kept in flops rather than read with $past, as a unit bench
  // drives the claims and the NI-out handshake at the clock edge.
  for (genvar slot = 0; slot < NumCounterSlots; slot++) begin : g_slot
    logic released;
    logic owned_q;
    logic draining_q;
    logic claim_seen_q;
    logic released_q;
    logic offered_q;

    always_comb begin
      released = drop_free[slot];
      for (int bank = 0; bank < NumBanks; bank++) begin
        released |= release_valid[bank] && (release_slot[bank] == CounterSlotW'(slot));
      end
    end

    always_ff @(posedge clk_i) begin
      owned_q    <= in_use[slot];
      draining_q <= draining[slot];
      claim_seen_q  <= claim_any && (free_slot == CounterSlotW'(slot));
      released_q <= released || !rst_ni;
      offered_q  <= notify_valid && notify_ready && (notify.slot == CounterSlotW'(slot));
    end

    a_slot_taken_by_claim :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !owned_q && in_use[slot] |-> claim_seen_q)
    else $error("event: slot %0d became owned without a claim", slot);

    a_slot_freed_by_release :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        owned_q && !in_use[slot] |-> released_q)
    else $error("event: slot %0d lost its owner without a release", slot);

    a_drain_by_offer :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !draining_q && draining[slot] |-> offered_q)
    else $error("event: slot %0d started draining without a taken notification", slot);
  end

  a_offer_pending :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      notify_valid |-> (pending[notify.slot] != '0) && !draining[notify.slot])
  else $error("event: notification offered for slot %0d without a fire to drain", notify.slot);

  logic overflow_q;

  always_ff @(posedge clk_i) begin
    overflow_q <= rst_ni && (overflow != '0);
  end

  a_lost_fires_reported :
  assert property (@(posedge clk_i) disable iff (!checks_on) overflow_q |-> overflow_reported)
  else $error("event: fires lost without a report");

endmodule

bind scn_event scn_event_checker u_event_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .claim            (claim),
    .claim_grant      (claim_grant),
    .claim_any        (claim_any),
    .free_slot        (free_slot),
    .granted_line     (granted_line),
    .release_valid    (release_valid),
    .release_slot     (release_slot),
    .drop             (drop),
    .dropped          (dropped),
    .drop_free        (u_slots.drop_free),
    .fire             (fire),
    .fire_slot        (fire_slot),
    .command_valid    (command_valid),
    .xfer_request     (xfer_request),
    .xfer_grant       (xfer_grant),
    .xfer_free        (u_claims.xfer_free),
    .claim_way        (follow_query_way),
    .in_use           (u_slots.in_use),
    .draining         (u_slots.draining),
    .pending          (u_slots.pending),
    .total            (u_slots.total),
    .overflow         (u_slots.overflow),
    .notify_valid     (u_slots.notify_valid_o),
    .notify_ready     (u_slots.notify_ready_i),
    .notify           (u_slots.notify_o),
    .notify_done      (u_slots.notify_done_i),
    .notify_done_slot (u_slots.notify_done_slot_i),
    .overflow_reported(u_slots.overflow_o)
);
