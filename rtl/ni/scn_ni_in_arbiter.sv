// Shared ports of the network input: region lookups, the two-entry bank port and the reply output.
module scn_ni_in_arbiter
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGION LOOKUPS
    input  logic              request_lookup_i,
    input  logic [PaddrW-1:0] request_lookup_addr_i,
    output logic              request_grant_o,
    input  logic              reply_lookup_i,
    input  logic [PaddrW-1:0] reply_lookup_addr_i,
    output logic              reply_grant_o,
    input  logic              ack_lookup_i,
    input  logic [PaddrW-1:0] ack_lookup_addr_i,
    output logic              ack_grant_o,
    output logic [PaddrW-1:0] lookup_addr_o,

    // UNLANDED WRITES
    input  logic [1:0] request_unlanded_i,
    input  logic [1:0] reply_unlanded_i,
    output logic [1:0] lookup_unlanded_o,

    // BANK OPS
    input  logic                  request_op_valid_i,
    input  logic      [BankW-1:0] request_op_bank_i,
    input  bank_req_t             request_op_i,
    output logic                  request_op_taken_o,
    input  logic                  reply_op_valid_i,
    input  logic      [BankW-1:0] reply_op_bank_i,
    input  bank_req_t             reply_op_i,
    output logic                  reply_op_taken_o,
    input  logic                  follow_op_valid_i,
    input  logic      [BankW-1:0] follow_op_bank_i,
    input  bank_req_t             follow_op_i,
    output logic                  follow_op_taken_o,
    output logic                  follow_in_port_o,
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,

    // BANK RESPONSES
    input  logic               bank_rsp_valid_i,
    input  logic [ReqTagW-1:0] bank_rsp_tag_i,
    output logic               bank_rsp_ready_o,
    output logic               request_rsp_o,
    output logic               reply_rsp_o,
    output logic               follow_rsp_o,

    // REPLY FLITS
    input  logic  request_out_valid_i,
    input  flit_t request_out_flit_i,
    output logic  request_out_ready_o,
    input  logic  follow_out_valid_i,
    input  flit_t follow_out_flit_i,
    output logic  follow_out_ready_o,
    output logic  out_valid_o,
    output flit_t out_flit_o,
    input  logic  out_ready_i
);

  // REGION LOOKUP PORT
  // An RDATA's ack lookup holds its reply stage, so it goes first; heads take turns.
  logic lookup_turn_q;  // 1: the reply side wins a conflict

  assign ack_grant_o = ack_lookup_i;
  assign request_grant_o = !ack_lookup_i && request_lookup_i && (!reply_lookup_i || !lookup_turn_q);
  assign reply_grant_o = !ack_lookup_i && reply_lookup_i && !request_grant_o;

  always_comb begin
    if (ack_lookup_i) begin
      lookup_addr_o = ack_lookup_addr_i;
    end else if (reply_grant_o) begin
      lookup_addr_o = reply_lookup_addr_i;
    end else begin
      lookup_addr_o = request_lookup_addr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_turn_q <= 1'b1;
    end else if (!ack_lookup_i && request_lookup_i && reply_lookup_i) begin
      lookup_turn_q <= request_grant_o;
    end
  end

  // UNLANDED WRITES
  assign lookup_unlanded_o = request_unlanded_i | reply_unlanded_i;

  // BANK PORT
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
  assign local_op_valid = request_op_valid_i || follow_op_valid_i;
  assign reply_overdue = reply_wait_q == NiInReplyWaitW'(NiInReplyWaitMax);
  assign reply_op_taken_o = port_take && reply_op_valid_i && (!local_op_valid || reply_overdue);
  assign follow_op_taken_o = port_take && follow_op_valid_i && !reply_op_taken_o;
  assign request_op_taken_o = port_take && request_op_valid_i && !reply_op_taken_o && !follow_op_valid_i;

  always_comb begin
    if (reply_op_taken_o) begin
      take_bank = reply_op_bank_i;
      take_req  = reply_op_i;
    end else if (follow_op_taken_o) begin
      take_bank = follow_op_bank_i;
      take_req  = follow_op_i;
    end else begin
      take_bank = request_op_bank_i;
      take_req  = request_op_i;
    end
  end
  assign port_pop = bank_valid_o && bank_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_count_q <= '0;
      reply_wait_q <= '0;
    end else begin
      port_count_q <= port_count_q + 2'(reply_op_taken_o || follow_op_taken_o || request_op_taken_o)
          - 2'(port_pop);
      if (reply_op_taken_o) begin
        reply_wait_q <= '0;
      end else if (port_take && reply_op_valid_i) begin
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
    if (reply_op_taken_o || follow_op_taken_o || request_op_taken_o) begin
      if (port_count_q == 2'(port_pop)) begin
        port_bank_q[0] <= take_bank;
        port_req_q[0]  <= take_req;
      end else begin
        port_bank_q[1] <= take_bank;
        port_req_q[1]  <= take_req;
      end
    end
  end

  assign bank_valid_o = port_count_q != '0;
  assign bank_o = port_bank_q[0];
  assign bank_req_o = port_req_q[0];

  // A follow-on op stays pending at its descriptor line until the crossbar takes it from here.
  logic [1:0] port_follow;

  for (genvar entry = 0; entry < 2; entry++) begin : g_port_follow
    assign port_follow[entry] = (port_count_q > 2'(entry)) && port_req_q[entry].rtag[NiInReplyTagBit]
        && port_req_q[entry].rtag[NiInFollowTagBit];
  end

  assign follow_in_port_o = |port_follow;

  // Responses go back by the class bit of the return tag, then by the follow-on bit.
  logic unused_tag;
  assign unused_tag = ^bank_rsp_tag_i;
  assign bank_rsp_ready_o = 1'b1;
  assign request_rsp_o = bank_rsp_valid_i && !bank_rsp_tag_i[NiInReplyTagBit];
  assign reply_rsp_o = bank_rsp_valid_i && bank_rsp_tag_i[NiInReplyTagBit] && !bank_rsp_tag_i[NiInFollowTagBit];
  assign follow_rsp_o = bank_rsp_valid_i && bank_rsp_tag_i[NiInReplyTagBit] && bank_rsp_tag_i[NiInFollowTagBit];

  // REPLY OUTPUT
  // Requests' replies and queue deliveries share the output a whole packet at a time.
  logic out_locked_q;
  logic out_owner_q;  // 1: follow-on delivery holds the output
  logic out_turn_q;  // 1: a delivery goes first when both wait
  logic out_follow;

  always_comb begin
    if (out_locked_q) begin
      out_follow = out_owner_q;
    end else if (request_out_valid_i && follow_out_valid_i) begin
      out_follow = out_turn_q;
    end else begin
      out_follow = !request_out_valid_i;
    end
  end

  assign out_valid_o = out_follow ? follow_out_valid_i : request_out_valid_i;
  assign out_flit_o = out_follow ? follow_out_flit_i : request_out_flit_i;
  assign request_out_ready_o = out_ready_i && !out_follow;
  assign follow_out_ready_o = out_ready_i && out_follow;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_locked_q <= 1'b0;
      out_owner_q  <= 1'b0;
      out_turn_q   <= 1'b0;
    end else if (out_valid_o) begin
      // A shown flit stays until taken, and a packet keeps the output to its tail.
      out_locked_q <= !(out_ready_i && out_flit_o.tail);
      out_owner_q  <= out_follow;
      if (!out_locked_q) begin
        out_turn_q <= !out_follow;
      end
    end
  end

endmodule
