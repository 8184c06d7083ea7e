// Assertions on the reconfiguration line walk: request handshake, slots and retry FIFO.
module scn_reconfig_walk_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumSlots = 32,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     run_i,
    input logic      [      SetW:0] line_count_i,
    input logic                     finished_o,
    input logic                     request_valid,
    input logic                     request_ready,
    input logic      [   BankW-1:0] request_bank,
    input bank_req_t                request,
    input logic                     response_valid,
    input logic      [   SlotW-1:0] response_slot,
    input logic      [NumSlots-1:0] slot_busy_q,
    input logic      [   SlotW-1:0] free_slot,
    input logic                     take_new,
    input logic                     take_retry,
    input logic      [     SlotW:0] retry_count_q,
    input logic                     retry_push,
    input logic      [      SetW:0] issue_count_q,
    input logic      [      SetW:0] answered_count_q
);

  // The initial value only holds the checks off until the first reset; it is not design state.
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

  // REQUEST HANDSHAKE
  a_request_held :
  assert property (request_valid && !request_ready |=> request_valid && $stable(
      request_bank
  ) && $stable(
      request
  ));
  a_request_is_maint :
  assert property (request_valid |-> request.op == BopMaint && !request.cached
      && request.way != '0);
  a_request_while_running :
  assert property (request_valid |-> run_i);
  a_no_request_at_clear :
  assert property (clear_i |-> !request_valid);

  // SLOTS
  a_new_slot_free :
  assert property (take_new |-> !slot_busy_q[free_slot]);
  a_response_to_busy_slot :
  assert property (response_valid |-> slot_busy_q[response_slot]);
  a_one_source :
  assert property (!(take_new && take_retry));
  a_retry_has_slot :
  assert property (32'(retry_count_q) <= 32'($countones(slot_busy_q)));
  a_retry_no_overflow :
  assert property (retry_push |-> 32'(retry_count_q) < NumSlots);
  a_retry_pop_nonempty :
  assert property (take_retry |-> retry_count_q != '0);

  // COUNTS
  a_issue_in_region :
  assert property (run_i |-> issue_count_q <= line_count_i);
  a_answers_issued :
  assert property (answered_count_q <= issue_count_q);
  a_finished_quiet :
  assert property (run_i && finished_o |-> !request_valid && slot_busy_q == '0
      && retry_count_q == '0);

endmodule

bind scn_reconfig_walk scn_reconfig_walk_checker #(
    .NumSlots(NumSlots)
) u_reconfig_walk_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_i),
    .run_i           (run_i),
    .line_count_i    (line_count_i),
    .finished_o      (finished_o),
    .request_valid   (bank_req.valid),
    .request_ready   (bank_req.ready),
    .request_bank    (bank_req.bank),
    .request         (bank_req.req),
    .response_valid  (bank_rsp.valid),
    .response_slot   (response_slot),
    .slot_busy_q     (slot_busy_q),
    .free_slot       (free_slot),
    .take_new        (take_new),
    .take_retry      (take_retry),
    .retry_count_q   (retry_count_q),
    .retry_push      (retry_push),
    .issue_count_q   (issue_count_q),
    .answered_count_q(answered_count_q)
);
