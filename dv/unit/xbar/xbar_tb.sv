// Crossbar under test with its interfaces flattened for cocotb.
module xbar_tb
  import scn_pkg::*;
#(
`ifdef XBAR_NUM_REQ
    parameter int unsigned NumReq = `XBAR_NUM_REQ,
`else
    parameter int unsigned NumReq = NumRequesters,
`endif
    localparam int unsigned ReqW = $bits(bank_req_t),
    localparam int unsigned RspW = $bits(bank_rsp_t),
    localparam int unsigned RequesterW = $bits(requester_e)
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUESTERS
    input  logic [      NumReq-1:0] req_valid_i,
    output logic [      NumReq-1:0] req_ready_o,
    input  logic [NumReq*BankW-1:0] req_bank_i,
    input  logic [ NumReq*ReqW-1:0] req_i,
    output logic [      NumReq-1:0] rsp_valid_o,
    input  logic [      NumReq-1:0] rsp_ready_i,
    output logic [ NumReq*RspW-1:0] rsp_o,

    // BANKS
    output logic [           NumBanks-1:0] grant_o,
    output logic [NumBanks*RequesterW-1:0] grant_requester_o,
    output logic [      NumBanks*ReqW-1:0] grant_req_o,
    input  logic [           NumBanks-1:0] nack_i,
    input  logic [           NumBanks-1:0] bank_ready_i,
    input  logic [           NumBanks-1:0] bank_rsp_valid_i,
    output logic [           NumBanks-1:0] bank_rsp_pop_o,
    input  logic [      NumBanks*RspW-1:0] bank_rsp_i,

    // PATROL SCRUBBERS
    input  logic                      scrub_enable_i,
    input  logic [ScrubIntervalW-1:0] scrub_interval_i,
    output logic [      NumBanks-1:0] scrub_grant_o,
    output logic [      NumBanks-1:0] scrub_row_o
);

  scn_bank_req_if req_if[NumReq] ();
  scn_bank_rsp_if rsp_if[NumReq] ();
  scn_bank_port_if bank_if[NumBanks] ();

  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    assign req_if[r].valid = req_valid_i[r];
    assign req_if[r].bank = req_bank_i[r*BankW+:BankW];
    assign req_if[r].req = req_i[r*ReqW+:ReqW];
    assign req_ready_o[r] = req_if[r].ready;
    assign rsp_valid_o[r] = rsp_if[r].valid;
    assign rsp_if[r].ready = rsp_ready_i[r];
    assign rsp_o[r*RspW+:RspW] = rsp_if[r].rsp;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign grant_o[b] = bank_if[b].grant;
    assign grant_requester_o[b*RequesterW+:RequesterW] = bank_if[b].grant_requester;
    assign grant_req_o[b*ReqW+:ReqW] = bank_if[b].grant_req;
    assign bank_if[b].nack = nack_i[b];
    assign bank_if[b].ready = bank_ready_i[b];
    assign bank_if[b].rsp_valid = bank_rsp_valid_i[b];
    assign bank_if[b].rsp = bank_rsp_i[b*RspW+:RspW];
    assign bank_rsp_pop_o[b] = bank_if[b].rsp_pop;
  end

  // The banks' own scrubbers ask for slots; the bank model sees their grants.
  logic [NumBanks-1:0] scrub_parked;

  for (genvar b = 0; b < NumBanks; b++) begin : g_scrub
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HalfAddrW-1:0] half_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    scn_scrubber u_scrubber (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (scrub_enable_i && bank_if[b].ready),
        .interval_i (scrub_interval_i),
        .resume_i   (&scrub_parked),
        .grant_i    (bank_if[b].scrub_grant),
        .request_o  (bank_if[b].scrub_request),
        .half_addr_o(half_addr),
        .row_o      (bank_if[b].scrub_row),
        .parked_o   (scrub_parked[b])
    );

    assign scrub_grant_o[b] = bank_if[b].scrub_grant;
    assign scrub_row_o[b]   = bank_if[b].scrub_row;
  end

  scn_bank_xbar #(
      .NumReq(NumReq)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_if     (req_if),
      .rsp_if     (rsp_if),
      .bank_if    (bank_if),
      .init_done_o()
  );

endmodule
