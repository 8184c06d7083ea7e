// Formal wrapper of the link output: no flit without a credit, and credits never past the network's limit.
module noc_out_credits
  import scn_pkg::*;
#(
    parameter int unsigned MaxCredits = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic  [     TileW-1:0] tile_id_i,
    input logic                   open_i,
    input logic  [NumClasses-1:0] src_valid_i,
    input flit_t                  src_flit_i  [NumClasses],
    input logic  [NumClasses-1:0] loop_space_i,
    input logic  [NumClasses-1:0] credit_i
);

  localparam int unsigned CreditW = $clog2(MaxCredits + 1);
  localparam int unsigned SumW = CreditW + 2;

  logic  [NumClasses-1:0] src_ready;
  logic  [NumClasses-1:0] loop_push;
  logic                   link_valid;
  flit_t                  link_flit;
  logic  [   CreditW-1:0] credits    [NumClasses];

  scn_noc_out_arbiter #(
      .MaxCredits(MaxCredits)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   (tile_id_i),
      .open_i      (open_i),
      .src_valid_i (src_valid_i),
      .src_flit_i  (src_flit_i),
      .src_ready_o (src_ready),
      .loop_space_i(loop_space_i),
      .loop_push_o (loop_push),
      .credit_i    (credit_i),
      .link_valid_o(link_valid),
      .link_flit_o (link_flit),
      .credits_o   (credits)
  );

  // ENVIRONMENT
  // The first cycle is in reset. The network has MaxCredits slots per class and returns a credit
  // only for a slot it holds free and has not yet returned.
  logic                  started_q = 1'b0;
  logic [   CreditW-1:0] network_q        [NumClasses];
  logic [NumClasses-1:0] sent;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    assign sent[c] = link_valid && (link_flit.cls == noc_class_e'(c));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        network_q[c] <= CreditW'(MaxCredits);
      end else begin
        network_q[c] <= network_q[c] + CreditW'(sent[c]) - CreditW'(credit_i[c]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!credit_i[c] || (network_q[c] != '0));
      end
    end

    // PROPERTIES
    // A flit taken for the link needs a credit, and the credits held, the flit in the link register
    // and the slots the network still owes add up to the limit.
    always_comb begin
      if (started_q && rst_ni) begin
        assert (!(src_ready[c] && !loop_push[c]) || (credits[c] != '0));
        assert (credits[c] <= CreditW'(MaxCredits));
        assert (SumW'(credits[c]) + SumW'(sent[c]) + SumW'(network_q[c]) == SumW'(MaxCredits));
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

endmodule
