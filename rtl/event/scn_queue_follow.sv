// Queue follow-on entries: one small FIFO per bank, claimed before issue and drained into NI-in.
module scn_queue_follow
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tag pipes, T2
    input  logic          [NumBanks-1:0] claim_i,
    output logic          [NumBanks-1:0] grant_o,
    input  logic          [NumBanks-1:0] push_i,
    input  queue_follow_t                record_i   [NumBanks],
    input  logic          [NumBanks-1:0] release_i,
    input  logic          [    WayW-1:0] query_way_i[NumBanks],
    input  logic          [BankSetW-1:0] query_set_i[NumBanks],
    output logic          [NumBanks-1:0] pending_o,

    // NI-in reservations
    input  logic             reserve_i,
    input  logic [BankW-1:0] reserve_bank_i,
    output logic             reserve_ready_o,

    // Drain
    output logic          valid_o,
    output queue_follow_t record_o,
    input  logic          ready_i,

    // Record held by NI-in
    input logic            engine_busy_i,
    input logic [WayW-1:0] engine_way_i,
    input logic [SetW-1:0] engine_set_i
);

  localparam int unsigned Depth = QueueFollowDepth;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Each bank counts its entries not yet claimed or reserved, so its pipe and NI-in can never
  // take more than the FIFO holds. NI-in goes first because its request already waits in C.
  logic          [  CountW-1:0] free_q      [NumBanks];
  logic          [  CountW-1:0] used_q      [NumBanks];
  logic          [  IndexW-1:0] head_q      [NumBanks];
  logic          [  IndexW-1:0] tail_q      [NumBanks];
  logic          [   Depth-1:0] live_q      [NumBanks];  // entry holds a record
  queue_follow_t                store_q     [NumBanks]                          [Depth];
  logic          [NumBanks-1:0] reserve_hit;
  logic          [NumBanks-1:0] nonempty;
  logic          [NumBanks-1:0] pick;
  logic          [NumBanks-1:0] pop;

  assign reserve_ready_o = (free_q[reserve_bank_i] != '0);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign reserve_hit[bank] = reserve_i && reserve_ready_o && (reserve_bank_i == BankW'(bank));
    assign grant_o[bank] = claim_i[bank] && (free_q[bank] > CountW'(reserve_hit[bank]));
    assign nonempty[bank] = (used_q[bank] != '0);
    assign pop[bank] = pick[bank] && ready_i;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        free_q[bank] <= CountW'(Depth);
        used_q[bank] <= '0;
        head_q[bank] <= '0;
        tail_q[bank] <= '0;
        live_q[bank] <= '0;
      end else begin
        live_q[bank] <= (live_q[bank] | (Depth'(push_i[bank]) << tail_q[bank]))
            & ~(Depth'(pop[bank]) << head_q[bank]);
        free_q[bank] <= free_q[bank] - CountW'(reserve_hit[bank]) - CountW'(grant_o[bank])
            + CountW'(release_i[bank]) + CountW'(pop[bank]);
        used_q[bank] <= used_q[bank] + CountW'(push_i[bank]) - CountW'(pop[bank]);
        if (push_i[bank]) begin
          tail_q[bank] <= (tail_q[bank] == IndexW'(Depth - 1)) ? '0 : tail_q[bank] + IndexW'(1);
        end
        if (pop[bank]) begin
          head_q[bank] <= (head_q[bank] == IndexW'(Depth - 1)) ? '0 : head_q[bank] + IndexW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i[bank]) begin
        store_q[bank][tail_q[bank]] <= record_i[bank];
      end
    end
  end

  // PENDING RECORDS
  // A line may leave QUEUE only once no record of it waits here or in NI-in, so a late body write or
  // delivery read never meets what the line holds next. A pipe asks in T2 for its own line.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_pending
    logic [ SetW-1:0] query_line;
    logic [Depth-1:0] held;
    logic             engine_hit;

    assign query_line = {query_set_i[bank], BankW'(bank)};

    for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
      assign held[entry] = live_q[bank][entry] && (store_q[bank][entry].way == query_way_i[bank])
          && (store_q[bank][entry].line_set == query_line);
    end

    assign engine_hit = engine_busy_i && (engine_way_i == query_way_i[bank])
        && (engine_set_i == query_line);
    assign pending_o[bank] = |held || engine_hit;
  end

  // DRAIN
  // The pick holds while NI-in is busy, so a shown record never changes under it.
  logic                active_q;
  logic [NumBanks-1:0] held_q;
  logic [NumBanks-1:0] rotate;

  scn_event_arbiter #(
      .Width(NumBanks)
  ) u_drain_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(nonempty),
      .enable_i (!active_q),
      .grant_o  (rotate)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      held_q   <= '0;
    end else if (!active_q) begin
      active_q <= (rotate != '0) && !ready_i;
      held_q   <= rotate;
    end else if (ready_i) begin
      active_q <= 1'b0;
    end
  end

  assign pick = active_q ? held_q : rotate;
  assign valid_o = (pick != '0);

  always_comb begin
    record_o = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (pick[bank]) begin
        record_o = store_q[bank][head_q[bank]];
      end
    end
  end

endmodule
