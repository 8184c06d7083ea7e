// Bank crossbar of the cache build with its requester and bank interfaces as flat ports, a layout top.
module scn_xbar_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REQUESTERS
    input  logic      [NumRequesters-1:0]            req_valid_i,
    output logic      [NumRequesters-1:0]            req_ready_o,
    input  logic      [NumRequesters-1:0][BankW-1:0] req_bank_i,
    input  bank_req_t [NumRequesters-1:0]            req_i,
    output logic      [NumRequesters-1:0]            rsp_valid_o,
    input  logic      [NumRequesters-1:0]            rsp_ready_i,
    output bank_rsp_t [NumRequesters-1:0]            rsp_o,

    // BANKS
    output logic       [NumBanks-1:0] grant_o,
    output requester_e [NumBanks-1:0] grant_requester_o,
    output bank_req_t  [NumBanks-1:0] grant_req_o,
    input  logic       [NumBanks-1:0] nack_i,
    input  logic       [NumBanks-1:0] bank_ready_i,
    input  logic       [NumBanks-1:0] bank_rsp_valid_i,
    output logic       [NumBanks-1:0] bank_rsp_pop_o,
    input  bank_rsp_t  [NumBanks-1:0] bank_rsp_i,
    input  logic       [NumBanks-1:0] scrub_request_i,
    input  logic       [NumBanks-1:0] scrub_row_i,
    output logic       [NumBanks-1:0] scrub_grant_o,
    output logic                      init_done_o
);

  scn_bank_req_if req_if[NumRequesters] ();
  scn_bank_rsp_if rsp_if[NumRequesters] ();
  scn_bank_port_if bank_if[NumBanks] ();

  for (genvar r = 0; r < NumRequesters; r++) begin : g_requester
    assign req_if[r].valid = req_valid_i[r];
    assign req_if[r].bank  = req_bank_i[r];
    assign req_if[r].req   = req_i[r];
    assign req_ready_o[r]  = req_if[r].ready;
    assign rsp_valid_o[r]  = rsp_if[r].valid;
    assign rsp_if[r].ready = rsp_ready_i[r];
    assign rsp_o[r]        = rsp_if[r].rsp;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign grant_o[b]               = bank_if[b].grant;
    assign grant_requester_o[b]     = bank_if[b].grant_requester;
    assign grant_req_o[b]           = bank_if[b].grant_req;
    assign bank_if[b].nack          = nack_i[b];
    assign bank_if[b].ready         = bank_ready_i[b];
    assign bank_if[b].rsp_valid     = bank_rsp_valid_i[b];
    assign bank_if[b].rsp           = bank_rsp_i[b];
    assign bank_rsp_pop_o[b]        = bank_if[b].rsp_pop;
    assign bank_if[b].scrub_request = scrub_request_i[b];
    assign bank_if[b].scrub_row     = scrub_row_i[b];
    assign scrub_grant_o[b]         = bank_if[b].scrub_grant;
  end

  scn_bank_xbar #(
      .NumReq(NumRequesters)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_if     (req_if),
      .rsp_if     (rsp_if),
      .bank_if    (bank_if),
      .init_done_o(init_done_o)
  );

endmodule
