// Accesses looked up in each region table epoch and not yet answered by their bank.
module scn_epoch_count #(
    parameter int unsigned CountW = 7
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       add_i,           // an access looked up, or sent with its epoch
    input  logic       add_epoch_i,
    input  logic       remove_i,        // an access answered
    input  logic       remove_epoch_i,
    output logic [1:0] unlanded_o
);

  logic [CountW-1:0] count_q[2];

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[epoch] <= '0;
      end else begin
        count_q[epoch] <= count_q[epoch] + CountW'(add_i && (add_epoch_i == 1'(epoch)))
            - CountW'(remove_i && (remove_epoch_i == 1'(epoch)));
      end
    end

    assign unlanded_o[epoch] = count_q[epoch] != '0;
  end

endmodule
