// Error arbiter of the network input with its reports as a packed flat port, a layout top.
module scn_ni_in_err_pnr
  import scn_pkg::*;
#(
    parameter int unsigned NumSources = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [NumSources-1:0] valid_i,
    input  err_report_t [NumSources-1:0] report_i,
    output logic        [NumSources-1:0] ready_o,

    output logic        valid_o,
    output err_report_t report_o
);

  err_report_t report[NumSources];

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    assign report[source] = report_i[source];
  end

  scn_ni_in_err #(
      .NumSources(NumSources)
  ) u_err (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .report_i(report),
      .ready_o (ready_o),
      .valid_o (valid_o),
      .report_o(report_o)
  );

endmodule
