// Requesters to bank pipelines: per-bank queues, oldest-first grant and the return arbiters.
module scn_bank_xbar
  import scn_pkg::*;
#(
    parameter  int unsigned NumReq = NumRequesters,
    localparam int unsigned SlotW  = $clog2(BankQueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    scn_bank_req_if.xbar  req_if [  NumReq],
    scn_bank_rsp_if.xbar  rsp_if [  NumReq],
    scn_bank_port_if.xbar bank_if[NumBanks],

    output logic init_done_o
);

  // REQUEST SIDE
  logic                        req_valid  [  NumReq];
  logic      [      BankW-1:0] req_bank   [  NumReq];
  bank_req_t                   req        [  NumReq];
  logic                        req_ready  [  NumReq];
  logic      [   NumBanks-1:0] space      [  NumReq];

  // Per bank, per requester
  logic                        push       [NumBanks] [NumReq];
  logic      [      SlotW-1:0] tail       [NumBanks] [NumReq];
  logic                        cand_valid [NumBanks] [NumReq];
  logic      [      SlotW-1:0] cand_slot  [NumBanks] [NumReq];
  bank_req_t                   cand_req   [NumBanks] [NumReq];
  logic      [RowsPerLine-1:0] cand_reads [NumBanks] [NumReq];
  logic      [RowsPerLine-1:0] cand_writes[NumBanks] [NumReq];
  logic                        issue      [NumBanks] [NumReq];
  logic                        core_retire[NumBanks];
  logic                        core_rewind[NumBanks];

  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    assign req_valid[r] = req_if[r].valid;
    assign req_bank[r] = req_if[r].bank;
    assign req[r] = req_if[r].req;
    assign req_if[r].ready = req_ready[r];

    for (genvar b = 0; b < NumBanks; b++) begin : g_queue
      scn_xbar_queue #(
          .Replay(r == int'(ReqCore))
      ) u_queue (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .push_i       (push[b][r]),
          .push_req_i   (req[r]),
          .space_o      (space[r][b]),
          .tail_o       (tail[b][r]),
          .cand_valid_o (cand_valid[b][r]),
          .cand_slot_o  (cand_slot[b][r]),
          .cand_req_o   (cand_req[b][r]),
          .cand_reads_o (cand_reads[b][r]),
          .cand_writes_o(cand_writes[b][r]),
          .issue_i      (issue[b][r]),
          .retire_i     (r == int'(ReqCore) && core_retire[b]),
          .rewind_i     (r == int'(ReqCore) && core_rewind[b])
      );
    end
  end

  // BANK SIDE
  logic                     bank_rsp_valid[NumBanks];
  logic                     rsp_valid     [  NumReq];
  logic                     rsp_ready     [  NumReq];
  bank_rsp_t                rsp_row       [  NumReq];
  bank_rsp_t                bank_rsp      [NumBanks];
  logic      [NumBanks-1:0] pop           [  NumReq];
  logic      [NumBanks-1:0] rsp_pop;
  logic      [NumBanks-1:0] bank_ready;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign bank_rsp_valid[b] = bank_if[b].rsp_valid;
    assign bank_ready[b] = bank_if[b].ready;
    assign bank_rsp[b] = bank_if[b].rsp;
    assign bank_if[b].rsp_pop = rsp_pop[b];

    scn_xbar_bank_arbiter #(
        .NumReq(NumReq)
    ) u_arbiter (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (push[b]),
        .tail_i           (tail[b]),
        .cand_valid_i     (cand_valid[b]),
        .cand_slot_i      (cand_slot[b]),
        .cand_req_i       (cand_req[b]),
        .cand_reads_i     (cand_reads[b]),
        .cand_writes_i    (cand_writes[b]),
        .issue_o          (issue[b]),
        .core_retire_o    (core_retire[b]),
        .core_rewind_o    (core_rewind[b]),
        .bank_ready_i     (bank_ready[b]),
        .nack_i           (bank_if[b].nack),
        .rsp_pop_i        (rsp_pop[b]),
        .grant_o          (bank_if[b].grant),
        .grant_requester_o(bank_if[b].grant_requester),
        .grant_req_o      (bank_if[b].grant_req),
        .scrub_request_i  (bank_if[b].scrub_request),
        .scrub_row_i      (bank_if[b].scrub_row),
        .scrub_grant_o    (bank_if[b].scrub_grant)
    );
  end

  // RETURN SIDE
  for (genvar r = 0; r < NumReq; r++) begin : g_return
    assign rsp_if[r].valid = rsp_valid[r];
    assign rsp_if[r].rsp = rsp_row[r];
    assign rsp_ready[r] = rsp_if[r].ready;

    scn_xbar_return #(
        .Requester(requester_e'(r))
    ) u_return (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rsp_valid_i(bank_rsp_valid),
        .rsp_i      (bank_rsp),
        .pop_o      (pop[r]),
        .valid_o    (rsp_valid[r]),
        .rsp_o      (rsp_row[r]),
        .ready_i    (rsp_ready[r])
    );
  end

  // STEERING
  scn_xbar_steer #(
      .NumReq(NumReq)
  ) u_steer (
      .req_valid_i (req_valid),
      .req_bank_i  (req_bank),
      .space_i     (space),
      .req_ready_o (req_ready),
      .push_o      (push),
      .pop_i       (pop),
      .rsp_pop_o   (rsp_pop),
      .bank_ready_i(bank_ready),
      .init_done_o (init_done_o)
  );

endmodule
