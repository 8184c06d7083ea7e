// Crossbar steering: request ready and push per bank, merged FIFO pops and the banks' joint readiness.
module scn_xbar_steer
  import scn_pkg::*;
#(
    parameter int unsigned NumReq = NumRequesters
) (
    // REQUESTERS
    input  logic                req_valid_i[  NumReq],
    input  logic [   BankW-1:0] req_bank_i [  NumReq],
    input  logic [NumBanks-1:0] space_i    [  NumReq],
    output logic                req_ready_o[  NumReq],
    output logic                push_o     [NumBanks][NumReq],

    // BANK FIFO POPS
    input  logic [NumBanks-1:0] pop_i    [NumReq],
    output logic [NumBanks-1:0] rsp_pop_o,

    // BANK READINESS
    input  logic [NumBanks-1:0] bank_ready_i,
    output logic                init_done_o
);

  // PUSH DECODE
  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    assign req_ready_o[r] = space_i[r][req_bank_i[r]];

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign push_o[b][r] = req_valid_i[r] && req_ready_o[r] && req_bank_i[r] == BankW'(b);
    end
  end

  // FIFO POPS
  // Each FIFO head belongs to one requester, so at most one return arbiter pops it.
  always_comb begin
    rsp_pop_o = '0;
    for (int r = 0; r < NumReq; r++) begin
      rsp_pop_o = rsp_pop_o | pop_i[r];
    end
  end

  assign init_done_o = &bank_ready_i;

endmodule
