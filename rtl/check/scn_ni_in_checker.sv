// Assertions on the network input ports: handshakes, reply framing and reset.
module scn_ni_in_checker
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    request_ready,
    input logic                    reply_ready,
    input logic                    out_valid,
    input logic                    out_ready,
    input flit_t                   out_flit,
    input logic                    bank_valid,
    input logic                    bank_ready,
    input logic        [BankW-1:0] bank,
    input bank_req_t               bank_req,
    input logic                    rsp_ready,
    input logic                    slot_free,
    input logic                    reply_op_valid,
    input logic                    reply_op_taken,
    input logic                    err_valid,
    // Class and requester are checked, address and tile are the log's
    /* verilator lint_off UNUSEDSIGNAL */
    input err_report_t             err_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    core_valid,
    input logic                    inc_read,
    input logic                    follow_reserve,
    input logic                    follow_reserve_ready,

    // Cover points only, which read the header's opcode and flags
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  request_valid,
    input flit_t request_flit,
    input logic  reply_valid,
    input flit_t reply_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // UNLANDED ACCESSES
    input logic       job_done,
    input logic [1:0] job_done_index,
    input logic       job_issue,
    input logic [1:0] job_issue_index,
    input logic [3:0] job_used,
    input logic [4:0] job_count       [4],
    input logic       land_done,
    input logic [1:0] land_done_index,
    input logic       land_issue,
    input logic [1:0] land_issue_index,
    input logic [3:0] land_used,
    input logic [4:0] land_count      [4],
    input logic       add_answer,
    input logic [2:0] add_answer_index,
    input logic [7:0] add_busy,
    input logic [7:0] add_failed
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

  // RESET
  a_closed_in_reset :
  assert property (@(posedge clk_i) disable iff (!armed_q)
      !rst_ni |-> !request_ready && !reply_ready);

  a_quiet_after_reset :
  assert property (@(posedge clk_i) disable iff (!armed_q)
      !rst_ni |=> !out_valid && !bank_valid && !err_valid && !core_valid);

  // HANDSHAKES
  a_reply_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_flit));

  a_bank_held :
  assert property (bank_valid && !bank_ready |=> bank_valid && $stable(bank) && $stable(bank_req));

  a_responses_sink :
  assert property (rsp_ready);

  // REPLY FRAMING
  logic out_in_packet_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_in_packet_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_in_packet_q <= !out_flit.tail;
    end
  end

  a_reply_class :
  assert property (out_valid |-> out_flit.cls == ClassReply);

  a_reply_head_first :
  assert property (out_valid |-> out_flit.head == !out_in_packet_q);

  // REPLY STARVATION BOUND
  localparam logic [NiInReplyWaitW:0] LostMax = (NiInReplyWaitW + 1)'(NiInReplyWaitMax);

  logic [NiInReplyWaitW:0] reply_lost_q;  // slots lost in a row by an offered reply op

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reply_lost_q <= '0;
    end else if (reply_op_taken) begin
      reply_lost_q <= '0;
    end else if (slot_free && reply_op_valid && reply_lost_q <= LostMax) begin
      reply_lost_q <= reply_lost_q + 1'b1;
    end
  end

  a_reply_bound :
  assert property (reply_lost_q <= LostMax);

  a_reply_overdue_taken :
  assert property (slot_free && reply_op_valid && reply_lost_q == LostMax |-> reply_op_taken);

  a_reply_taken_offered :
  assert property (reply_op_taken |-> reply_op_valid && slot_free);

  // OPS AND REPORTS
  a_locked_ops :
  assert property (bank_valid |-> !bank_req.cached
      && (bank_req.op inside {BopRead, BopWrite, BopAckAdd}));

  a_add_row :
  assert property (bank_valid && bank_req.op == BopAckAdd |-> !bank_req.row);

  a_report_class :
  assert property (err_valid |-> err_report.cls inside {ErrRemoteAccess, ErrReplyDropped,
      ErrStaleReply, ErrPoison, ErrMalformed});

  a_report_source :
  assert property (err_valid |-> err_report.source[ErrScrubBit-1-:2] == ReqNiIn);

  // QUEUE STAMPS
  // Every queue write issues with a table read behind it, made when it took its follow-on entry. The
  // read comes before the write enters the two-entry bank port, so three reads can wait for their
  // writes: one write held at its entry and two in the port.
  localparam int unsigned StampReadsMax = 3;
  localparam int unsigned StampReadsW = $clog2(StampReadsMax + 1);

  logic                   queue_issue;
  logic [StampReadsW-1:0] stamp_reads_q;  // table reads whose writes have not issued

  assign queue_issue = bank_valid && bank_ready && !bank_req.rtag[NiInReplyTagBit]
      && bank_req.rtag[NiInQueueTagBit];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_reads_q <= '0;
    end else begin
      stamp_reads_q <= stamp_reads_q + StampReadsW'(inc_read) - StampReadsW'(queue_issue);
    end
  end

  a_stamp_read :
  assert property (inc_read |-> follow_reserve && follow_reserve_ready);

  a_stamp_before_issue :
  assert property (queue_issue |-> stamp_reads_q != '0);

  a_stamp_reads_bound :
  assert property (inc_read && !queue_issue |-> stamp_reads_q != StampReadsW'(StampReadsMax));

  // COVER POINTS
  // Packets received and replies sent, by opcode and core flag, at the head flit
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t request_header;
  noc_header_t reply_header;
  noc_header_t sent_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        request_head;
  logic        reply_head;
  logic        sent_head;

  assign request_header = noc_header_t'(request_flit.data);
  assign reply_header = noc_header_t'(reply_flit.data);
  assign sent_header = noc_header_t'(out_flit.data);
  assign request_head = request_valid && request_ready && request_flit.head && !request_flit.poison;
  assign reply_head = reply_valid && reply_ready && reply_flit.head && !reply_flit.poison;
  assign sent_head = out_valid && out_ready && out_flit.head && !out_flit.poison;

  c_received_write :
  cover property (request_head && (request_header.opcode == OpWrite) && !request_header.flags.core);
  c_received_write_core :
  cover property (request_head && (request_header.opcode == OpWrite) && request_header.flags.core);
  c_received_read :
  cover property (request_head && (request_header.opcode == OpRead) && !request_header.flags.core);
  c_received_read_core :
  cover property (request_head && (request_header.opcode == OpRead) && request_header.flags.core);
  c_received_ack :
  cover property (reply_head && (reply_header.opcode == OpAck) && !reply_header.flags.core);
  c_received_ack_core :
  cover property (reply_head && (reply_header.opcode == OpAck) && reply_header.flags.core);
  c_received_rdata :
  cover property (reply_head && (reply_header.opcode == OpRdata) && !reply_header.flags.core);
  c_received_rdata_core :
  cover property (reply_head && (reply_header.opcode == OpRdata) && reply_header.flags.core);
  c_sent_ack :
  cover property (sent_head && (sent_header.opcode == OpAck) && !sent_header.flags.core);
  c_sent_ack_core :
  cover property (sent_head && (sent_header.opcode == OpAck) && sent_header.flags.core);
  c_sent_rdata :
  cover property (sent_head && (sent_header.opcode == OpRdata) && !sent_header.flags.core);
  c_sent_rdata_core :
  cover property (sent_head && (sent_header.opcode == OpRdata) && sent_header.flags.core);
  c_received_ack_failure :
  cover property (reply_head && (reply_header.opcode == OpAck) && reply_header.flags.failure);
  c_received_rdata_failure :
  cover property (reply_head && (reply_header.opcode == OpRdata) && reply_header.flags.failure);
  c_sent_ack_failure :
  cover property (sent_head && (sent_header.opcode == OpAck) && sent_header.flags.failure);
  c_sent_rdata_failure :
  cover property (sent_head && (sent_header.opcode == OpRdata) && sent_header.flags.failure);

  // UNLANDED ACCESSES
  // A packet stays unlanded while its op count is above zero, so no answer may take the count
  // below zero or reach an entry that is free, and no issue may wrap it.
  a_job_answer_counted :
  assert property (job_done |-> job_used[job_done_index] && ((job_count[job_done_index] != '0)
      || (job_issue && (job_issue_index == job_done_index))));
  a_job_count_no_overflow :
  assert property (job_issue |-> job_count[job_issue_index] != '1);
  a_landing_answer_counted :
  assert property (land_done |-> land_used[land_done_index] && ((land_count[land_done_index] != '0)
      || (land_issue && (land_issue_index == land_done_index))));
  a_landing_count_no_overflow :
  assert property (land_issue |-> land_count[land_issue_index] != '1);
  a_add_answer_counted :
  assert property (add_answer |-> add_busy[add_answer_index] && !add_failed[add_answer_index]);

endmodule

bind scn_ni_in scn_ni_in_checker u_ni_in_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .request_ready       (request_in.ready),
    .reply_ready         (reply_in.ready),
    .out_valid           (reply_out.valid),
    .out_ready           (reply_out.ready),
    .out_flit            (reply_out.flit),
    .bank_valid          (bank_req.valid),
    .bank_ready          (bank_req.ready),
    .bank                (bank_req.bank),
    .bank_req            (bank_req.req),
    .rsp_ready           (bank_rsp.ready),
    .slot_free           (u_arbiter.port_take),
    .reply_op_valid      (reply_op_valid),
    .reply_op_taken      (reply_op_taken),
    .err_valid           (err.valid),
    .err_report          (err.report),
    .core_valid          (core_reply.valid),
    .inc_read            (inc_read_o),
    .follow_reserve      (follow.reserve),
    .follow_reserve_ready(follow.reserve_ready),
    .request_valid       (request_in.valid),
    .request_flit        (request_in.flit),
    .reply_valid         (reply_in.valid),
    .reply_flit          (reply_in.flit),
    .job_done            (u_request.u_jobs.done_i),
    .job_done_index      (u_request.u_jobs.done_index_i),
    .job_issue           (u_request.u_jobs.issue_i),
    .job_issue_index     (u_request.u_jobs.issue_index_i),
    .job_used            (u_request.u_jobs.used_q),
    .job_count           (u_request.u_jobs.count_q),
    .land_done           (u_reply.u_landings.done_i),
    .land_done_index     (u_reply.u_landings.done_index_i),
    .land_issue          (u_reply.u_landings.issue_i),
    .land_issue_index    (u_reply.u_landings.issue_index_i),
    .land_used           (u_reply.u_landings.used_q),
    .land_count          (u_reply.u_landings.count_q),
    .add_answer          (u_reply.u_adds.rsp_valid_i),
    .add_answer_index    (u_reply.u_adds.rsp_index_i),
    .add_busy            (u_reply.u_adds.busy_q),
    .add_failed          (u_reply.u_adds.failed_q)
);
