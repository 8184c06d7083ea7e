// Input buffer of one class with its credit return to the network.
module scn_noc_in_buffer
  import scn_pkg::*;
#(
    localparam int unsigned CountW = $clog2(NocBufferFlits + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               init_done_i,
    input  logic               push_i,
    input  flit_t              flit_i,
    input  logic               pop_i,
    output logic               valid_o,
    output flit_t              flit_o,
    output logic               full_o,
    output logic               credit_o,
    output logic  [CountW-1:0] count_o,
    output logic  [CountW-1:0] owed_o
);

  logic [CountW-1:0] owed_q;  // free slots not yet advertised
  logic              credit_q;
  logic              give;

  scn_noc_fifo #(
      .Depth(NocBufferFlits)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .flit_i (flit_i),
      .pop_i  (pop_i),
      .valid_o(valid_o),
      .flit_o (flit_o),
      .full_o (full_o),
      .count_o(count_o)
  );

  // CREDIT RETURN
  // A slot freed this cycle is returned at once, so a credit reaches the network the cycle after the
  // pop. After reset every slot is owed and goes out one per cycle once the walk is done.
  assign give = init_done_i && (owed_q != '0 || pop_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q   <= CountW'(NocBufferFlits);
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_q + CountW'(pop_i) - CountW'(give);
      credit_q <= give;
    end
  end

  assign credit_o = credit_q;
  assign owed_o   = owed_q;

endmodule
