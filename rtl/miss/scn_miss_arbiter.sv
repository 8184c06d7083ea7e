// Round-robin choice among requesters, moving past the winner of each taken grant.
module scn_miss_arbiter #(
    parameter  int unsigned Width  = 8,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ Width-1:0] request_i,
    input  logic              take_i,     // the grant is used this cycle
    output logic              valid_o,
    output logic [IndexW-1:0] index_o
);

  logic [IndexW-1:0] next_q;

  // First request at or after the pointer, else the first one at all
  always_comb begin
    index_o = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        index_o = IndexW'(i);
      end
    end
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i] && (IndexW'(i) >= next_q)) begin
        index_o = IndexW'(i);
      end
    end
  end

  assign valid_o = |request_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (take_i && valid_o) begin
      next_q <= (index_o == IndexW'(Width - 1)) ? '0 : index_o + 1'b1;
    end
  end

endmodule
