// Cycle counters of the transaction entries, one per entry, for the probe or the UNBLOCK wait.
module scn_home_tbe_timer
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Timers = HomeEntries,
    parameter int unsigned TimerW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [TimerW-1:0] timeout_i,
    input  logic [Timers-1:0] start_i,   // count from zero again
    input  logic [Timers-1:0] run_i,     // the wait goes on this cycle
    output logic [Timers-1:0] expired_o  // the wait has lasted the timeout
);

  logic [TimerW-1:0] count_q[Timers];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned timer = 0; timer < Timers; timer++) begin
        count_q[timer] <= '0;
      end
    end else begin
      for (int unsigned timer = 0; timer < Timers; timer++) begin
        if (start_i[timer]) begin
          count_q[timer] <= '0;
        end else if (run_i[timer]) begin
          count_q[timer] <= count_q[timer] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned timer = 0; timer < Timers; timer++) begin
      expired_o[timer] = count_q[timer] >= timeout_i;
    end
  end

endmodule
