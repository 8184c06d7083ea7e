// Formal wrapper of one crossbar queue: ops issue in push order, and a rewind issues again from the oldest op not retired.
module xbar_queue_order
  import scn_pkg::*;
#(
    parameter bit Replay = 1'b1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [1:0] sample_i,
    input logic       issue_i,
    input logic       retire_i,
    input logic       rewind_i,
    input logic       track_i
);

  localparam int unsigned SlotW = $clog2(BankQueueDepth);
  localparam int unsigned CountW = $clog2(BankQueueDepth + 1);
  localparam int unsigned ReqW = $bits(bank_req_t);
  localparam int unsigned Copies = (ReqW + 1) / 2;

  // The queue never looks into an op's payload, so a two-bit sample copied over every field tells
  // any two ops apart and keeps the solver's work small.
  logic      [2*Copies-1:0] spread;
  bank_req_t                push_req_i;

  assign spread     = {Copies{sample_i}};
  assign push_req_i = bank_req_t'(spread[ReqW-1:0]);

  logic                        space;
  logic      [      SlotW-1:0] tail;
  logic                        cand_valid;
  logic      [      SlotW-1:0] cand_slot;
  bank_req_t                   cand_req;
  logic      [RowsPerLine-1:0] cand_reads;
  logic      [RowsPerLine-1:0] cand_writes;

  scn_xbar_queue #(
      .Replay(Replay)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i),
      .push_req_i   (push_req_i),
      .space_o      (space),
      .tail_o       (tail),
      .cand_valid_o (cand_valid),
      .cand_slot_o  (cand_slot),
      .cand_req_o   (cand_req),
      .cand_reads_o (cand_reads),
      .cand_writes_o(cand_writes),
      .issue_i      (issue_i),
      .retire_i     (retire_i),
      .rewind_i     (rewind_i)
  );

  // ENVIRONMENT
  // The first cycle is in reset. The crossbar pushes only with space, issues only a candidate,
  // retires only issued ops and never issues or retires in a rewind cycle.
  logic started_q = 1'b0;
  logic [CountW-1:0] held_q;
  logic [CountW-1:0] issued_q;
  logic pop;

  assign pop = Replay ? retire_i : issue_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!push_i || space);
      assume (!issue_i || cand_valid);
      if (Replay) begin
        assume (!retire_i || (issued_q != '0));
        assume (!rewind_i || (!issue_i && !retire_i));
      end else begin
        assume (!retire_i && !rewind_i);
      end
    end
  end

  // REFERENCE
  // One op, chosen by track_i at its push, is followed until it leaves the queue.
  logic                   tracking_q;
  bank_req_t              tracked_q;
  logic      [CountW-1:0] ahead_q;
  logic                   start;

  assign start = !tracking_q && push_i && track_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q     <= '0;
      issued_q   <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + CountW'(push_i) - CountW'(pop);
      if (!Replay || rewind_i) begin
        issued_q <= '0;
      end else begin
        issued_q <= issued_q + CountW'(issue_i) - CountW'(retire_i);
      end
      if (tracking_q && pop && (ahead_q == '0)) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        ahead_q <= ahead_q - CountW'(pop);
      end else if (start) begin
        tracking_q <= 1'b1;
        ahead_q    <= held_q - CountW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_q <= push_req_i;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      assert (held_q <= CountW'(BankQueueDepth));
      assert (!space || (held_q < CountW'(BankQueueDepth)));
      assert (cand_valid == (held_q != issued_q));
      assert (!tracking_q || (ahead_q < held_q));
      if (tracking_q && issue_i && (issued_q == ahead_q)) begin
        assert (cand_req == tracked_q);
      end
    end
  end

endmodule
