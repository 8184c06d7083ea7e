// Link of the tile: request and reply classes each way, input buffers and own-tile loopback.
module scn_noc_if
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,

    // LINK OUT
    output logic                  noc_out_valid,
    output logic                  noc_out_class,
    output logic                  noc_out_head,
    output logic                  noc_out_tail,
    output logic                  noc_out_poison,
    output logic [     FlitW-1:0] noc_out_data,
    input  logic [NumClasses-1:0] noc_out_credit,

    // LINK IN
    input  logic                  noc_in_valid,
    input  logic                  noc_in_class,
    input  logic                  noc_in_head,
    input  logic                  noc_in_tail,
    input  logic                  noc_in_poison,
    input  logic [     FlitW-1:0] noc_in_data,
    output logic [NumClasses-1:0] noc_in_credit,

    // TILE SIDE
    scn_flit_if.sink   request_out,
    scn_flit_if.sink   reply_out,
    scn_flit_if.source request_in,
    scn_flit_if.source reply_in
);

  localparam int unsigned LoopFlits = 2;
  localparam int unsigned MaxCredits = 31;
  localparam int unsigned CreditW = $clog2(MaxCredits + 1);
  localparam int unsigned BufferCountW = $clog2(NocBufferFlits + 1);
  localparam int unsigned LoopCountW = $clog2(LoopFlits + 1);

  // TILE PORTS BY CLASS
  logic  [  NumClasses-1:0] out_valid;
  flit_t                    out_flit        [NumClasses];
  logic  [  NumClasses-1:0] out_ready;
  logic  [  NumClasses-1:0] in_valid;
  flit_t                    in_flit         [NumClasses];
  logic  [  NumClasses-1:0] in_ready;

  // OUTPUT SIDE
  logic  [  NumClasses-1:0] loop_space;
  logic  [  NumClasses-1:0] loop_push;
  logic  [     CreditW-1:0] credits         [NumClasses];
  logic                     link_valid;
  flit_t                    link_flit;

  // INPUT SIDE
  flit_t                    noc_in_flit;
  logic  [  NumClasses-1:0] buffer_push;
  logic  [  NumClasses-1:0] buffer_valid;
  flit_t                    buffer_flit     [NumClasses];
  logic  [  NumClasses-1:0] buffer_pop;
  logic  [  NumClasses-1:0] buffer_full;
  logic  [  NumClasses-1:0] buffer_credit;
  logic  [BufferCountW-1:0] buffer_count    [NumClasses];
  logic  [BufferCountW-1:0] credits_owed    [NumClasses];
  logic  [  NumClasses-1:0] loop_valid;
  flit_t                    loop_flit       [NumClasses];
  logic  [  NumClasses-1:0] loop_pop;
  logic  [  NumClasses-1:0] loop_full;
  logic  [  LoopCountW-1:0] loop_count      [NumClasses];
  logic  [  NumClasses-1:0] merge_from_loop;

  assign out_valid[ClassRequest] = request_out.valid;
  assign out_flit[ClassRequest]  = request_out.flit;
  assign request_out.ready       = out_ready[ClassRequest];
  assign out_valid[ClassReply]   = reply_out.valid;
  assign out_flit[ClassReply]    = reply_out.flit;
  assign reply_out.ready         = out_ready[ClassReply];

  assign request_in.valid        = in_valid[ClassRequest];
  assign request_in.flit         = in_flit[ClassRequest];
  assign in_ready[ClassRequest]  = request_in.ready;
  assign reply_in.valid          = in_valid[ClassReply];
  assign reply_in.flit           = in_flit[ClassReply];
  assign in_ready[ClassReply]    = reply_in.ready;

  // OUTPUT SIDE
  scn_noc_out_arbiter #(
      .MaxCredits(MaxCredits)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   (tile_id_i),
      .open_i      (init_done_i),
      .src_valid_i (out_valid),
      .src_flit_i  (out_flit),
      .src_ready_o (out_ready),
      .loop_space_i(loop_space),
      .loop_push_o (loop_push),
      .credit_i    (noc_out_credit),
      .link_valid_o(link_valid),
      .link_flit_o (link_flit),
      .credits_o   (credits)
  );

  // Valid and credits are gated by the reset itself, so the link is closed from the first cycle of reset
  // and not one cycle later, when the flops behind them have seen it.
  assign noc_out_valid  = rst_ni && link_valid;
  assign noc_out_class  = link_flit.cls;
  assign noc_out_head   = link_flit.head;
  assign noc_out_tail   = link_flit.tail;
  assign noc_out_poison = link_flit.poison;
  assign noc_out_data   = link_flit.data;

  // INPUT SIDE
  assign noc_in_flit.cls    = noc_class_e'(noc_in_class);
  assign noc_in_flit.head   = noc_in_head;
  assign noc_in_flit.tail   = noc_in_tail;
  assign noc_in_flit.poison = noc_in_poison;
  assign noc_in_flit.data   = noc_in_data;

  assign noc_in_credit = rst_ni ? buffer_credit : '0;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    assign buffer_push[c] = noc_in_valid && (noc_in_class == c[0]);
    assign loop_space[c]  = !loop_full[c];

    scn_noc_in_buffer u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_done_i),
        .push_i     (buffer_push[c]),
        .flit_i     (noc_in_flit),
        .pop_i      (buffer_pop[c]),
        .valid_o    (buffer_valid[c]),
        .flit_o     (buffer_flit[c]),
        .full_o     (buffer_full[c]),
        .credit_o   (buffer_credit[c]),
        .count_o    (buffer_count[c]),
        .owed_o     (credits_owed[c])
    );

    scn_noc_fifo #(
        .Depth(LoopFlits)
    ) u_loop (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (loop_push[c]),
        .flit_i (out_flit[c]),
        .pop_i  (loop_pop[c]),
        .valid_o(loop_valid[c]),
        .flit_o (loop_flit[c]),
        .full_o (loop_full[c]),
        .count_o(loop_count[c])
    );

    scn_noc_in_merge #(
        .Class(noc_class_e'(c))
    ) u_merge (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .link_valid_i(buffer_valid[c]),
        .link_flit_i (buffer_flit[c]),
        .link_pop_o  (buffer_pop[c]),
        .loop_valid_i(loop_valid[c]),
        .loop_flit_i (loop_flit[c]),
        .loop_pop_o  (loop_pop[c]),
        .valid_o     (in_valid[c]),
        .flit_o      (in_flit[c]),
        .ready_i     (in_ready[c]),
        .from_loop_o (merge_from_loop[c])
    );
  end

endmodule
