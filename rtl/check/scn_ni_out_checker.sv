// Assertions on NI-out: handshakes, packet framing, slot and drain accounting, core op guards.
module scn_ni_out_checker
  import scn_pkg::*;
(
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
    input err_report_t             err_report
);

  localparam int unsigned CountW = $clog2(NumXferSlots + 1);
  localparam int unsigned Guards = 4;
  localparam int unsigned GuardW = $clog2(Guards);
  localparam int unsigned GuardLsb = CoreTagW - 1 - GuardW;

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
  assign unused_fields = ^{remote_req, rsp, err_report.addr, err_report.source};

  // REQUEST OUTPUT
  logic in_packet_q;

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

  bank_locked_read :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    bank_valid |-> (bank_req.op == BopRead) && !bank_req.cached);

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

  // ERRORS
  own_error_classes :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    err_valid |-> err_report.cls inside {ErrCommandRefused, ErrTimeout, ErrStaleReply});

endmodule

bind scn_ni_out scn_ni_out_checker u_ni_out_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .out_valid     (request_out.valid),
    .out_ready     (request_out.ready),
    .out_flit      (request_out.flit),
    .bank_valid    (bank_req.valid),
    .bank_ready    (bank_req.ready),
    .bank          (bank_req.bank),
    .bank_req      (bank_req.req),
    .command_valid (command.command_valid),
    .xfer_available(command.xfer_available),
    .xfer_released (command.xfer_released),
    .notify_valid  (command.notify_valid),
    .notify_ready  (command.notify_ready),
    .notify_done   (command.notify_done),
    .remote_valid  (remote.req_valid),
    .remote_ready  (remote.req_ready),
    .remote_req    (remote.req),
    .rsp_valid     (remote.rsp_valid),
    .rsp           (remote.rsp),
    .err_valid     (err.valid),
    .err_report    (err.report)
);
