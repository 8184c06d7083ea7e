// Assertions on a count of unlanded accesses: no answer without its access, and no wrap.
module scn_epoch_count_checker #(
    parameter int unsigned CountW = 7
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              add_i,
    input logic              add_epoch_i,
    input logic              remove_i,
    input logic              remove_epoch_i,
    input logic [CountW-1:0] count_q       [2]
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

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
    logic added;
    logic removed;

    assign added   = add_i && (add_epoch_i == 1'(epoch));
    assign removed = remove_i && (remove_epoch_i == 1'(epoch));

    a_no_underflow :
    assert property (removed && !added |-> count_q[epoch] != '0);
    a_no_overflow :
    assert property (added && !removed |-> count_q[epoch] != '1);
  end

endmodule

bind scn_epoch_count scn_epoch_count_checker #(.CountW(CountW)) u_epoch_count_checker (.*);
