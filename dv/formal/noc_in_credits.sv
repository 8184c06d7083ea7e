// Formal wrapper of one link input buffer: every slot is buffered, owed or held as a credit by the sender.
module noc_in_credits
  import scn_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  init_done_i,
    input logic  push_i,
    input flit_t flit_i,
    input logic  pop_i
);

  localparam int unsigned CountW = $clog2(NocBufferFlits + 1);

  logic               valid;
  flit_t              flit;
  logic               full;
  logic               credit;
  logic  [CountW-1:0] count;
  logic  [CountW-1:0] owed;

  scn_noc_in_buffer u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .push_i     (push_i),
      .flit_i     (flit_i),
      .pop_i      (pop_i),
      .valid_o    (valid),
      .flit_o     (flit),
      .full_o     (full),
      .credit_o   (credit),
      .count_o    (count),
      .owed_o     (owed)
  );

  // ENVIRONMENT
  // The first cycle is in reset. The sender holds the credits it got back and sends only with one,
  // init stays done until the next reset, and the tile pops only a valid flit.
  logic              started_q = 1'b0;
  logic              done_q;
  logic [CountW-1:0] sender_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      done_q   <= 1'b0;
      sender_q <= '0;
    end else begin
      done_q   <= init_done_i;
      sender_q <= sender_q + CountW'(credit) - CountW'(push_i);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!done_q || init_done_i);
      assume (!push_i || (sender_q != '0));
      assume (!pop_i || valid);
    end
  end

  // PROPERTIES
  // Credits are conserved, never negative and never past the buffer, so no flit finds it full.
  always_comb begin
    if (started_q && rst_ni) begin
      assert ((CountW + 2)'(count) + (CountW + 2)'(owed) + (CountW + 2)'(credit) + (CountW + 2)'(sender_q)
              == (CountW + 2)'(NocBufferFlits));
      assert (owed <= CountW'(NocBufferFlits));
      assert (!(push_i && full));
      assert (!credit || done_q);
    end
  end

endmodule
