// Error reports of the home input into its one log port, each source held until sent.
module scn_home_in_err
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Sources = 6,
    parameter int unsigned Urgent  = Sources - 1  // served first, so it never waits more than a cycle
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             [Sources-1:0] valid_i,
    input  home_err_report_t               report_i[Sources],
    output logic             [Sources-1:0] free_o,             // a report offered now is taken
    output logic             [Sources-1:0] empty_o,            // free, and known from a register

    scn_home_err_if.reporter err
);

  logic             [Sources-1:0] held_q;
  home_err_report_t               report_q                                    [Sources];
  logic             [Sources-1:0] after_q;  // sources after the last one sent
  logic             [Sources-1:0] masked;
  logic             [Sources-1:0] pick_from;
  logic             [Sources-1:0] chosen;

  // ROUND ROBIN
  // The urgent source goes first; the others take turns.
  assign masked = held_q & after_q;
  assign pick_from = (masked != '0) ? masked : held_q;
  assign chosen = held_q[Urgent] ? Sources'(1 << Urgent) : (pick_from & (~pick_from + Sources'(1)));

  // A source whose held report leaves this cycle may offer the next one in the same cycle.
  assign free_o = ~held_q | chosen;
  assign empty_o = ~held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q  <= '0;
      after_q <= '1;
    end else begin
      held_q <= (held_q & ~chosen) | (valid_i & free_o);
      if ((held_q != '0) && !held_q[Urgent]) begin
        after_q <= ~(chosen | (chosen - Sources'(1)));
      end
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source
    always_ff @(posedge clk_i) begin
      if (valid_i[source] && free_o[source]) begin
        report_q[source] <= report_i[source];
      end
    end
  end

  // LOG PORT
  always_comb begin
    err.report = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      err.report = err.report | (chosen[source] ? report_q[source] : '0);
    end
  end

  assign err.valid = held_q != '0;

endmodule
