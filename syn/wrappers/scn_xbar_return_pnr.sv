// Return arbiter of the core requester with the bank FIFO heads as packed flat ports, a layout top.
module scn_xbar_return_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BANK FIFO HEADS
    input  logic      [NumBanks-1:0] rsp_valid_i,
    input  bank_rsp_t [NumBanks-1:0] rsp_i,
    output logic      [NumBanks-1:0] pop_o,

    // REQUESTER
    output logic      valid_o,
    output bank_rsp_t rsp_o,
    input  logic      ready_i
);

  logic      rsp_valid[NumBanks];
  bank_rsp_t rsp      [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign rsp_valid[b] = rsp_valid_i[b];
    assign rsp[b]       = rsp_i[b];
  end

  scn_xbar_return #(
      .Requester(ReqCore)
  ) u_return (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp),
      .pop_o      (pop_o),
      .valid_o    (valid_o),
      .rsp_o      (rsp_o),
      .ready_i    (ready_i)
  );

endmodule
