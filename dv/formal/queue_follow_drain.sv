// Formal wrapper of the queue follow-on entries: each bank's records reach NI-in in push order, none lost or duplicated, within a bound.
module queue_follow_drain
  import scn_pkg::*;
#(
    parameter bit Eager = 1'b0,  // NI-in takes every shown record at once
    parameter int unsigned Bound = QueueFollowDepth * NumBanks
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumBanks-1:0] claim_i,
    input logic [NumBanks-1:0] push_i,
    input logic [         1:0] sample_i      [NumBanks],
    input logic [NumBanks-1:0] release_i,
    input logic                reserve_i,
    input logic [   BankW-1:0] reserve_bank_i,
    input logic                ready_i,
    input logic [   BankW-1:0] watch_i,
    input logic                track_i
);

  localparam int unsigned CountW = $clog2(QueueFollowDepth + 1);
  localparam int unsigned WaitW = $clog2(Bound + 2);

  // Records differ only in a two-bit sample, and each names its own bank in the set bits.
  queue_follow_t record[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_record
    always_comb begin
      record[bank] = '0;
      record[bank].line_set = SetW'(bank);
      record[bank].value = WordW'(sample_i[bank]);
    end
  end

  logic          [NumBanks-1:0] grant;
  logic          [NumBanks-1:0] pending;
  logic                         reserve_ready;
  logic                         valid;
  queue_follow_t                shown;
  logic          [    WayW-1:0] query_way     [NumBanks];
  logic          [BankSetW-1:0] query_set     [NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_query
    assign query_way[bank] = '0;
    assign query_set[bank] = '0;
  end

  scn_queue_follow u_follow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_i        (claim_i),
      .grant_o        (grant),
      .push_i         (push_i),
      .record_i       (record),
      .release_i      (release_i),
      .query_way_i    (query_way),
      .query_set_i    (query_set),
      .pending_o      (pending),
      .reserve_i      (reserve_i),
      .reserve_bank_i (reserve_bank_i),
      .reserve_ready_o(reserve_ready),
      .valid_o        (valid),
      .record_o       (shown),
      .ready_i        (ready_i),
      .engine_busy_i  (1'b0),
      .engine_way_i   ('0),
      .engine_set_i   ('0)
  );

  // ENVIRONMENT
  // The first cycle is in reset and the watched bank never changes. A pipe pushes or gives back
  // only an entry it holds. NI-in stalls freely, or in the eager task takes every shown record.
  logic              started_q = 1'b0;
  logic [ BankW-1:0] watch_q;
  logic [CountW-1:0] held_q           [NumBanks];
  logic [ BankW-1:0] shown_bank;
  logic              taken;

  assign shown_bank = shown.line_set[BankW-1:0];
  assign taken = valid && ready_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
    if (!rst_ni) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        held_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        held_q[bank] <= held_q[bank] + CountW'(grant[bank])
            + CountW'(reserve_i && reserve_ready && (reserve_bank_i == BankW'(bank)))
            - CountW'(push_i[bank]) - CountW'(release_i[bank]);
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
    if (rst_ni) begin
      if (Eager) begin
        assume (!valid || ready_i);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        assume (!(push_i[bank] && release_i[bank]));
        assume (!(push_i[bank] || release_i[bank]) || (held_q[bank] != '0) || grant[bank]);
      end
    end
  end

  // REFERENCE
  // One record of the watched bank, chosen by track_i at its push, is followed with the count of
  // its bank's records ahead of it and the cycles it has waited.
  logic [NumBanks-1:0][CountW-1:0] used_q;
  logic                            tracking_q;
  logic [         1:0]             tracked_q;
  logic [  CountW-1:0]             ahead_q;
  logic [   WaitW-1:0]             wait_q;
  logic                            start;
  logic                            leaves;
  logic                            watched_taken;

  // Entry of the tracked record in its bank's FIFO
  localparam int unsigned IndexW = $clog2(QueueFollowDepth);
  logic [IndexW-1:0] held_at;

  assign held_at = IndexW'(({1'b0, u_follow.head_q[watch_q]} + (IndexW + 1)'(ahead_q)) % QueueFollowDepth);

  assign start = !tracking_q && push_i[watch_q] && track_i;
  assign watched_taken = taken && (shown_bank == watch_q);
  assign leaves = tracking_q && watched_taken && (ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      wait_q     <= '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        used_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        used_q[bank] <= used_q[bank] + CountW'(push_i[bank])
            - CountW'(taken && (shown_bank == BankW'(bank)));
      end
      if (leaves) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        ahead_q <= ahead_q - CountW'(watched_taken);
        wait_q  <= wait_q + 1'b1;
      end else if (start) begin
        tracking_q <= 1'b1;
        ahead_q    <= used_q[watch_q] - CountW'(watched_taken);
        wait_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_q <= sample_i[watch_q];
    end
  end

  // PROPERTIES
  // The order task is unbounded. The eager task's bound on the wait is checked on every trace of 32
  // cycles from reset.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (!push_i[watch_q] || (used_q[watch_q] < CountW'(QueueFollowDepth)) || watched_taken);
      assert (valid == (used_q != '0));
      if (valid) begin
        assert (used_q[shown_bank] != '0);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        assert (u_follow.used_q[bank] == used_q[bank]);
        assert (int'(u_follow.free_q[bank]) + int'(used_q[bank]) + int'(held_q[bank])
                == QueueFollowDepth);
        assert (int'(u_follow.tail_q[bank])
                == (int'(u_follow.head_q[bank]) + int'(used_q[bank])) % QueueFollowDepth);
        for (int entry = 0; entry < QueueFollowDepth; entry++) begin
          assert (u_follow.live_q[bank][entry] == (((entry + QueueFollowDepth
              - int'(u_follow.head_q[bank])) % QueueFollowDepth) < int'(used_q[bank])));
          if (u_follow.live_q[bank][entry]) begin
            assert (u_follow.store_q[bank][entry].line_set[BankW-1:0] == BankW'(bank));
          end
        end
      end
      if (u_follow.active_q) begin
        assert ((u_follow.held_q != '0) && ((u_follow.held_q & (u_follow.held_q - 1'b1)) == '0));
        assert ((u_follow.held_q & ~u_follow.nonempty) == '0);
      end
      if (tracking_q) begin
        assert (ahead_q < used_q[watch_q]);
        assert (u_follow.live_q[watch_q][held_at]);
        assert (u_follow.store_q[watch_q][held_at].value[1:0] == tracked_q);
        assert (u_follow.store_q[watch_q][held_at].line_set[BankW-1:0] == watch_q);
        if (Eager) begin
          assert (wait_q < WaitW'(Bound));
        end
      end
      if (leaves) begin
        assert (shown.value[1:0] == tracked_q);
      end
    end
  end

endmodule
