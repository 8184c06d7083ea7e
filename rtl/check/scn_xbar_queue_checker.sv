// Assertions on one crossbar queue: occupancy, issue and core retire.
module scn_xbar_queue_checker
  import scn_pkg::*;
#(
    parameter bit Replay = 1'b0,
    localparam int unsigned CountW = $clog2(BankQueueDepth + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   push_i,
    input bank_req_t              push_req_i,
    input bank_req_t              cand_req_o,
    input logic                   space_o,
    input logic      [CountW-1:0] count_q,
    input logic      [CountW-1:0] issued,
    input logic                   cand_valid_o,
    input logic                   issue_i,
    input logic                   retire_i,
    input logic                   rewind_i
);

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

  // OCCUPANCY
  a_no_overflow :
  assert property (push_i |-> count_q < CountW'(BankQueueDepth));
  a_space_matches :
  assert property (space_o |-> count_q < CountW'(BankQueueDepth));
  a_count_range :
  assert property (count_q <= CountW'(BankQueueDepth));

  // ISSUE
  a_issue_candidate :
  assert property (issue_i |-> cand_valid_o);
  a_issued_range :
  assert property (issued <= count_q);

  if (Replay) begin : g_replay
    a_retire_issued :
    assert property (retire_i |-> issued != '0);
    a_no_issue_on_rewind :
    assert property (rewind_i |-> !issue_i && !retire_i);
  end else begin : g_plain
    a_no_replay :
    assert property (!retire_i && !rewind_i);
  end

  // ORDER
  // Ops issue in push order, none lost or duplicated, and a rewind issues again from the oldest
  // op not retired; the same property is proved by SymbiYosys on the queue alone.
  bank_req_t              queued         [$];
  logic      [CountW-1:0] issued_ref;
  bank_req_t              expected_issue;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queued.delete();
      issued_ref <= '0;
    end else begin
      if (push_i) begin
        queued.push_back(push_req_i);
      end
      if ((Replay ? retire_i : issue_i) && queued.size() != 0) begin
        void'(queued.pop_front());
      end
      if (!Replay || rewind_i) begin
        issued_ref <= '0;
      end else begin
        issued_ref <= issued_ref + CountW'(issue_i) - CountW'(retire_i);
      end
    end
  end

  always_comb begin
    expected_issue = (int'(issued_ref) < queued.size()) ? queued[issued_ref] : '0;
  end

  a_issue_order :
  assert property (issue_i |-> (int'(issued_ref) < queued.size()) && (cand_req_o == expected_issue));

endmodule

bind scn_xbar_queue scn_xbar_queue_checker #(
    .Replay(Replay)
) u_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .push_req_i  (push_req_i),
    .cand_req_o  (cand_req_o),
    .space_o     (space_o),
    .count_q     (count_q),
    .issued      (issued),
    .cand_valid_o(cand_valid_o),
    .issue_i     (issue_i),
    .retire_i    (retire_i),
    .rewind_i    (rewind_i)
);
