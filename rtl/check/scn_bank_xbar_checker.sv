// Assertions on the crossbar ports: request and return handshakes and FIFO pops.
module scn_bank_xbar_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumReq = NumRequesters
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid     [  NumReq],
    input logic                     req_ready     [  NumReq],
    input logic      [   BankW-1:0] req_bank      [  NumReq],
    input logic                     rsp_valid     [  NumReq],
    input logic                     rsp_ready     [  NumReq],
    input bank_rsp_t                rsp_row       [  NumReq],
    input logic      [NumBanks-1:0] pop           [  NumReq],
    input logic      [NumBanks-1:0] rsp_pop,
    input logic                     bank_rsp_valid[NumBanks],
    input bank_rsp_t                bank_rsp      [NumBanks]
);

  // Checks start at the first reset, as state is random before it. The flag's initial value
  // is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  // REQUESTERS
  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    logic                  request_waiting_q;
    logic      [BankW-1:0] bank_q;
    logic                  return_waiting_q;
    bank_rsp_t             row_q;

    // A reset edge cuts a waiting handshake, so the flags clear with it even in a reset of one cycle.
    always_ff @(posedge clk_i) begin
      request_waiting_q <= rst_ni && req_valid[r] && !req_ready[r];
      bank_q <= req_bank[r];
      return_waiting_q <= rst_ni && rsp_valid[r] && !rsp_ready[r];
      row_q <= rsp_row[r];
    end

    // Ready depends on the bank only, so a waiting request keeps valid and bank; its contents
    // may change until the handshake (a new region entry, another reorder slot).
    a_request_held :
    assert property (request_waiting_q |-> req_valid[r] && req_bank[r] == bank_q);

    a_return_held :
    assert property (return_waiting_q |-> rsp_valid[r] && rsp_row[r] == row_q);

    a_one_return :
    assert property ($onehot0(pop[r]));

    a_return_handshake :
    assert property (pop[r] != '0 |-> rsp_valid[r] && rsp_ready[r]);

    a_return_popped :
    assert property (rsp_valid[r] && rsp_ready[r] |-> pop[r] != '0);

    a_return_requester :
    assert property (rsp_valid[r] |-> rsp_row[r].requester == requester_e'(r));
  end

  // BANK FIFOS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumReq-1:0] popped_by;

    always_comb begin
      for (int r = 0; r < NumReq; r++) begin
        popped_by[r] = pop[r][b];
      end
    end

    a_pop_single :
    assert property ($onehot0(popped_by));

    a_pop_valid :
    assert property (rsp_pop[b] |-> bank_rsp_valid[b]);

    a_rsp_requester :
    assert property (bank_rsp_valid[b] |-> int'(bank_rsp[b].requester) < int'(NumReq));
  end

endmodule

bind scn_bank_xbar scn_bank_xbar_checker #(
    .NumReq(NumReq)
) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .req_bank      (req_bank),
    .rsp_valid     (rsp_valid),
    .rsp_ready     (rsp_ready),
    .rsp_row       (rsp_row),
    .pop           (pop),
    .rsp_pop       (rsp_pop),
    .bank_rsp_valid(bank_rsp_valid),
    .bank_rsp      (bank_rsp)
);
