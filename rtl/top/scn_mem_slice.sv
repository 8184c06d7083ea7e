// Register slice toward memory that only the memory port's reset clears.
module scn_mem_slice #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic mem_rst_ni,

    input  logic             valid_i,
    output logic             ready_o,
    input  logic [Width-1:0] data_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [Width-1:0] data_o
);

  logic valid_q;

  // A held beat leaves in the cycle the next one is taken, so the slice runs at full rate.
  assign ready_o = !valid_q || ready_i;

  always_ff @(posedge clk_i) begin
    if (!mem_rst_ni) begin
      valid_q <= 1'b0;
    end else if (ready_o) begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_o && valid_i) begin
      data_o <= data_i;
    end
  end

  assign valid_o = valid_q && mem_rst_ni;

endmodule
