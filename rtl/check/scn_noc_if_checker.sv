// Assertions on the link: credits both ways, whole packets per class, loopback merge, reset.
module scn_noc_if_checker
  import scn_pkg::*;
#(
    parameter  int unsigned MaxCredits   = 31,
    parameter  int unsigned LoopFlits    = 2,
    parameter  int unsigned CreditW      = $clog2(MaxCredits + 1),
    localparam int unsigned BufferCountW = $clog2(NocBufferFlits + 1),
    localparam int unsigned LoopCountW   = $clog2(LoopFlits + 1),
    localparam int unsigned HeldW        = CreditW + 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic  [       TileW-1:0] tile_id_i,
    input logic                     init_done_i,
    input logic                     noc_out_valid,
    input logic                     noc_out_class,
    input logic                     noc_out_head,
    input logic                     noc_out_tail,
    input logic  [       TileW-1:0] noc_out_dest,
    input logic  [  NumClasses-1:0] noc_out_credit,
    input logic                     noc_in_valid,
    input logic                     noc_in_class,
    input logic                     noc_in_head,
    input logic                     noc_in_tail,
    input logic  [  NumClasses-1:0] noc_in_credit,
    input logic  [  NumClasses-1:0] out_valid,
    input flit_t                    out_flit       [NumClasses],
    input logic  [  NumClasses-1:0] out_ready,
    input logic  [  NumClasses-1:0] in_valid,
    input flit_t                    in_flit        [NumClasses],
    input logic  [  NumClasses-1:0] in_ready,
    input logic  [     CreditW-1:0] credits        [NumClasses],
    input logic  [  NumClasses-1:0] loop_push,
    input logic  [  NumClasses-1:0] loop_full,
    input logic  [  LoopCountW-1:0] loop_count     [NumClasses],
    input logic  [  NumClasses-1:0] buffer_push,
    input logic  [  NumClasses-1:0] buffer_full,
    input logic  [BufferCountW-1:0] buffer_count   [NumClasses],
    input logic  [BufferCountW-1:0] credits_owed   [NumClasses],
    input logic  [  NumClasses-1:0] merge_from_loop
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

  // NETWORK VIEW
  // Credits as the network counts them, and packet state per class on each stream.
  logic [     HeldW-1:0] out_held_q                                                    [NumClasses];
  logic [     HeldW-1:0] in_held_q                                                     [NumClasses];
  logic [NumClasses-1:0] link_out_open_q;
  logic [NumClasses-1:0] link_in_open_q;
  logic [NumClasses-1:0] source_open_q;
  logic [NumClasses-1:0] sink_open_q;
  logic [NumClasses-1:0] sink_loop_q;
  logic [NumClasses-1:0] link_in_broken_q;  // link input broke its framing since reset
  logic [NumClasses-1:0] link_out_sent;
  logic [NumClasses-1:0] link_in_taken;
  logic [NumClasses-1:0] out_fire;
  logic [NumClasses-1:0] in_fire;

  for (genvar c = 0; c < NumClasses; c++) begin : g_view
    flit_t source_flit;
    flit_t sink_flit;
    flit_t source_flit_q;
    flit_t sink_flit_q;
    logic  source_waiting_q;
    logic  sink_waiting_q;

    assign source_flit = out_flit[c];
    assign sink_flit   = in_flit[c];

    // Offers not taken last cycle, compared by hand as Verilator's $stable misjudges struct elements.
    always_ff @(posedge clk_i) begin
      source_flit_q    <= source_flit;
      sink_flit_q      <= sink_flit;
      source_waiting_q <= rst_ni && out_valid[c] && !out_ready[c];
      sink_waiting_q   <= rst_ni && in_valid[c] && !in_ready[c];
    end
    assign link_out_sent[c] = noc_out_valid && (noc_out_class == c[0]);
    assign link_in_taken[c] = noc_in_valid && (noc_in_class == c[0]);
    assign out_fire[c] = out_valid[c] && out_ready[c];
    assign in_fire[c] = in_valid[c] && in_ready[c];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_held_q[c]       <= '0;
        in_held_q[c]        <= '0;
        link_out_open_q[c]  <= 1'b0;
        link_in_open_q[c]   <= 1'b0;
        source_open_q[c]    <= 1'b0;
        sink_open_q[c]      <= 1'b0;
        sink_loop_q[c]      <= 1'b0;
        link_in_broken_q[c] <= 1'b0;
      end else begin
        out_held_q[c] <= out_held_q[c] + HeldW'(noc_out_credit[c]) - HeldW'(link_out_sent[c]);
        in_held_q[c]  <= in_held_q[c] + HeldW'(noc_in_credit[c]) - HeldW'(link_in_taken[c]);
        if (link_out_sent[c]) begin
          link_out_open_q[c] <= !noc_out_tail;
        end
        if (link_in_taken[c]) begin
          link_in_open_q[c] <= !noc_in_tail;
          if (noc_in_head == link_in_open_q[c]) begin
            link_in_broken_q[c] <= 1'b1;
          end
        end
        if (out_fire[c]) begin
          source_open_q[c] <= !out_flit[c].tail;
        end
        if (in_fire[c]) begin
          sink_open_q[c] <= !in_flit[c].tail;
          sink_loop_q[c] <= merge_from_loop[c];
        end
      end
    end

    // COVER POINTS
    c_poison_head :
    cover property (in_fire[c] && in_flit[c].poison && in_flit[c].head);
    c_poison_middle :
    cover property (in_fire[c] && in_flit[c].poison && !in_flit[c].head && !in_flit[c].tail);
    c_poison_tail :
    cover property (in_fire[c] && in_flit[c].poison && !in_flit[c].head && in_flit[c].tail);

    // LINK OUT
    a_out_with_credit :
    assert property (link_out_sent[c] |-> out_held_q[c] != '0)
    else $error("noc_if: class %0d flit sent without a credit", c);

    a_out_credit_bound :
    assert property (out_held_q[c] <= HeldW'(MaxCredits))
    else $error("noc_if: network returned more than %0d class %0d credits", MaxCredits, c);

    a_out_credit_count :
    assert property (out_held_q[c] == HeldW'(credits[c]) + HeldW'(link_out_sent[c]))
    else $error("noc_if: class %0d credit count differs from the network's", c);

    a_out_whole_packets :
    assert property (link_out_sent[c] |-> noc_out_head == !link_out_open_q[c])
    else $error("noc_if: class %0d packets interleaved on the link", c);

    // LINK IN
    a_in_with_credit :
    assert property (link_in_taken[c] |-> in_held_q[c] != '0)
    else $error("noc_if: class %0d flit received without a credit", c);

    a_in_credit_bound :
    assert property (HeldW'(buffer_count[c]) + HeldW'(credits_owed[c]) + HeldW'(noc_in_credit[c])
        + in_held_q[c] == HeldW'(NocBufferFlits))
    else $error("noc_if: class %0d credits and buffered flits do not add up to the buffer", c);

    a_in_no_overflow :
    assert property (buffer_push[c] |-> !buffer_full[c])
    else $error("noc_if: class %0d input buffer overflow", c);

    a_credit_after_init :
    assert property (noc_in_credit[c] |-> $past(init_done_i))
    else $error("noc_if: class %0d credit returned before init was done", c);

    // TILE OUTPUTS
    a_source_stable :
    assert property (source_waiting_q |-> out_valid[c] && source_flit == source_flit_q)
    else $error("noc_if: class %0d tile output changed before it was taken", c);

    a_source_class :
    assert property (out_valid[c] |-> out_flit[c].cls == noc_class_e'(c))
    else $error("noc_if: class %0d tile output carries another class", c);

    a_source_whole_packets :
    assert property (out_fire[c] |-> out_flit[c].head == !source_open_q[c])
    else $error("noc_if: class %0d tile output packets interleaved", c);

    a_closed_before_init :
    assert property (!init_done_i |-> !out_ready[c])
    else $error("noc_if: class %0d output taken before init was done", c);

    a_loop_space :
    assert property (loop_push[c] |-> !loop_full[c] && loop_count[c] < LoopCountW'(LoopFlits))
    else $error("noc_if: class %0d loopback overflow", c);

    // A looped packet never waits for link credits or for the other class.
    a_loop_head_taken :
    assert property (init_done_i && out_valid[c] && out_flit[c].head
        && out_flit[c].data[TileW-1:0] == tile_id_i && !loop_full[c] |-> out_ready[c])
    else $error("noc_if: class %0d looped head held back", c);

    // TILE INPUTS
    a_sink_stable :
    assert property (sink_waiting_q |-> in_valid[c] && sink_flit == sink_flit_q)
    else $error("noc_if: class %0d tile input changed before it was taken", c);

    a_sink_class :
    assert property (in_valid[c] |-> in_flit[c].cls == noc_class_e'(c))
    else $error("noc_if: class %0d tile input carries another class", c);

    // Broken framing on the link is legal input, drained by NI-in, so whole packets are checked only
    // while the link has kept them.
    a_sink_whole_packets :
    assert property (in_fire[c] && !link_in_broken_q[c] |-> in_flit[c].head == !sink_open_q[c])
    else $error("noc_if: class %0d packets interleaved on the tile input", c);

    a_merge_at_boundary :
    assert property (in_fire[c] && sink_open_q[c] |-> merge_from_loop[c] == sink_loop_q[c])
    else $error("noc_if: class %0d merge switched inside a packet", c);
  end

  // ROUTE
  a_no_packet_to_self :
  assert property (noc_out_valid && noc_out_head |-> noc_out_dest != tile_id_i)
  else $error("noc_if: packet to the own tile sent on the link");

endmodule

bind scn_noc_if scn_noc_if_checker #(
    .MaxCredits(MaxCredits),
    .LoopFlits (LoopFlits)
) u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tile_id_i      (tile_id_i),
    .init_done_i    (init_done_i),
    .noc_out_valid  (noc_out_valid),
    .noc_out_class  (noc_out_class),
    .noc_out_head   (noc_out_head),
    .noc_out_tail   (noc_out_tail),
    .noc_out_dest   (noc_out_data[TileW-1:0]),
    .noc_out_credit (noc_out_credit),
    .noc_in_valid   (noc_in_valid),
    .noc_in_class   (noc_in_class),
    .noc_in_head    (noc_in_head),
    .noc_in_tail    (noc_in_tail),
    .noc_in_credit  (noc_in_credit),
    .out_valid      (out_valid),
    .out_flit       (out_flit),
    .out_ready      (out_ready),
    .in_valid       (in_valid),
    .in_flit        (in_flit),
    .in_ready       (in_ready),
    .credits        (credits),
    .loop_push      (loop_push),
    .loop_full      (loop_full),
    .loop_count     (loop_count),
    .buffer_push    (buffer_push),
    .buffer_full    (buffer_full),
    .buffer_count   (buffer_count),
    .credits_owed   (credits_owed),
    .merge_from_loop(merge_from_loop)
);
