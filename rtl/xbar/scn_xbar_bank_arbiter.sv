// Oldest-first grant of one bank's queue heads, with the slot rule, output FIFO credits and core replay.
module scn_xbar_bank_arbiter
  import scn_pkg::*;
#(
    parameter int unsigned NumReq = NumRequesters,
    localparam int unsigned SlotW = $clog2(BankQueueDepth),
    localparam int unsigned CreditW = $clog2(BankFifoDepth + 1),
    parameter int unsigned ScrubPatience = 64,  // counted cycles before a scrub request is urgent
    localparam int unsigned ScrubWaitW = $clog2(ScrubPatience + 1),
    localparam int unsigned KillW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // QUEUES OF THIS BANK
    input  logic                        push_i       [NumReq],
    input  logic      [      SlotW-1:0] tail_i       [NumReq],
    input  logic                        cand_valid_i [NumReq],
    input  logic      [      SlotW-1:0] cand_slot_i  [NumReq],
    input  bank_req_t                   cand_req_i   [NumReq],
    input  logic      [RowsPerLine-1:0] cand_reads_i [NumReq],
    input  logic      [RowsPerLine-1:0] cand_writes_i[NumReq],
    output logic                        issue_o      [NumReq],
    output logic                        core_retire_o,
    output logic                        core_rewind_o,

    // BANK PIPELINE
    input  logic       bank_ready_i,
    input  logic       nack_i,
    input  logic       rsp_pop_i,
    output logic       grant_o,
    output requester_e grant_requester_o,
    output bank_req_t  grant_req_o,

    // PATROL SCRUBBER
    input  logic scrub_request_i,
    input  logic scrub_row_i,
    output logic scrub_grant_o
);

  // STARVATION BOUND
  // Count only cycles with bank ready and a free credit. Let X be a queue head and S the
  // ops older than X when it became a head; later arrivals are younger, so S holds at most
  // K = (NumReq-1)*BankQueueDepth ops. A counted cycle grants X, grants an op of S (each
  // once, K cycles in all) or is wasted. In a wasted cycle the oldest head of S and X is
  // held by the slot rule, so the grant three cycles before wrote its half. The hold-off
  // keeps younger ops from being that grant while the same head is held, so a wasted cycle
  // is one of the first three, or one of the three after a grant from S, or a core nack's own
  // cycle or one of the three after it (a nack moves the core entries behind all others, at
  // most BankQueueDepth times for S). Without urgent scrub checks X waits at most
  // QueueBound = 3 + 4K + 4*BankQueueDepth = 4*NumReq*BankQueueDepth + 3 counted cycles.
  // An urgent check wastes at most seven: three waiting for its half, its own and three after.
  // Urgent checks are ScrubPatience counted cycles apart, so in T counted cycles there are at most
  // (T+3)/ScrubPatience + 1 of them, and T <= QueueBound + 7*((T+3)/ScrubPatience + 1) gives the
  // bound below (47 with four requesters, 38 with three). The bound checker asserts it.
  localparam int unsigned QueueBound = 4 * NumReq * BankQueueDepth + 3;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned StarveBound = (ScrubPatience * (QueueBound + 7) + 21) / (ScrubPatience - 7);
  /* verilator lint_on UNUSEDPARAM */

  // AGE MATRIX
  // head_older[r][q] (r < q) says the head of queue r entered before the head of queue q.
  logic head_older[NumReq][NumReq];
  logic older[NumReq][NumReq];
  logic nack_q;

  for (genvar r = 0; r < NumReq; r++) begin : g_age_row
    for (genvar q = 0; q < NumReq; q++) begin : g_age_column
      if (r < q) begin : g_pair
        // Bit [s][t]: entry s of queue r is older than entry t of queue q
        logic [BankQueueDepth-1:0][BankQueueDepth-1:0] pair_q;

        // Same-cycle pushes count the lower requester as older; a core nack moves
        // every core entry behind the others, so a replay is ordered when it retries.
        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            pair_q <= '0;
          end else begin
            for (int s = 0; s < BankQueueDepth; s++) begin
              for (int t = 0; t < BankQueueDepth; t++) begin
                if (r == int'(ReqCore) && nack_q) begin
                  pair_q[s][t] <= 1'b0;
                end else if (push_i[q] && tail_i[q] == SlotW'(t)) begin
                  pair_q[s][t] <= 1'b1;
                end else if (push_i[r] && tail_i[r] == SlotW'(s)) begin
                  pair_q[s][t] <= 1'b0;
                end
              end
            end
          end
        end

        assign head_older[r][q] = pair_q[cand_slot_i[r]][cand_slot_i[q]];
        assign older[r][q] = head_older[r][q];
      end else if (r > q) begin : g_mirror
        assign head_older[r][q] = 1'b0;
        assign older[r][q] = !head_older[q][r];
      end else begin : g_self
        assign head_older[r][q] = 1'b0;
        assign older[r][q] = 1'b0;
      end
    end
  end

  // CANDIDATES
  logic [CreditW-1:0] credit_q;
  logic credit_free_q;
  logic [RowsPerLine-1:0] writes_t1_q;  // halves written by the op in T1
  logic [RowsPerLine-1:0] writes_t2_q;  // by the op in T2
  logic [RowsPerLine-1:0] writes_d1_q;  // by the op in D1
  logic grantable;
  logic cand_ok[NumReq];
  logic slot_blocked[NumReq];
  logic held_off[NumReq];
  logic eligible[NumReq];
  logic win[NumReq];
  logic scrub_urgent;

  assign grantable = bank_ready_i && credit_free_q;

  // A core candidate waits out the cycle of a registered nack while its pointer rewinds.
  for (genvar r = 0; r < NumReq; r++) begin : g_cand
    assign cand_ok[r] = cand_valid_i[r] && !(r == int'(ReqCore) && nack_q);
    // The RAM takes a read address in T2 and a write in D3, three cycles after their grants.
    assign slot_blocked[r] = |(cand_reads_i[r] & writes_d1_q);
  end

  // Slot rule and its hold-off: a head may not write a half that an older head reads
  // while that head is blocked by the slot rule.
  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      held_off[r] = 1'b0;
      for (int q = 0; q < NumReq; q++) begin
        if (q != r && older[q][r] && cand_ok[q] && slot_blocked[q]
            && |(cand_writes_i[r] & cand_reads_i[q])) begin
          held_off[r] = 1'b1;
        end
      end
      eligible[r] = cand_ok[r] && !slot_blocked[r] && !held_off[r];
    end
  end

  // Oldest eligible head
  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      win[r] = eligible[r];
      for (int q = 0; q < NumReq; q++) begin
        if (q != r && eligible[q] && older[q][r]) begin
          win[r] = 1'b0;
        end
      end
      issue_o[r] = grantable && win[r] && !scrub_urgent;
    end
  end

  // GRANT
  always_comb begin
    grant_o = 1'b0;
    grant_requester_o = ReqCore;
    grant_req_o = '0;
    for (int r = 0; r < NumReq; r++) begin
      if (issue_o[r]) begin
        grant_o = 1'b1;
        grant_requester_o = requester_e'(r);
      end
      grant_req_o = grant_req_o | (issue_o[r] ? cand_req_i[r] : '0);
    end
  end

  // SCRUB SLOT
  // A scrub check takes a cycle in which no queue has a head, so it does not delay the queues.
  // Under traffic that never leaves the queues empty it would never get one, so a request that
  // has waited ScrubPatience counted cycles becomes urgent: the bank grants no queue op until the
  // check's half is clear of writes in flight, at most three cycles, and then grants the check.
  // Its row counts as written in D3, since it rewrites a row in which it corrected a word.
  logic                   any_head;
  logic [RowsPerLine-1:0] scrub_half;
  logic [ ScrubWaitW-1:0] scrub_wait_q;

  always_comb begin
    any_head = 1'b0;
    for (int r = 0; r < NumReq; r++) begin
      any_head = any_head || cand_valid_i[r];
    end
  end

  assign scrub_half = RowsPerLine'(1) << scrub_row_i;
  assign scrub_urgent = scrub_request_i && scrub_wait_q == ScrubWaitW'(ScrubPatience);
  assign scrub_grant_o = scrub_request_i && bank_ready_i && (!any_head || scrub_urgent)
      && !(|(scrub_half & writes_d1_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_wait_q <= '0;
    end else if (!scrub_request_i || scrub_grant_o) begin
      scrub_wait_q <= '0;
    end else if (grantable && !scrub_urgent) begin
      scrub_wait_q <= scrub_wait_q + ScrubWaitW'(1);
    end
  end

  // SLOT HISTORY
  logic [RowsPerLine-1:0] grant_writes;

  always_comb begin
    grant_writes = scrub_grant_o ? scrub_half : '0;
    for (int r = 0; r < NumReq; r++) begin
      grant_writes = grant_writes | (issue_o[r] ? cand_writes_i[r] : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_t1_q <= '0;
      writes_t2_q <= '0;
      writes_d1_q <= '0;
    end else begin
      writes_t1_q <= grant_writes;
      writes_t2_q <= writes_t1_q;
      writes_d1_q <= writes_t2_q;
    end
  end

  // CORE REPLAY
  // The pipe drops the core ops in T1 and X along with the nacked one, and all of
  // them give back their credit when the registered nack is seen.
  logic core_t1_q;  // live core op in T1
  logic core_t2_q;  // in T2
  logic core_d1_q;  // in D1, was in T2 when nack_q was sampled
  logic [KillW-1:0] killed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nack_q    <= 1'b0;
      core_t1_q  <= 1'b0;
      core_t2_q <= 1'b0;
      core_d1_q <= 1'b0;
    end else begin
      nack_q    <= nack_i;
      core_t1_q  <= issue_o[ReqCore];
      core_t2_q <= core_t1_q && !nack_q;
      core_d1_q <= core_t2_q && !nack_q;
    end
  end

  assign core_retire_o = core_d1_q && !nack_q;
  assign core_rewind_o = nack_q;
  assign killed = nack_q ? KillW'(core_d1_q) + KillW'(core_t2_q) + KillW'(core_t1_q) : '0;

  // CREDITS
  logic [CreditW-1:0] credit_next;

  assign credit_next = credit_q - CreditW'(grant_o) + CreditW'(rsp_pop_i) + CreditW'(killed);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(BankFifoDepth);
      credit_free_q <= 1'b1;
    end else begin
      credit_q <= credit_next;
      credit_free_q <= credit_next != '0;
    end
  end

endmodule
