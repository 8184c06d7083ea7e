// Assertions on one bank's grant: one grant, slot rule, credits, core replay and the starvation bound.
module scn_xbar_bank_arbiter_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumReq = NumRequesters,
    parameter int unsigned StarveBound = 4 * NumReq * BankQueueDepth + 3,
    parameter int unsigned ScrubPatience = 64,
    localparam int unsigned SlotW = $clog2(BankQueueDepth),
    localparam int unsigned CreditW = $clog2(BankFifoDepth + 1),
    localparam int unsigned KillW = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     issue_o          [NumReq],
    input logic                     cand_ok          [NumReq],
    input logic       [  SlotW-1:0] cand_slot_i      [NumReq],
    input logic                     grant_o,
    input requester_e               grant_requester_o,
    input bank_op_e                 grant_op,
    input logic                     grant_row,
    input logic                     bank_ready_i,
    input logic                     nack_i,
    input logic                     rsp_pop_i,
    input logic       [CreditW-1:0] credit_q,
    input logic                     credit_free_q,
    input logic                     core_retire_o,
    input logic       [  KillW-1:0] killed,
    input logic                     scrub_request_i,
    input logic                     scrub_grant_o,
    input logic                     any_head,
    input logic                     slot_blocked     [NumReq],
    input logic                     held_off         [NumReq]
);

  localparam int unsigned WaitW = $clog2(StarveBound + 2);
  localparam int unsigned OutstandingW = CreditW + 1;

  // Checks start at the first reset, as state is random before it. The flag's initial value
  // is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  // ONE GRANT
  logic [NumReq-1:0] issue_vector;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      issue_vector[r] = issue_o[r];
    end
  end

  a_one_grant :
  assert property ($onehot0(issue_vector));
  a_grant_matches :
  assert property (grant_o == (issue_vector != '0));
  a_grant_requester :
  assert property (grant_o |-> issue_vector[grant_requester_o]);
  a_grant_ready :
  assert property (grant_o |-> bank_ready_i && credit_q != '0);

  // SLOT RULE
  logic [RowsPerLine-1:0] rows;
  logic [RowsPerLine-1:0] reads;
  logic [RowsPerLine-1:0] writes;
  logic [RowsPerLine-1:0] writes_t1_q;
  logic [RowsPerLine-1:0] writes_t2_q;
  logic [RowsPerLine-1:0] writes_d1_q;

  assign rows   = bop_both_rows(grant_op) ? '1 : RowsPerLine'(1) << grant_row;
  assign reads  = (grant_o && bop_reads_d1(grant_op)) ? rows : '0;
  assign writes = (grant_o && bop_writes_d3(grant_op)) ? rows : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_t1_q <= '0;
      writes_t2_q <= '0;
      writes_d1_q <= '0;
    end else begin
      writes_t1_q <= writes;
      writes_t2_q <= writes_t1_q;
      writes_d1_q <= writes_t2_q;
    end
  end

  a_slot_rule :
  assert property ((reads & writes_d1_q) == '0);

  // CORE RETIRE OR REPLAY
  // Every live core grant leaves exactly once: retired after T2, or killed by a nack.
  logic core_x;
  logic live_t1_q;
  logic live_t2_q;
  logic retire_q;
  logic [KillW-1:0] killed_q;

  assign core_x = grant_o && grant_requester_o == ReqCore;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_t1_q <= 1'b0;
      live_t2_q <= 1'b0;
      retire_q  <= 1'b0;
      killed_q  <= '0;
    end else begin
      live_t1_q <= core_x && !nack_i;
      live_t2_q <= live_t1_q && !nack_i;
      retire_q  <= live_t2_q && !nack_i;
      killed_q  <= nack_i ? KillW'(live_t2_q) + KillW'(live_t1_q) + KillW'(core_x) : '0;
    end
  end

  a_nack_core :
  assert property (nack_i |-> live_t2_q);
  a_retire_once :
  assert property (core_retire_o == retire_q);
  a_replay_once :
  assert property (killed == killed_q);

  // CREDITS
  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(grant_o) - OutstandingW'(rsp_pop_i)
          - OutstandingW'(killed);
    end
  end

  a_credit_range :
  assert property (credit_q <= CreditW'(BankFifoDepth));
  a_credit_sum :
  assert property (OutstandingW'(credit_q) + outstanding_q == OutstandingW'(BankFifoDepth));
  a_credit_free :
  assert property (credit_free_q == (credit_q != '0));
  a_pop_outstanding :
  assert property (rsp_pop_i |-> outstanding_q != '0);

  // STARVATION BOUND
  // Counts the cycles with bank ready and a free credit that a head waits without a grant.
  logic grantable;

  assign grantable = bank_ready_i && credit_free_q;

  for (genvar r = 0; r < NumReq; r++) begin : g_starve
    logic [WaitW-1:0] wait_q;
    logic [SlotW-1:0] slot_q;
    logic waiting_q;
    logic [WaitW-1:0] wait_base;

    assign wait_base = (waiting_q && cand_ok[r] && cand_slot_i[r] == slot_q) ? wait_q : '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wait_q <= '0;
        slot_q <= '0;
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= cand_ok[r] && !issue_o[r];
        slot_q <= cand_slot_i[r];
        wait_q <= wait_base + WaitW'(cand_ok[r] && !issue_o[r] && grantable);
      end
    end

    a_starvation_bound :
    assert property (wait_base <= WaitW'(StarveBound));
    c_starvation_bound :
    cover property (wait_base == WaitW'(StarveBound));
  end

  // SCRUB SLOT
  // A scrub request is granted within ScrubPatience + 3 cycles with bank ready and a free credit.
  localparam int unsigned ScrubBound = ScrubPatience + 3;
  localparam int unsigned ScrubWaitW = $clog2(ScrubBound + 2);

  logic [ScrubWaitW-1:0] scrub_waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_waited_q <= '0;
    end else if (!scrub_request_i || scrub_grant_o) begin
      scrub_waited_q <= '0;
    end else if (grantable && scrub_waited_q <= ScrubWaitW'(ScrubBound)) begin
      scrub_waited_q <= scrub_waited_q + ScrubWaitW'(1);
    end
  end

  a_scrub_bound :
  assert property (scrub_waited_q <= ScrubWaitW'(ScrubBound));
  a_scrub_alone :
  assert property (scrub_grant_o |-> !grant_o);
  c_scrub_over_heads :
  cover property (scrub_grant_o && any_head);

  // COVER POINTS
  c_credits_zero :
  cover property (credit_q == '0);
  c_nack_t1_and_x :
  cover property (nack_i && live_t1_q && core_x);

  // Slot rule
  logic [NumReq-1:0] slot_held;
  logic [NumReq-1:0] hold_off_held;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      slot_held[r] = cand_ok[r] && slot_blocked[r];
      hold_off_held[r] = cand_ok[r] && !slot_blocked[r] && held_off[r];
    end
  end

  c_slot_rule_hold :
  cover property (bank_ready_i && credit_free_q && (slot_held != '0));
  c_slot_rule_idle :
  cover property (bank_ready_i && credit_free_q && (slot_held != '0) && !grant_o);
  c_slot_rule_hold_off :
  cover property (bank_ready_i && credit_free_q && (hold_off_held != '0));

endmodule

bind scn_xbar_bank_arbiter scn_xbar_bank_arbiter_checker #(
    .NumReq       (NumReq),
    .StarveBound  (StarveBound),
    .ScrubPatience(ScrubPatience)
) u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .issue_o          (issue_o),
    .cand_ok          (cand_ok),
    .cand_slot_i      (cand_slot_i),
    .grant_o          (grant_o),
    .grant_requester_o(grant_requester_o),
    .grant_op         (grant_req_o.op),
    .grant_row        (grant_req_o.row),
    .bank_ready_i     (bank_ready_i),
    .nack_i           (nack_i),
    .rsp_pop_i        (rsp_pop_i),
    .credit_q         (credit_q),
    .credit_free_q    (credit_free_q),
    .core_retire_o    (core_retire_o),
    .killed           (killed),
    .scrub_request_i  (scrub_request_i),
    .scrub_grant_o    (scrub_grant_o),
    .any_head         (any_head),
    .slot_blocked     (slot_blocked),
    .held_off         (held_off)
);
