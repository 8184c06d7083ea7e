// Formal wrapper of one bank's grant with its queues: every queue head and scrub request is granted within its bound.
module xbar_progress
  import scn_pkg::*;
#(
    parameter int unsigned NumReq = 2,
    parameter int unsigned ScrubPatience = 16,
    parameter bit Scrub = 1'b1  // scrub requests from a free input, else none
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NumReq-1:0]      push_i,
    input logic [NumReq-1:0][2:0] push_op_i,
    input logic [NumReq-1:0]      push_row_i,
    input logic                   bank_ready_i,
    input logic                   nack_i,
    input logic                   rsp_pop_i,
    input logic                   scrub_request_i,
    input logic                   scrub_row_i
);

  localparam int unsigned SlotW = $clog2(BankQueueDepth);
  localparam int unsigned QueueBound = 4 * NumReq * BankQueueDepth + 3;
  localparam int unsigned StarveBound = Scrub ? (ScrubPatience * (QueueBound + 7) + 21) / (ScrubPatience - 7)
      : QueueBound;
  localparam int unsigned ScrubBound = ScrubPatience + 3;
  localparam int unsigned WaitW = $clog2(StarveBound + 2);
  localparam int unsigned ScrubWaitW = $clog2(ScrubBound + 2);
  localparam int unsigned OutstandingW = $clog2(BankFifoDepth + 1) + 1;

  // QUEUES
  // The grant looks only at an op's kind and row, so every other field of the payload is zero.
  logic                        push        [NumReq];
  bank_req_t                   push_req    [NumReq];
  logic                        space       [NumReq];
  logic      [      SlotW-1:0] tail        [NumReq];
  logic                        cand_valid  [NumReq];
  logic      [      SlotW-1:0] cand_slot   [NumReq];
  bank_req_t                   cand_req    [NumReq];
  logic      [RowsPerLine-1:0] cand_reads  [NumReq];
  logic      [RowsPerLine-1:0] cand_writes [NumReq];
  logic                        issue       [NumReq];
  logic                        core_retire;
  logic                        core_rewind;

  for (genvar r = 0; r < NumReq; r++) begin : g_queue
    always_comb begin
      push_req[r]     = '0;
      push_req[r].op  = bank_op_e'(push_op_i[r]);
      push_req[r].row = push_row_i[r];
    end

    assign push[r] = push_i[r] && space[r];

    scn_xbar_queue #(
        .Replay(r == int'(ReqCore))
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (push[r]),
        .push_req_i   (push_req[r]),
        .space_o      (space[r]),
        .tail_o       (tail[r]),
        .cand_valid_o (cand_valid[r]),
        .cand_slot_o  (cand_slot[r]),
        .cand_req_o   (cand_req[r]),
        .cand_reads_o (cand_reads[r]),
        .cand_writes_o(cand_writes[r]),
        .issue_i      (issue[r]),
        .retire_i     (r == int'(ReqCore) && core_retire),
        .rewind_i     (r == int'(ReqCore) && core_rewind)
    );
  end

  logic       grant;
  requester_e grant_requester;
  bank_req_t  grant_req;
  logic       scrub_grant;

  scn_xbar_bank_arbiter #(
      .NumReq       (NumReq),
      .ScrubPatience(ScrubPatience)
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
      .core_retire_o    (core_retire),
      .core_rewind_o    (core_rewind),
      .bank_ready_i     (bank_ready_i),
      .nack_i           (nack_i),
      .rsp_pop_i        (rsp_pop_i),
      .grant_o          (grant),
      .grant_requester_o(grant_requester),
      .grant_req_o      (grant_req),
      .scrub_request_i  (scrub_request_i),
      .scrub_row_i      (scrub_row_i),
      .scrub_grant_o    (scrub_grant)
  );

  // ENVIRONMENT
  // The first cycle is in reset. A bank stays ready once its walk is done, nacks only a live core op
  // in T2, and pops only a row that has reached its output FIFO in D1. A nack drops the core ops in
  // T2, T1 and X.
  logic started_q = 1'b0;
  logic ready_q;
  logic nack_q;
  logic core_x;
  logic t1_live_q;
  logic t1_core_q;
  logic t2_live_q;
  logic t2_core_q;
  logic d1_live_q;
  logic [1:0] killed_q;
  logic [OutstandingW-1:0] rows_q;  // rows in the output FIFO
  logic [OutstandingW-1:0] outstanding_q;  // granted, not dropped and not popped

  assign core_x = grant && grant_requester == ReqCore;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      nack_q        <= 1'b0;
      t1_live_q     <= 1'b0;
      t1_core_q     <= 1'b0;
      t2_live_q     <= 1'b0;
      t2_core_q     <= 1'b0;
      d1_live_q     <= 1'b0;
      killed_q      <= '0;
      rows_q        <= '0;
      outstanding_q <= '0;
    end else begin
      ready_q <= bank_ready_i;
      nack_q <= nack_i;
      t1_live_q <= grant && !(nack_i && core_x);
      t1_core_q <= core_x;
      t2_live_q <= t1_live_q && !(nack_i && t1_core_q);
      t2_core_q <= t1_core_q;
      d1_live_q <= t2_live_q && !nack_i;
      killed_q <= nack_i ? 2'(t2_live_q) + 2'(t1_live_q && t1_core_q) + 2'(core_x) : '0;
      rows_q <= rows_q + OutstandingW'(d1_live_q) - OutstandingW'(rsp_pop_i);
      outstanding_q <= outstanding_q + OutstandingW'(grant) - OutstandingW'(rsp_pop_i)
          - OutstandingW'(killed_q);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!ready_q || bank_ready_i);
      assume (!nack_i || (t2_live_q && t2_core_q));
      assume (!rsp_pop_i || (rows_q != '0) || d1_live_q);
      assume (Scrub || !scrub_request_i);
    end
  end

  // WAITS
  // Cycles with bank ready and a free credit, as the bound checker counts them.
  logic grantable;

  assign grantable = bank_ready_i && outstanding_q != OutstandingW'(BankFifoDepth);

  logic [WaitW-1:0] wait_base[NumReq];

  for (genvar r = 0; r < NumReq; r++) begin : g_wait
    logic             cand_ok;
    logic [WaitW-1:0] wait_q;
    logic [SlotW-1:0] slot_q;
    logic             waiting_q;

    assign cand_ok = cand_valid[r] && !(r == int'(ReqCore) && nack_q);
    assign wait_base[r] = (waiting_q && cand_ok && cand_slot[r] == slot_q) ? wait_q : '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wait_q    <= '0;
        slot_q    <= '0;
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= cand_ok && !issue[r];
        slot_q    <= cand_slot[r];
        wait_q    <= wait_base[r] + WaitW'(cand_ok && !issue[r] && grantable);
      end
    end
  end

  logic [ScrubWaitW-1:0] scrub_waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_waited_q <= '0;
    end else if (!scrub_request_i || scrub_grant) begin
      scrub_waited_q <= '0;
    end else if (grantable && scrub_waited_q <= ScrubWaitW'(ScrubBound)) begin
      scrub_waited_q <= scrub_waited_q + ScrubWaitW'(1);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      for (int r = 0; r < NumReq; r++) begin
        assert (wait_base[r] <= WaitW'(StarveBound));
      end
      assert (scrub_waited_q <= ScrubWaitW'(ScrubBound));
    end
  end

endmodule
