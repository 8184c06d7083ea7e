// FIFO of burst tags in flops.
module scn_ni_out_tag_fifo
  import scn_pkg::*;
#(
    parameter int unsigned Depth = NumDmaBursts
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [DmaTagW-1:0] tag_i,
    input  logic               pop_i,
    output logic               valid_o,
    output logic [DmaTagW-1:0] tag_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [DmaTagW-1:0] entries_q[Depth];
  logic [   PtrW-1:0] head_q;
  logic [   PtrW-1:0] tail_q;
  logic [ CountW-1:0] count_q;

  assign valid_o = (count_q != '0);
  assign tag_o   = entries_q[head_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[tail_q] <= tag_i;
    end
  end

endmodule
