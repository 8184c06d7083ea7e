// Network input: executes received requests, replies and queue follow-on work, and sends every reply.
module scn_ni_in
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input csr_config_t config_i,

    scn_flit_if.sink          request_in,
    scn_flit_if.sink          reply_in,
    scn_flit_if.source        reply_out,
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp,
    scn_art_lookup_if.client  art_lookup,
    scn_core_reply_if.ni_in   core_reply,
    scn_queue_follow_if.ni_in follow,
    scn_err_if.reporter       err,

    // INCARNATION TABLE, follow-on read port answered the next cycle
    output logic                    inc_read_o,
    output logic [       TileW-1:0] inc_read_tile_o,
    input  logic [IncarnationW-1:0] inc_read_data_i
);

  localparam int unsigned NumReports = 5;

  // REGION LOOKUP PORT
  // An RDATA's ack lookup holds its reply stage, so it goes first; heads take turns.
  logic              request_lookup;
  logic [PaddrW-1:0] request_lookup_addr;
  logic              request_grant;
  logic              reply_lookup;
  logic [PaddrW-1:0] reply_lookup_addr;
  logic              reply_grant;
  logic              ack_lookup;
  logic [PaddrW-1:0] ack_lookup_addr;
  logic              ack_grant;
  logic              lookup_turn_q;  // 1: the reply side wins a conflict

  assign ack_grant = ack_lookup;
  assign request_grant = !ack_lookup && request_lookup && (!reply_lookup || !lookup_turn_q);
  assign reply_grant = !ack_lookup && reply_lookup && !request_grant;

  always_comb begin
    if (ack_lookup) begin
      art_lookup.addr = ack_lookup_addr;
    end else if (reply_grant) begin
      art_lookup.addr = reply_lookup_addr;
    end else begin
      art_lookup.addr = request_lookup_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_turn_q <= 1'b1;
    end else if (!ack_lookup && request_lookup && reply_lookup) begin
      lookup_turn_q <= request_grant;
    end
  end

  // BANK PORT
  logic                           request_op_valid;
  logic      [         BankW-1:0] request_op_bank;
  bank_req_t                      request_op;
  logic                           request_op_taken;
  logic                           reply_op_valid;
  logic      [         BankW-1:0] reply_op_bank;
  bank_req_t                      reply_op;
  logic                           reply_op_taken;
  logic                           follow_op_valid;
  logic      [         BankW-1:0] follow_op_bank;
  bank_req_t                      follow_op;
  logic                           follow_op_taken;
  logic                           local_op_valid;  // request class or follow-on
  logic                           reply_overdue;
  logic                           port_take;
  logic                           port_pop;
  logic      [               1:0] port_count_q;
  logic      [         BankW-1:0] port_bank_q                                          [2];
  bank_req_t                      port_req_q                                           [2];
  logic      [         BankW-1:0] take_bank;
  bank_req_t                      take_req;

  // Two entries, so taking an op never waits on the crossbar's ready in the same cycle. Follow-on
  // ops go before requests, which may be waiting for the entries they free.
  // Request rows keep the slot so a streamed packet is never refused behind its own ack add. A
  // reply op still gets the slot after losing NiInReplyWaitMax slots, so replies always sink.
  logic      [NiInReplyWaitW-1:0] reply_wait_q;  // slots the offered reply op has lost

  assign port_take = port_count_q != 2'd2;
  assign local_op_valid = request_op_valid || follow_op_valid;
  assign reply_overdue = reply_wait_q == NiInReplyWaitW'(NiInReplyWaitMax);
  assign reply_op_taken = port_take && reply_op_valid && (!local_op_valid || reply_overdue);
  assign follow_op_taken = port_take && follow_op_valid && !reply_op_taken;
  assign request_op_taken = port_take && request_op_valid && !reply_op_taken && !follow_op_valid;

  always_comb begin
    if (reply_op_taken) begin
      take_bank = reply_op_bank;
      take_req  = reply_op;
    end else if (follow_op_taken) begin
      take_bank = follow_op_bank;
      take_req  = follow_op;
    end else begin
      take_bank = request_op_bank;
      take_req  = request_op;
    end
  end
  assign port_pop = bank_req.valid && bank_req.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_count_q <= '0;
      reply_wait_q <= '0;
    end else begin
      port_count_q <= port_count_q + 2'(reply_op_taken || follow_op_taken || request_op_taken)
          - 2'(port_pop);
      if (reply_op_taken) begin
        reply_wait_q <= '0;
      end else if (port_take && reply_op_valid) begin
        reply_wait_q <= reply_wait_q + NiInReplyWaitW'(1);
      end
    end
  end

  // The head entry stays on the port until the crossbar queue of its bank takes it.
  always_ff @(posedge clk_i) begin
    if (port_pop) begin
      port_bank_q[0] <= port_bank_q[1];
      port_req_q[0]  <= port_req_q[1];
    end
    if (reply_op_taken || follow_op_taken || request_op_taken) begin
      if (port_count_q == 2'(port_pop)) begin
        port_bank_q[0] <= take_bank;
        port_req_q[0]  <= take_req;
      end else begin
        port_bank_q[1] <= take_bank;
        port_req_q[1]  <= take_req;
      end
    end
  end

  assign bank_req.valid = port_count_q != '0;
  assign bank_req.bank  = port_bank_q[0];
  assign bank_req.req   = port_req_q[0];

  // A follow-on op stays pending at its descriptor line until the crossbar takes it from here.
  logic [1:0] port_follow;
  logic       follow_in_port;

  for (genvar entry = 0; entry < 2; entry++) begin : g_port_follow
    assign port_follow[entry] = (port_count_q > 2'(entry)) && port_req_q[entry].rtag[NiInReplyTagBit]
        && port_req_q[entry].rtag[NiInFollowTagBit];
  end

  assign follow_in_port = |port_follow;

  // Responses go back by the class bit of the return tag, then by the follow-on bit.
  logic request_rsp;
  logic reply_rsp;
  logic follow_rsp;

  assign bank_rsp.ready = 1'b1;
  assign request_rsp = bank_rsp.valid && !bank_rsp.rsp.rtag[NiInReplyTagBit];
  assign reply_rsp = bank_rsp.valid && bank_rsp.rsp.rtag[NiInReplyTagBit]
      && !bank_rsp.rsp.rtag[NiInFollowTagBit];
  assign follow_rsp = bank_rsp.valid && bank_rsp.rsp.rtag[NiInReplyTagBit]
      && bank_rsp.rsp.rtag[NiInFollowTagBit];

  // REPLY OUTPUT
  // Requests' replies and queue deliveries share the output a whole packet at a time.
  logic  request_out_valid;
  flit_t request_out_flit;
  logic  request_out_ready;
  logic  follow_out_valid;
  flit_t follow_out_flit;
  logic  follow_out_ready;
  logic  out_locked_q;
  logic  out_owner_q;  // 1: follow-on delivery holds the output
  logic  out_turn_q;  // 1: a delivery goes first when both wait
  logic  out_follow;

  always_comb begin
    if (out_locked_q) begin
      out_follow = out_owner_q;
    end else if (request_out_valid && follow_out_valid) begin
      out_follow = out_turn_q;
    end else begin
      out_follow = !request_out_valid;
    end
  end

  assign reply_out.valid = out_follow ? follow_out_valid : request_out_valid;
  assign reply_out.flit = out_follow ? follow_out_flit : request_out_flit;
  assign request_out_ready = reply_out.ready && !out_follow;
  assign follow_out_ready = reply_out.ready && out_follow;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_locked_q <= 1'b0;
      out_owner_q  <= 1'b0;
      out_turn_q   <= 1'b0;
    end else if (reply_out.valid) begin
      // A shown flit stays until taken, and a packet keeps the output to its tail.
      out_locked_q <= !(reply_out.ready && reply_out.flit.tail);
      out_owner_q  <= out_follow;
      if (!out_locked_q) begin
        out_turn_q <= !out_follow;
      end
    end
  end

  // QUEUE FOLLOW-ON
  scn_ni_in_follow u_follow (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .record_valid_i(follow.valid),
      .record_i      (follow.record),
      .record_ready_o(follow.ready),
      .busy_o        (follow.engine_busy),
      .busy_way_o    (follow.engine_way),
      .busy_set_o    (follow.engine_set),
      .op_valid_o    (follow_op_valid),
      .op_bank_o     (follow_op_bank),
      .op_req_o      (follow_op),
      .op_taken_i    (follow_op_taken),
      .op_held_i     (follow_in_port),
      .rsp_valid_i   (follow_rsp),
      .rsp_i         (bank_rsp.rsp),
      .out_valid_o   (follow_out_valid),
      .out_flit_o    (follow_out_flit),
      .out_ready_i   (follow_out_ready)
  );

  assign follow.reserve_bank = request_op_bank;

  // ERROR REPORTS
  logic        [NumReports-1:0] report_valid;
  err_report_t                  report       [NumReports];
  logic        [NumReports-1:0] report_ready;

  scn_ni_in_err #(
      .NumSources(NumReports)
  ) u_err (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (report_valid),
      .report_i(report),
      .ready_o (report_ready),
      .valid_o (err.valid),
      .report_o(err.report)
  );

  // UNLANDED WRITES
  logic [1:0] request_unlanded;
  logic [1:0] reply_unlanded;

  assign art_lookup.unlanded = request_unlanded | reply_unlanded;
  assign art_lookup.counter_drain = 1'b0;

  // REQUEST CLASS
  scn_ni_in_request u_request (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_id_i       (tile_id_i),
      .incarnation_i   (config_i.incarnation),
      .flit_valid_i    (request_in.valid),
      .flit_i          (request_in.flit),
      .flit_ready_o    (request_in.ready),
      .lookup_request_o(request_lookup),
      .lookup_addr_o   (request_lookup_addr),
      .lookup_grant_i  (request_grant),
      .lookup_result_i (art_lookup.result),
      .lookup_epoch_i  (art_lookup.epoch),
      .unlanded_o      (request_unlanded),
      .op_valid_o      (request_op_valid),
      .op_bank_o       (request_op_bank),
      .op_req_o        (request_op),
      .op_taken_i      (request_op_taken),
      .follow_reserve_o(follow.reserve),
      .follow_ready_i  (follow.reserve_ready),
      .inc_read_o      (inc_read_o),
      .inc_read_tile_o (inc_read_tile_o),
      .inc_read_data_i (inc_read_data_i),
      .rsp_valid_i     (request_rsp),
      .rsp_i           (bank_rsp.rsp),
      .reply_valid_o   (request_out_valid),
      .reply_flit_o    (request_out_flit),
      .reply_ready_i   (request_out_ready),
      .head_err_valid_o(report_valid[0]),
      .head_err_o      (report[0]),
      .head_err_ready_i(report_ready[0]),
      .job_err_valid_o (report_valid[1]),
      .job_err_o       (report[1]),
      .job_err_ready_i (report_ready[1])
  );

  // REPLY CLASS
  scn_ni_in_reply u_reply (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tile_id_i           (tile_id_i),
      .incarnation_i       (config_i.incarnation),
      .flit_valid_i        (reply_in.valid),
      .flit_i              (reply_in.flit),
      .flit_ready_o        (reply_in.ready),
      .lookup_request_o    (reply_lookup),
      .lookup_addr_o       (reply_lookup_addr),
      .lookup_grant_i      (reply_grant),
      .ack_lookup_request_o(ack_lookup),
      .ack_lookup_addr_o   (ack_lookup_addr),
      .ack_lookup_grant_i  (ack_grant),
      .lookup_result_i     (art_lookup.result),
      .lookup_epoch_i      (art_lookup.epoch),
      .unlanded_o          (reply_unlanded),
      .op_valid_o          (reply_op_valid),
      .op_bank_o           (reply_op_bank),
      .op_req_o            (reply_op),
      .op_taken_i          (reply_op_taken),
      .rsp_valid_i         (reply_rsp),
      .rsp_i               (bank_rsp.rsp),
      .core_valid_o        (core_reply.valid),
      .core_error_o        (core_reply.error),
      .core_tag_o          (core_reply.tag),
      .core_data_o         (core_reply.data),
      .head_err_valid_o    (report_valid[2]),
      .head_err_o          (report[2]),
      .head_err_ready_i    (report_ready[2]),
      .land_err_valid_o    (report_valid[3]),
      .land_err_o          (report[3]),
      .land_err_ready_i    (report_ready[3]),
      .add_err_valid_o     (report_valid[4]),
      .add_err_o           (report[4]),
      .add_err_ready_i     (report_ready[4])
  );

  logic unused;
  assign unused = ^{config_i.remote_timeout, config_i.memory_tile};

endmodule
