// Crossbar steering with its per-requester arrays as packed flat ports, a layout top.
module scn_xbar_steer_pnr
  import scn_pkg::*;
#(
    parameter  bit          Spm    = 1'(`SCN_PNR_SPM),
    localparam int unsigned NumReq = Spm ? NumSpmRequesters : NumRequesters
) (
    // The steering is combinational; the clock port is there for the constraints.
    input logic clk_i,

    // REQUESTERS
    input  logic [  NumReq-1:0]               req_valid_i,
    input  logic [  NumReq-1:0][   BankW-1:0] req_bank_i,
    input  logic [  NumReq-1:0][NumBanks-1:0] space_i,
    output logic [  NumReq-1:0]               req_ready_o,
    output logic [NumBanks-1:0][  NumReq-1:0] push_o,

    // BANK FIFO POPS
    input  logic [  NumReq-1:0][NumBanks-1:0] pop_i,
    output logic [NumBanks-1:0]               rsp_pop_o,

    // BANK READINESS
    input  logic [NumBanks-1:0] bank_ready_i,
    output logic                init_done_o
);

  logic                req_valid    [  NumReq];
  logic [   BankW-1:0] req_bank     [  NumReq];
  logic [NumBanks-1:0] space        [  NumReq];
  logic                req_ready    [  NumReq];
  logic                push         [NumBanks] [NumReq];
  logic [NumBanks-1:0] pop          [  NumReq];
  logic                unused_clock;

  assign unused_clock = clk_i;

  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    assign req_valid[r]   = req_valid_i[r];
    assign req_bank[r]    = req_bank_i[r];
    assign space[r]       = space_i[r];
    assign req_ready_o[r] = req_ready[r];
    assign pop[r]         = pop_i[r];

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign push_o[b][r] = push[b][r];
    end
  end

  scn_xbar_steer #(
      .NumReq(NumReq)
  ) u_steer (
      .req_valid_i (req_valid),
      .req_bank_i  (req_bank),
      .space_i     (space),
      .req_ready_o (req_ready),
      .push_o      (push),
      .pop_i       (pop),
      .rsp_pop_o   (rsp_pop_o),
      .bank_ready_i(bank_ready_i),
      .init_done_o (init_done_o)
  );

endmodule
