// One bank arbiter of the crossbar with its per-requester candidates as packed flat ports, a layout top.
module scn_xbar_arbiter_pnr
  import scn_pkg::*;
#(
    parameter  bit          Spm    = 1'(`SCN_PNR_SPM),
    localparam int unsigned NumReq = Spm ? NumSpmRequesters : NumRequesters,
    localparam int unsigned SlotW  = $clog2(BankQueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // QUEUE HEADS
    input  logic      [NumReq-1:0]                  push_i,
    input  logic      [NumReq-1:0][      SlotW-1:0] tail_i,
    input  logic      [NumReq-1:0]                  cand_valid_i,
    input  logic      [NumReq-1:0][      SlotW-1:0] cand_slot_i,
    input  bank_req_t [NumReq-1:0]                  cand_req_i,
    input  logic      [NumReq-1:0][RowsPerLine-1:0] cand_reads_i,
    input  logic      [NumReq-1:0][RowsPerLine-1:0] cand_writes_i,
    output logic      [NumReq-1:0]                  issue_o,
    output logic                                    core_retire_o,
    output logic                                    core_rewind_o,

    // BANK
    input  logic       bank_ready_i,
    input  logic       nack_i,
    input  logic       rsp_pop_i,
    output logic       grant_o,
    output requester_e grant_requester_o,
    output bank_req_t  grant_req_o,
    input  logic       scrub_request_i,
    input  logic       scrub_row_i,
    output logic       scrub_grant_o
);

  logic                        push       [NumReq];
  logic      [      SlotW-1:0] tail       [NumReq];
  logic                        cand_valid [NumReq];
  logic      [      SlotW-1:0] cand_slot  [NumReq];
  bank_req_t                   cand_req   [NumReq];
  logic      [RowsPerLine-1:0] cand_reads [NumReq];
  logic      [RowsPerLine-1:0] cand_writes[NumReq];
  logic                        issue      [NumReq];

  for (genvar r = 0; r < NumReq; r++) begin : g_requester
    assign push[r]        = push_i[r];
    assign tail[r]        = tail_i[r];
    assign cand_valid[r]  = cand_valid_i[r];
    assign cand_slot[r]   = cand_slot_i[r];
    assign cand_req[r]    = cand_req_i[r];
    assign cand_reads[r]  = cand_reads_i[r];
    assign cand_writes[r] = cand_writes_i[r];
    assign issue_o[r]     = issue[r];
  end

  scn_xbar_bank_arbiter #(
      .NumReq(NumReq)
  ) u_arbiter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push),
      .tail_i           (tail),
      .cand_valid_i     (cand_valid),
      .cand_slot_i      (cand_slot),
      .cand_req_i       (cand_req),
      .cand_reads_i     (cand_reads),
      .cand_writes_i    (cand_writes),
      .issue_o          (issue),
      .core_retire_o    (core_retire_o),
      .core_rewind_o    (core_rewind_o),
      .bank_ready_i     (bank_ready_i),
      .nack_i           (nack_i),
      .rsp_pop_i        (rsp_pop_i),
      .grant_o          (grant_o),
      .grant_requester_o(grant_requester_o),
      .grant_req_o      (grant_req_o),
      .scrub_request_i  (scrub_request_i),
      .scrub_row_i      (scrub_row_i),
      .scrub_grant_o    (scrub_grant_o)
  );

endmodule
