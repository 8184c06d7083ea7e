// Assertions on NI-out: handshakes, packet framing, slot and drain accounting, core op guards.
module scn_ni_out_checker
  import scn_pkg::*;
#(
    parameter int unsigned SourceCountW = 6,  // width of the source unit's row counts
    localparam int unsigned Guards = 4,
    localparam int unsigned GuardW = $clog2(Guards),
    localparam int unsigned GuardLsb = CoreTagW - 1 - GuardW,
    localparam int unsigned GenW = GuardLsb,
    localparam int unsigned Generations = 1 << GenW
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    out_valid,
    input logic                    out_ready,
    input flit_t                   out_flit,
    input logic                    bank_valid,
    input logic                    bank_ready,
    input logic        [BankW-1:0] bank,
    input bank_req_t               bank_req,
    input logic                    command_valid,
    input logic                    xfer_available,
    input logic                    xfer_released,
    input logic                    notify_valid,
    input logic                    notify_ready,
    input logic                    notify_done,
    input logic                    remote_valid,
    input logic                    remote_ready,
    input remote_req_t             remote_req,
    input logic                    rsp_valid,
    input remote_rsp_t             rsp,
    input logic                    err_valid,
    input err_report_t             err_report,

    // CORE REPLIES AND GENERATIONS
    input logic                   reply_valid,
    input logic [   CoreTagW-1:0] reply_tag,
    input logic                   core_reply_match,
    input logic [     Guards-1:0] core_busy,
    input logic [       GenW-1:0] core_gen        [Guards],
    input logic [Generations-1:0] core_timed_out  [Guards],
    input logic [     Guards-1:0] core_expired,
    input logic [           31:0] remote_timeout,

    // DRAM BURSTS
    input logic                ar_valid,
    input logic                ar_ready,
    input logic [  PaddrW-1:0] ar_addr,
    input logic [ AxiLenW-1:0] ar_len,
    input logic [ DmaTagW-1:0] ar_tag,
    input logic                r_valid,
    input logic [ DmaTagW-1:0] r_tag,
    input logic                r_last,
    input logic                aw_valid,
    input logic                aw_ready,
    input logic [  PaddrW-1:0] aw_addr,
    input logic [ AxiLenW-1:0] aw_len,
    input logic [ DmaTagW-1:0] aw_tag,
    input logic                w_valid,
    input logic                w_ready,
    input logic [AxiStrbW-1:0] w_strb,
    input logic                w_last,
    input logic                b_valid,
    input logic [ DmaTagW-1:0] b_tag,

    // UNLANDED SOURCE ROWS
    input logic [SourceCountW-1:0] source_open[2],
    input logic [SourceCountW-1:0] source_used
);

  localparam int unsigned CountW = $clog2(NumXferSlots + 1);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  logic unused_fields;
  assign unused_fields = ^{remote_req, rsp, err_report.addr, err_report.source, reply_tag};

  // REQUEST OUTPUT
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t sent_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        sent_head;
  logic        in_packet_q;

  assign sent_header = noc_header_t'(out_flit.data);
  assign sent_head   = out_valid && out_ready && out_flit.head && !out_flit.poison;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      in_packet_q <= !out_flit.tail;
    end
  end

  flit_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ));

  head_only_between_packets :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    out_valid |-> (out_flit.head == !in_packet_q));

  request_class_only :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_valid |-> out_flit.cls == ClassRequest);

  quiet_after_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen) !rst_ni |=> !out_valid && !bank_valid);

  // BANK READS
  bank_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    bank_valid && !bank_ready |=> bank_valid && $stable(
      bank
  ) && $stable(
      bank_req
  ));

  // Writes are the direct path's DRAM rows, and carry its rtag.
  bank_locked_op :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    bank_valid |-> (bank_req.op inside {BopRead, BopAckAdd, BopWrite}) && !bank_req.cached);

  bank_write_of_direct_path :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    bank_valid && (bank_req.op == BopWrite) |-> bank_req.rtag[ReqTagW-2] && bank_req.rtag[ReqTagW-3]
        && !bank_req.rtag[ReqTagW-1]);

  counter_add_row_zero :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    bank_valid && (bank_req.op == BopAckAdd) |-> !bank_req.row);

  // TRANSFER SLOTS
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(command_valid) - CountW'(xfer_released);
    end
  end

  command_has_slot :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    command_valid |-> held_q < CountW'(NumXferSlots));

  release_of_held_slot :
  assert property (@(posedge clk_i) disable iff (!checks_on) xfer_released |-> held_q != '0);

  available_while_free :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    xfer_available == (held_q < CountW'(NumXferSlots)));

  // DRAINS
  logic draining_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (notify_valid && notify_ready) begin
      draining_q <= 1'b1;
    end else if (notify_done) begin
      draining_q <= 1'b0;
    end
  end

  one_drain_at_a_time :
  assert property (@(posedge clk_i) disable iff (!checks_on) notify_ready |-> !draining_q);

  done_ends_a_drain :
  assert property (@(posedge clk_i) disable iff (!checks_on) notify_done |-> draining_q);

  // CORE REMOTE OPS
  logic [Guards-1:0] waiting_q;
  logic [GuardW-1:0] req_guard;
  logic [GuardW-1:0] rsp_guard;

  assign req_guard = remote_req.tag[GuardLsb+:GuardW];
  assign rsp_guard = rsp.tag[GuardLsb+:GuardW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      if (rsp_valid) begin
        waiting_q[rsp_guard] <= 1'b0;
      end
      if (remote_valid && remote_ready) begin
        waiting_q[req_guard] <= 1'b1;
      end
    end
  end

  guard_free_at_request :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    remote_valid && remote_ready |-> !waiting_q[req_guard]);

  completion_of_waiting_op :
  assert property (@(posedge clk_i) disable iff (!checks_on) rsp_valid |-> waiting_q[rsp_guard]);

  // CORE TAGS IN THE NETWORK
  // A core tag is in the network from its request's head to the first reply that carries it, however
  // late. A second request with that tag could take the first one's reply.
  localparam int unsigned TagIndexW = GuardW + GenW;

  logic [(1 << TagIndexW)-1:0] in_network_q;
  logic [       TagIndexW-1:0] sent_index;
  logic [       TagIndexW-1:0] reply_index;
  logic [          GuardW-1:0] reply_guard;
  logic [            GenW-1:0] reply_gen;
  logic                        core_head;

  assign core_head   = sent_head && sent_header.flags.core;
  assign sent_index  = sent_header.core_tag[TagIndexW-1:0];
  assign reply_index = reply_tag[TagIndexW-1:0];
  assign reply_guard = reply_tag[GuardLsb+:GuardW];
  assign reply_gen   = reply_tag[GenW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_network_q <= '0;
    end else begin
      if (reply_valid) begin
        in_network_q[reply_index] <= 1'b0;
      end
      if (core_head) begin
        in_network_q[sent_index] <= 1'b1;
      end
    end
  end

  core_tag_not_in_network :
  assert property (@(posedge clk_i) disable iff (!checks_on) core_head |-> !in_network_q[sent_index]);

  reply_never_matches_timed_out_generation :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    core_reply_match |-> !core_timed_out[reply_guard][reply_gen]);

  for (genvar index = 0; index < Guards; index++) begin : g_guard
    waiting_generation_not_timed_out :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      core_busy[index] |-> !core_timed_out[index][core_gen[index]]);
  end

  // CORE TIMEOUTS
  // A waiting op expires once it has waited the REMOTE_TIMEOUT of the cycle before, whatever the value
  // when it was taken, and never earlier.
  logic [      31:0] waited_q      [Guards];
  logic [      31:0] timeout_q;
  logic [Guards-1:0] was_expired_q;

  always_ff @(posedge clk_i) begin
    timeout_q     <= remote_timeout;
    was_expired_q <= core_expired;
    for (int index = 0; index < Guards; index++) begin
      if (!rst_ni || !core_busy[index]) begin
        waited_q[index] <= '0;
      end else if (waited_q[index] != '1) begin
        waited_q[index] <= waited_q[index] + 1'b1;
      end
    end
  end

  for (genvar index = 0; index < Guards; index++) begin : g_timeout
    expired_when_due :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      core_busy[index] && (timeout_q != '0) && (waited_q[index] >= timeout_q) |-> core_expired[index]);

    expired_only_when_due :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      core_expired[index] && !was_expired_q[index] |-> (timeout_q != '0) && (waited_q[index] >= timeout_q));
  end

  // ERRORS
  own_error_classes :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    err_valid |-> err_report.cls inside {ErrCommandRefused, ErrTimeout, ErrStaleReply, ErrLocalAccess,
        ErrReplyDropped, ErrRemoteAccess});

  // DRAM BURSTS
  localparam int unsigned BurstBytes = 512;
  localparam int unsigned BurstLsb = $clog2(BurstBytes);

  logic [NumDmaBursts-1:0] reading_q;
  logic [NumDmaBursts-1:0] writing_q;
  logic [     AxiLenW-1:0] beats_left_q;
  logic                    w_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading_q <= '0;
      writing_q <= '0;
    end else begin
      if (r_valid && r_last) begin
        reading_q[r_tag] <= 1'b0;
      end
      if (ar_valid && ar_ready) begin
        reading_q[ar_tag] <= 1'b1;
      end
      if (b_valid) begin
        writing_q[b_tag] <= 1'b0;
      end
      if (aw_valid && aw_ready) begin
        writing_q[aw_tag] <= 1'b1;
      end
    end
  end

  ar_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ) && $stable(
      ar_tag
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ) && $stable(
      aw_tag
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    w_valid && !w_ready |=> w_valid && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  read_tag_free :
  assert property (@(posedge clk_i) disable iff (!checks_on) ar_valid |-> !reading_q[ar_tag]);

  write_tag_free :
  assert property (@(posedge clk_i) disable iff (!checks_on) aw_valid |-> !writing_q[aw_tag]);

  // The memory side answers only bursts that are outstanding.
  read_data_of_outstanding_burst :
  assert property (@(posedge clk_i) disable iff (!checks_on) r_valid |-> reading_q[r_tag]);

  response_of_outstanding_burst :
  assert property (@(posedge clk_i) disable iff (!checks_on) b_valid |-> writing_q[b_tag]);

  read_burst_inside_block :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    ar_valid |-> !ar_addr[TileBit] && (ar_addr[RowOffsetW-1:0] == '0)
        && ((AxiLenW'(ar_addr[BurstLsb-1:RowOffsetW]) + ar_len) < AxiLenW'(BurstBytes / RowBytes)));

  write_burst_inside_block :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    aw_valid |-> !aw_addr[TileBit] && (aw_addr[RowOffsetW-1:0] == '0)
        && ((AxiLenW'(aw_addr[BurstLsb-1:RowOffsetW]) + aw_len) < AxiLenW'(BurstBytes / RowBytes)));

  // Write data follows its address, and WLAST closes exactly the beats the AW named.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_open_q <= 1'b0;
    end else if (aw_valid && aw_ready) begin
      w_open_q     <= 1'b1;
      beats_left_q <= aw_len;
    end else if (w_valid && w_ready) begin
      w_open_q     <= !w_last;
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  w_after_aw :
  assert property (@(posedge clk_i) disable iff (!checks_on) w_valid |-> w_open_q);

  w_last_count :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    w_valid && w_open_q |-> (w_last == (beats_left_q == '0)));

  no_aw_inside_burst :
  assert property (@(posedge clk_i) disable iff (!checks_on) aw_valid |-> !w_open_q);

  // UNLANDED SOURCE ROWS
  // A row read counts in its epoch from its issue to its answer, so the two counts never exceed the
  // row buffer entries held.
  a_source_open_within_buffer :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    (SourceCountW + 1)'(source_open[0]) + (SourceCountW + 1)'(source_open[1])
        <= (SourceCountW + 1)'(source_used));

  // COVER POINTS
  // Requests sent, by opcode and core flag
  c_sent_write :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      sent_head && (sent_header.opcode == OpWrite) && !sent_header.flags.core);
  c_sent_write_core :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      sent_head && (sent_header.opcode == OpWrite) && sent_header.flags.core);
  c_sent_read :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      sent_head && (sent_header.opcode == OpRead) && !sent_header.flags.core);
  c_sent_read_core :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      sent_head && (sent_header.opcode == OpRead) && sent_header.flags.core);

  // Core op taken while every generation of its guard waits for a late reply
  c_generations_exhausted :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      remote_valid && remote_ready && (core_timed_out[req_guard] == '1));

endmodule

bind scn_ni_out scn_ni_out_checker u_ni_out_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .out_valid       (request_out.valid),
    .out_ready       (request_out.ready),
    .out_flit        (request_out.flit),
    .bank_valid      (bank_req.valid),
    .bank_ready      (bank_req.ready),
    .bank            (bank_req.bank),
    .bank_req        (bank_req.req),
    .command_valid   (command.command_valid),
    .xfer_available  (command.xfer_available),
    .xfer_released   (command.xfer_released),
    .notify_valid    (command.notify_valid),
    .notify_ready    (command.notify_ready),
    .notify_done     (command.notify_done),
    .remote_valid    (remote.req_valid),
    .remote_ready    (remote.req_ready),
    .remote_req      (remote.req),
    .rsp_valid       (remote.rsp_valid),
    .rsp             (remote.rsp),
    .err_valid       (err.valid),
    .err_report      (err.report),
    .reply_valid     (core_reply.valid),
    .reply_tag       (core_reply.tag),
    .core_reply_match(u_core.reply_match),
    .core_busy       (u_core.busy_q),
    .core_gen        (u_core.gen_q),
    .core_timed_out  (u_core.timed_out_q),
    .core_expired    (u_core.expired_q),
    .remote_timeout  (config_i.remote_timeout),
    .ar_valid        (dma.ar_valid),
    .ar_ready        (dma.ar_ready),
    .ar_addr         (dma.ar_addr),
    .ar_len          (dma.ar_len),
    .ar_tag          (dma.ar_tag),
    .r_valid         (dma.r_valid),
    .r_tag           (dma.r_tag),
    .r_last          (dma.r_last),
    .aw_valid        (dma.aw_valid),
    .aw_ready        (dma.aw_ready),
    .aw_addr         (dma.aw_addr),
    .aw_len          (dma.aw_len),
    .aw_tag          (dma.aw_tag),
    .w_valid         (dma.w_valid),
    .w_ready         (dma.w_ready),
    .w_strb          (dma.w_strb),
    .w_last          (dma.w_last),
    .b_valid         (dma.b_valid),
    .b_tag           (dma.b_tag),
    .source_open     (u_source.u_unlanded.count_q),
    .source_used     (u_source.used_q)
);
