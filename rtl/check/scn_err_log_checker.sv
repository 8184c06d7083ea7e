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

endmodule

bind scn_err_log scn_err_log_checker u_err_log_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .class_hit    (class_hit),
    .class_capture(class_capture)
);
