// Assertions on the follow-on entries: no bank takes more than it holds, and a shown record holds.
module scn_queue_follow_checker
  import scn_pkg::*;
#(
    parameter  int unsigned Depth  = QueueFollowDepth,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [NumBanks-1:0] grant_i,
    input logic          [NumBanks-1:0] push_i,
    input logic          [NumBanks-1:0] release_i,
    input logic          [NumBanks-1:0] reserve_hit_i,
    input logic          [NumBanks-1:0] pop_i,
    input logic          [  CountW-1:0] free_i       [NumBanks],
    input logic          [  CountW-1:0] used_i       [NumBanks],
    input logic          [   Depth-1:0] live_i       [NumBanks],
    input logic                         valid_i,
    input queue_follow_t                record_i,
    input logic                         ready_i,

    // Also proved in dv/formal
    input logic [  IndexW-1:0] head_i    [NumBanks],
    input logic [  IndexW-1:0] tail_i    [NumBanks],
    input logic [NumBanks-1:0] nonempty_i
);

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

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_entries_bound :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (int'(free_i[bank]) + int'(used_i[bank])) <= Depth)
    else
      $error("follow-on: bank %0d holds %0d free and %0d used", bank, free_i[bank], used_i[bank]);

    a_take_free :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (grant_i[bank] || reserve_hit_i[bank]) |->
        (int'(free_i[bank]) >= (int'(grant_i[bank]) + int'(reserve_hit_i[bank]))))
    else $error("follow-on: bank %0d gave out an entry it did not have", bank);

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        push_i[bank] |-> ((used_i[bank] < CountW'(Depth)) || pop_i[bank]))
    else $error("follow-on: bank %0d FIFO overflow", bank);

    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!checks_on) pop_i[bank] |-> (used_i[bank] != '0))
    else $error("follow-on: bank %0d popped while empty", bank);

    a_live_entries :
    assert property (@(posedge clk_i) disable iff (!checks_on) $countones(
        live_i[bank]
    ) == int'(used_i[bank]))
    else $error("follow-on: bank %0d marks entries live that its count does not hold", bank);

    a_release_held :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        release_i[bank] |-> ((int'(free_i[bank]) + int'(used_i[bank])) < Depth))
    else $error("follow-on: bank %0d got back an entry nobody held", bank);
  end

  a_one_pop :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(pop_i))
  else $error("follow-on: two records taken in one cycle");

  a_record_holds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (valid_i && !ready_i) |=> (valid_i && $stable(
      record_i
  )))
  else $error("follow-on: shown record changed before NI-in took it");

  // FORMAL PROPERTIES
  // Each is also an assertion of a proof in dv/formal. The live entries of a bank are exactly those
  // from its head on, and a bank with records waits for at most one record of every other bank
  // before NI-in takes its head.
  localparam int unsigned PassW = $clog2(NumBanks + 1);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_formal
    logic [PassW-1:0] passed_q;

    a_tail_after_used :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        int'(tail_i[bank]) == (int'(head_i[bank]) + int'(used_i[bank])) % Depth)
    else $error("follow-on: bank %0d tail is not head plus count", bank);

    for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
      a_live_window :
      assert property (@(posedge clk_i) disable iff (!checks_on)
          live_i[bank][entry] == (((entry + Depth - int'(head_i[bank])) % Depth) < int'(used_i[bank])))
      else $error("follow-on: bank %0d entry %0d live outside its window", bank, entry);
    end

    // Records of other banks taken while this one waits
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !nonempty_i[bank] || pop_i[bank]) begin
        passed_q <= '0;
      end else if (pop_i != '0) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_drain_turn :
    assert property (@(posedge clk_i) disable iff (!checks_on) passed_q < PassW'(NumBanks))
    else $error("follow-on: bank %0d passed over %0d times", bank, passed_q);
  end

endmodule

bind scn_queue_follow scn_queue_follow_checker u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .grant_i      (grant_o),
    .push_i       (push_i),
    .release_i    (release_i),
    .reserve_hit_i(reserve_hit),
    .pop_i        (pop),
    .free_i       (free_q),
    .used_i       (used_q),
    .live_i       (live_q),
    .valid_i      (valid_o),
    .record_i     (record_o),
    .ready_i      (ready_i),
    .head_i       (head_q),
    .tail_i       (tail_q),
    .nonempty_i   (nonempty)
);
