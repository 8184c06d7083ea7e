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
  logic                   request_lookup;
  logic      [PaddrW-1:0] request_lookup_addr;
  logic                   request_grant;
  logic                   reply_lookup;
  logic      [PaddrW-1:0] reply_lookup_addr;
  logic                   reply_grant;
  logic                   ack_lookup;
  logic      [PaddrW-1:0] ack_lookup_addr;
  logic                   ack_grant;

  // BANK PORT
  logic                   request_op_valid;
  logic      [ BankW-1:0] request_op_bank;
  bank_req_t              request_op;
  logic                   request_op_taken;
  logic                   reply_op_valid;
  logic      [ BankW-1:0] reply_op_bank;
  bank_req_t              reply_op;
  logic                   reply_op_taken;
  logic                   follow_op_valid;
  logic      [ BankW-1:0] follow_op_bank;
  bank_req_t              follow_op;
  logic                   follow_op_taken;
  logic                   follow_in_port;
  logic                   request_rsp;
  logic                   reply_rsp;
  logic                   follow_rsp;

  // REPLY OUTPUT
  logic                   request_out_valid;
  flit_t                  request_out_flit;
  logic                   request_out_ready;
  logic                   follow_out_valid;
  flit_t                  follow_out_flit;
  logic                   follow_out_ready;

  // UNLANDED WRITES
  logic      [       1:0] request_unlanded;
  logic      [       1:0] reply_unlanded;

  // NI-in never drains a counter line
  assign art_lookup.counter_drain = 1'b0;

  // SHARED PORTS
  scn_ni_in_arbiter u_arbiter (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .request_lookup_i     (request_lookup),
      .request_lookup_addr_i(request_lookup_addr),
      .request_grant_o      (request_grant),
      .reply_lookup_i       (reply_lookup),
      .reply_lookup_addr_i  (reply_lookup_addr),
      .reply_grant_o        (reply_grant),
      .ack_lookup_i         (ack_lookup),
      .ack_lookup_addr_i    (ack_lookup_addr),
      .ack_grant_o          (ack_grant),
      .lookup_addr_o        (art_lookup.addr),
      .request_unlanded_i   (request_unlanded),
      .reply_unlanded_i     (reply_unlanded),
      .lookup_unlanded_o    (art_lookup.unlanded),
      .request_op_valid_i   (request_op_valid),
      .request_op_bank_i    (request_op_bank),
      .request_op_i         (request_op),
      .request_op_taken_o   (request_op_taken),
      .reply_op_valid_i     (reply_op_valid),
      .reply_op_bank_i      (reply_op_bank),
      .reply_op_i           (reply_op),
      .reply_op_taken_o     (reply_op_taken),
      .follow_op_valid_i    (follow_op_valid),
      .follow_op_bank_i     (follow_op_bank),
      .follow_op_i          (follow_op),
      .follow_op_taken_o    (follow_op_taken),
      .follow_in_port_o     (follow_in_port),
      .bank_valid_o         (bank_req.valid),
      .bank_ready_i         (bank_req.ready),
      .bank_o               (bank_req.bank),
      .bank_req_o           (bank_req.req),
      .bank_rsp_valid_i     (bank_rsp.valid),
      .bank_rsp_tag_i       (bank_rsp.rsp.rtag),
      .bank_rsp_ready_o     (bank_rsp.ready),
      .request_rsp_o        (request_rsp),
      .reply_rsp_o          (reply_rsp),
      .follow_rsp_o         (follow_rsp),
      .request_out_valid_i  (request_out_valid),
      .request_out_flit_i   (request_out_flit),
      .request_out_ready_o  (request_out_ready),
      .follow_out_valid_i   (follow_out_valid),
      .follow_out_flit_i    (follow_out_flit),
      .follow_out_ready_o   (follow_out_ready),
      .out_valid_o          (reply_out.valid),
      .out_flit_o           (reply_out.flit),
      .out_ready_i          (reply_out.ready)
  );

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
