// Assertions on the memory tile's link: credits both ways, whole packets per class, buffers, reset.
module scn_home_link_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter  int unsigned MaxCredits   = 31,
    parameter  int unsigned CreditW      = $clog2(MaxCredits + 1),
    localparam int unsigned BufferCountW = $clog2(NocBufferFlits + 1),
    localparam int unsigned HeldW        = CreditW + 1,
    localparam int unsigned Senders      = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input logic                     noc_out_valid,
    input logic  [  HomeClassW-1:0] noc_out_class,
    input logic                     noc_out_head,
    input logic                     noc_out_tail,
    input logic  [ HomeClasses-1:0] noc_out_credit,
    input logic                     noc_in_valid,
    input logic  [  HomeClassW-1:0] noc_in_class,
    input logic  [ HomeClasses-1:0] noc_in_credit,
    input logic  [     CreditW-1:0] credit_q      [HomeClasses],
    input logic  [     Senders-1:0] send_valid,
    input flit_t                    send_flit     [    Senders],
    input logic  [     Senders-1:0] send_ready,
    input logic  [ HomeClasses-1:0] buffer_valid,
    input flit_t                    buffer_flit   [HomeClasses],
    input logic  [ HomeClasses-1:0] buffer_ready,
    input logic  [ HomeClasses-1:0] buffer_push,
    input logic  [ HomeClasses-1:0] buffer_full,
    input logic  [BufferCountW-1:0] buffer_count  [HomeClasses],
    input logic  [BufferCountW-1:0] credits_owed  [HomeClasses]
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

  // CLOSED IN RESET
  // Checked without the reset disable, from the first cycle of reset.
  always_comb begin
    if (armed_q && !rst_ni) begin
      a_reset_out_closed :
      assert (!noc_out_valid)
      else $error("home_link: flit sent in reset");
      a_reset_in_closed :
      assert (noc_in_credit == '0)
      else $error("home_link: credit returned in reset");
    end
  end

  // NETWORK VIEW
  logic [      HeldW-1:0] out_held_q    [HomeClasses];
  logic [      HeldW-1:0] in_held_q     [HomeClasses];
  logic [HomeClasses-1:0] out_open_q;
  logic [HomeClasses-1:0] link_out_sent;
  logic [HomeClasses-1:0] link_in_taken;

  for (genvar c = 0; c < HomeClasses; c++) begin : g_class
    assign link_out_sent[c] = noc_out_valid && (noc_out_class == HomeClassW'(c));
    assign link_in_taken[c] = noc_in_valid && (noc_in_class == HomeClassW'(c));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_held_q[c] <= '0;
        in_held_q[c]  <= '0;
        out_open_q[c] <= 1'b0;
      end else begin
        out_held_q[c] <= out_held_q[c] + HeldW'(noc_out_credit[c]) - HeldW'(link_out_sent[c]);
        in_held_q[c]  <= in_held_q[c] + HeldW'(noc_in_credit[c]) - HeldW'(link_in_taken[c]);
        if (link_out_sent[c]) begin
          out_open_q[c] <= !noc_out_tail;
        end
      end
    end

    // LINK OUT
    a_out_with_credit :
    assert property (link_out_sent[c] |-> out_held_q[c] != '0)
    else $error("home_link: class %0d flit sent without a credit", c);

    a_out_credit_bound :
    assert property (out_held_q[c] <= HeldW'(MaxCredits))
    else $error("home_link: network returned more than %0d class %0d credits", MaxCredits, c);

    a_out_whole_packets :
    assert property (link_out_sent[c] |-> noc_out_head == !out_open_q[c])
    else $error("home_link: class %0d packets interleaved on the link", c);

    // LINK IN
    a_in_with_credit :
    assert property (link_in_taken[c] |-> in_held_q[c] != '0)
    else $error("home_link: class %0d flit received without a credit", c);

    a_in_credit_bound :
    assert property (HeldW'(buffer_count[c]) + HeldW'(credits_owed[c]) + HeldW'(noc_in_credit[c])
        + in_held_q[c] == HeldW'(NocBufferFlits))
    else $error("home_link: class %0d credits and buffered flits do not add up to the buffer", c);

    a_in_no_overflow :
    assert property (buffer_push[c] |-> !buffer_full[c])
    else $error("home_link: class %0d input buffer overflow", c);

    a_credit_after_init :
    assert property (noc_in_credit[c] |-> $past(init_done_i))
    else $error("home_link: class %0d credit returned before init was done", c);

    // HOME INPUTS
    flit_t sink_flit_q;
    logic  sink_waiting_q;

    always_ff @(posedge clk_i) begin
      sink_flit_q    <= buffer_flit[c];
      sink_waiting_q <= rst_ni && buffer_valid[c] && init_done_i && !buffer_ready[c];
    end

    a_sink_stable :
    assert property (sink_waiting_q |-> buffer_valid[c] && buffer_flit[c] == sink_flit_q)
    else $error("home_link: class %0d input changed before it was taken", c);
  end

  // The design's counts match the network's; request credits are never spent.
  a_request_credits :
  assert property (HeldW'(credit_q[HomeClassRequest]) == out_held_q[HomeClassRequest])
  else $error("home_link: request credit count differs from the network's");

  a_reply_credits :
  assert property (HeldW'(credit_q[HomeClassReply]) + HeldW'(link_out_sent[HomeClassReply])
      == out_held_q[HomeClassReply])
  else $error("home_link: reply credit count differs from the network's");

  a_probe_credits :
  assert property (HeldW'(credit_q[HomeClassProbe]) + HeldW'(link_out_sent[HomeClassProbe])
      == out_held_q[HomeClassProbe])
  else $error("home_link: probe credit count differs from the network's");

  a_out_class :
  assert property (noc_out_valid |-> noc_out_class inside {HomeClassReply, HomeClassProbe})
  else $error("home_link: flit sent in a class the memory tile never sends");

  // HOME OUTPUTS
  logic [Senders-1:0] source_open_q;

  for (genvar s = 0; s < Senders; s++) begin : g_sender
    flit_t source_flit_q;
    logic  source_waiting_q;
    logic  fire;

    assign fire = send_valid[s] && send_ready[s];

    always_ff @(posedge clk_i) begin
      source_flit_q    <= send_flit[s];
      source_waiting_q <= rst_ni && send_valid[s] && !send_ready[s];
      if (!rst_ni) begin
        source_open_q[s] <= 1'b0;
      end else if (fire) begin
        source_open_q[s] <= !send_flit[s].tail;
      end
    end

    a_source_stable :
    assert property (source_waiting_q |-> send_valid[s] && send_flit[s] == source_flit_q)
    else $error("home_link: sender %0d changed its flit before it was taken", s);

    a_source_whole_packets :
    assert property (fire |-> send_flit[s].head == !source_open_q[s])
    else $error("home_link: sender %0d packets interleaved", s);

    a_closed_before_init :
    assert property (!init_done_i |-> !send_ready[s])
    else $error("home_link: sender %0d taken before init was done", s);
  end

  a_one_grant :
  assert property ($onehot0(send_ready))
  else $error("home_link: both senders granted in one cycle");

  // COVER POINTS
  c_interleave :
  cover property (link_out_sent[HomeClassReply] ##1 link_out_sent[HomeClassProbe]
      ##1 link_out_sent[HomeClassReply]);
  c_bad_class :
  cover property (noc_in_valid && (noc_in_class == 2'd3));
  c_buffer_full :
  cover property (buffer_full[HomeClassRequest]);

endmodule

bind scn_home_link scn_home_link_checker #(
    .MaxCredits(MaxCredits)
) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done_i),
    .noc_out_valid (noc_out_valid),
    .noc_out_class (noc_out_class),
    .noc_out_head  (noc_out_head),
    .noc_out_tail  (noc_out_tail),
    .noc_out_credit(noc_out_credit),
    .noc_in_valid  (noc_in_valid),
    .noc_in_class  (noc_in_class),
    .noc_in_credit (noc_in_credit),
    .credit_q      (credit_q),
    .send_valid    (send_valid),
    .send_flit     (send_flit),
    .send_ready    (send_ready),
    .buffer_valid  (buffer_valid),
    .buffer_flit   (buffer_flit),
    .buffer_ready  (buffer_ready),
    .buffer_push   (buffer_push),
    .buffer_full   (buffer_full),
    .buffer_count  (buffer_count),
    .credits_owed  (credits_owed)
);
