// Assertions on the error log: every report can be captured by its class.
module scn_err_log_checker
  import scn_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [NumErrReporters-1:0] class_hit    [NumErrClasses],
    input logic [NumErrReporters-1:0] class_capture[NumErrClasses]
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

  // A report from a unit outside its class's source table would be counted but never captured.
  for (genvar cls = 0; cls < NumErrClasses; cls++) begin : g_class
    a_report_has_source :
    assert property (@(posedge clk_i) disable iff (!checks_on) class_capture[cls] == class_hit[cls]);
  end

  // COVER POINTS
  // One cover per class, as Verilator merges the covers of a generate loop into one point
  logic [NumErrClasses-1:0] classes_hit;

  for (genvar cls = 0; cls < NumErrClasses; cls++) begin : g_cover
    assign classes_hit[cls] = |class_capture[cls];
  end

  c_ecc_corrected :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrEccCorrected]);
  c_ecc_uncorrected :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrEccUncorrected]);
  c_local_access :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrLocalAccess]);
  c_remote_access :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrRemoteAccess]);
  c_reply_dropped :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrReplyDropped]);
  c_stale_reply :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrStaleReply]);
  c_poison :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrPoison]);
  c_malformed :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrMalformed]);
  c_timeout :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrTimeout]);
  c_slots_exhausted :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrSlotsExhausted]);
  c_fire_overflow :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrFireOverflow]);
  c_command_refused :
  cover property (@(posedge clk_i) disable iff (!checks_on) classes_hit[ErrCommandRefused]);
  c_two_classes :
  cover property (@(posedge clk_i) disable iff (!checks_on) $countones(classes_hit) >= 2);

endmodule

bind scn_err_log scn_err_log_checker u_err_log_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .class_hit    (class_hit),
    .class_capture(class_capture)
);
