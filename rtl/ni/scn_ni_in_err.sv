// Error reports of the network input into its one log port, each source held until taken.
module scn_ni_in_err
  import scn_pkg::*;
#(
    parameter int unsigned NumSources = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [NumSources-1:0] valid_i,
    input  err_report_t                  report_i[NumSources],
    output logic        [NumSources-1:0] ready_o,

    output logic        valid_o,
    output err_report_t report_o
);

  logic        [NumSources-1:0] held_q;
  err_report_t                  report_q                                       [NumSources];
  logic        [NumSources-1:0] priority_q;  // sources after the last one sent
  logic        [NumSources-1:0] masked;
  logic        [NumSources-1:0] pick_from;
  logic        [NumSources-1:0] chosen;

  assign ready_o = ~held_q;

  // ROUND ROBIN
  assign masked = held_q & priority_q;
  assign pick_from = (masked != '0) ? masked : held_q;
  assign chosen = pick_from & (~pick_from + NumSources'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q     <= '0;
      priority_q <= '1;
    end else begin
      held_q <= (held_q & ~chosen) | (valid_i & ready_o);
      if (held_q != '0) begin
        priority_q <= ~(chosen | (chosen - NumSources'(1)));
      end
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    always_ff @(posedge clk_i) begin
      if (valid_i[source] && ready_o[source]) begin
        report_q[source] <= report_i[source];
      end
    end
  end

  always_comb begin
    report_o = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      report_o = report_o | (chosen[source] ? report_q[source] : '0);
    end
  end

  assign valid_o = held_q != '0;

endmodule
