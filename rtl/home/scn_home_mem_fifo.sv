// FIFO in flops for the memory side's queues; the count tells whether it holds anything or is full.
module scn_home_mem_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);

  logic [ Width-1:0] entries_q[Depth];
  logic [  PtrW-1:0] head_q;
  logic [  PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  assign data_o  = entries_q[head_q];
  assign count_o = count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == LastEntry) ? '0 : tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (head_q == LastEntry) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[tail_q] <= data_i;
    end
  end

endmodule
