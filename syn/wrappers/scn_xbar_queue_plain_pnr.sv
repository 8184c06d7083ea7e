// Per-bank queue of the requesters without replay, a layout top.
module scn_xbar_queue_plain_pnr
  import scn_pkg::*;
#(
    localparam int unsigned SlotW = $clog2(BankQueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // PUSH
    input  logic                  push_i,
    input  bank_req_t             push_req_i,
    output logic                  space_o,
    output logic      [SlotW-1:0] tail_o,

    // CANDIDATE
    output logic                        cand_valid_o,
    output logic      [      SlotW-1:0] cand_slot_o,
    output bank_req_t                   cand_req_o,
    output logic      [RowsPerLine-1:0] cand_reads_o,
    output logic      [RowsPerLine-1:0] cand_writes_o,
    input  logic                        issue_i
);

  scn_xbar_queue #(
      .Replay(1'b0)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i),
      .push_req_i   (push_req_i),
      .space_o      (space_o),
      .tail_o       (tail_o),
      .cand_valid_o (cand_valid_o),
      .cand_slot_o  (cand_slot_o),
      .cand_req_o   (cand_req_o),
      .cand_reads_o (cand_reads_o),
      .cand_writes_o(cand_writes_o),
      .issue_i      (issue_i),
      .retire_i     (1'b0),
      .rewind_i     (1'b0)
  );

endmodule
