// Core remote ops: one request packet each, completion by reply generation or by timeout.
module scn_ni_out_core
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,
    input logic [            31:0] timeout_i,
    input logic [       TileW-1:0] memory_tile_i,  // receives DRAM-space ops

    // CORE PORT
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  remote_req_t req_i,
    output logic        rsp_valid_o,
    output remote_rsp_t rsp_o,

    // REPLIES FROM NI-IN
    input logic                reply_valid_i,
    input logic                reply_error_i,
    input logic [CoreTagW-1:0] reply_tag_i,
    input logic [    RowW-1:0] reply_data_i,

    // FLITS
    output logic  flit_valid_o,
    input  logic  flit_ready_i,
    output flit_t flit_o,

    // TIMEOUTS AND STALE REPLIES
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o,
    output logic        stale_valid_o,
    output err_report_t stale_report_o
);

  localparam int unsigned Guards = 4;
  localparam int unsigned GuardW = $clog2(Guards);
  localparam int unsigned WriteBit = CoreTagW - 1;
  localparam int unsigned GuardLsb = WriteBit - GuardW;
  localparam int unsigned GenW = GuardLsb;
  localparam int unsigned Generations = 1 << GenW;
  localparam int unsigned LaneW = RowOffsetW;

  // STROBES
  // A store sends the bytes from its first to its last strobe, which must be one run.
  logic [RowBytes-1:0] lowest;
  logic [RowBytes-1:0] run_end;
  logic [   LaneW-1:0] first_lane;
  logic [   LaneW-1:0] last_lane;
  logic                one_run;
  logic                no_bytes;

  assign lowest   = req_i.strb & (~req_i.strb + 1'b1);
  assign run_end  = req_i.strb + lowest;
  assign one_run  = ((run_end & req_i.strb) == '0);
  assign no_bytes = (req_i.strb == '0);

  always_comb begin
    first_lane = '0;
    last_lane  = '0;
    for (int lane = RowBytes - 1; lane >= 0; lane--) begin
      if (req_i.strb[lane]) begin
        first_lane = LaneW'(lane);
      end
    end
    for (int lane = 0; lane < RowBytes; lane++) begin
      if (req_i.strb[lane]) begin
        last_lane = LaneW'(lane);
      end
    end
  end

  // GUARD TABLE
  logic        [     Guards-1:0] busy_q;
  logic        [     Guards-1:0] expired_q;
  logic        [   CoreTagW-1:0] tag_q              [Guards];
  logic        [       GenW-1:0] gen_q              [Guards];
  logic        [           31:0] timer_q            [Guards];
  logic        [     PaddrW-1:0] addr_q             [Guards];
  logic        [    DomainW-1:0] domain_q           [Guards];
  logic                          accept;
  logic                          send;
  logic        [     GuardW-1:0] guard;
  logic        [     GuardW-1:0] reply_guard;
  logic                          reply_match;
  logic        [     Guards-1:0] expired_first;
  logic        [     GuardW-1:0] expired_guard;
  logic                          timeout_done;

  // IMMEDIATE ANSWERS
  logic                          answer_valid_q;
  logic        [   CoreTagW-1:0] answer_tag_q;
  logic                          answer_error_q;
  logic        [     PaddrW-1:0] answer_addr_q;
  logic        [    DomainW-1:0] answer_domain_q;
  logic                          answer_log;
  logic                          answer_done;

  // PACKET
  logic                          packet_valid_q;
  logic                          packet_data_q;
  logic                          packet_head_sent_q;
  noc_header_t                   header_q;
  logic        [       RowW-1:0] data_q;

  // GENERATIONS
  // A generation whose op timed out stays out of use until its reply comes, however late. An op that finds
  // every generation of its guard held that way is refused, because any tag it took could match an old reply.
  logic        [Generations-1:0] timed_out_q        [Guards];
  logic        [Generations-1:0] timed_out_set      [Guards];
  logic        [Generations-1:0] timed_out_clear    [Guards];
  logic        [Generations-1:0] free_first         [Guards];
  logic        [       GenW-1:0] free_gen           [Guards];
  logic        [     Guards-1:0] gen_free;
  logic        [       GenW-1:0] reply_gen;
  logic        [       GenW-1:0] expired_gen;

  always_comb begin
    for (int index = 0; index < Guards; index++) begin
      free_first[index] = ~timed_out_q[index] & (timed_out_q[index] + 1'b1);
      gen_free[index]   = (timed_out_q[index] != '1);
      free_gen[index]   = '0;
      for (int generation = 0; generation < Generations; generation++) begin
        if (free_first[index][generation]) begin
          free_gen[index] = GenW'(generation);
        end
      end
    end
  end

  assign guard = req_i.tag[GuardLsb+:GuardW];
  assign req_ready_o = !packet_valid_q && !answer_valid_q;
  assign accept = req_valid_i && req_ready_o;
  assign send = accept && !no_bytes && one_run && gen_free[guard];

  assign reply_guard = reply_tag_i[GuardLsb+:GuardW];
  assign reply_gen = reply_tag_i[GenW-1:0];
  assign reply_match = reply_valid_i && busy_q[reply_guard] && (reply_gen == gen_q[reply_guard])
      && (reply_tag_i[WriteBit] == tag_q[reply_guard][WriteBit]);

  assign expired_first = expired_q & (~expired_q + 1'b1);

  always_comb begin
    expired_guard = '0;
    for (int index = 0; index < Guards; index++) begin
      if (expired_first[index]) begin
        expired_guard = GuardW'(index);
      end
    end
  end

  // A reply always completes at once; a timeout waits for a free response cycle and the error log.
  assign timeout_done = (expired_q != '0) && !reply_match && err_ready_i;

  // TIMED-OUT SET
  // A timeout adds its generation and every reply clears its own. A reply that completes an op finds its bit
  // clear already, because the generation of a waiting op is never in the set.
  assign expired_gen  = gen_q[expired_guard];

  always_comb begin
    for (int index = 0; index < Guards; index++) begin
      timed_out_set[index]   = '0;
      timed_out_clear[index] = '0;
      if (timeout_done && (expired_guard == GuardW'(index))) begin
        timed_out_set[index] = Generations'(1) << expired_gen;
      end
      if (reply_valid_i && (reply_guard == GuardW'(index))) begin
        timed_out_clear[index] = Generations'(1) << reply_gen;
      end
    end
  end

  // A refused op is logged in the cycle it answers, after any timeout that waits.
  assign answer_log = answer_valid_q && answer_error_q && (expired_q == '0) && !reply_match;
  assign answer_done = answer_valid_q && !reply_match && !timeout_done
      && (!answer_error_q || (answer_log && err_ready_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      expired_q <= '0;
      for (int index = 0; index < Guards; index++) begin
        timed_out_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < Guards; index++) begin
        if (busy_q[index] && !expired_q[index] && (timeout_i != '0) && (timer_q[index] >= timeout_i)) begin
          expired_q[index] <= 1'b1;
        end
        timed_out_q[index] <= (timed_out_q[index] & ~timed_out_clear[index]) | timed_out_set[index];
      end
      if (send) begin
        busy_q[guard]    <= 1'b1;
        expired_q[guard] <= 1'b0;
      end
      if (reply_match) begin
        busy_q[reply_guard]    <= 1'b0;
        expired_q[reply_guard] <= 1'b0;
      end else if (timeout_done) begin
        busy_q[expired_guard]    <= 1'b0;
        expired_q[expired_guard] <= 1'b0;
      end
    end
  end

  // Timers count the cycles waited and stop at their maximum. A REMOTE_TIMEOUT lowered below the count
  // expires the op in the next cycle.
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Guards; index++) begin
      if (timer_q[index] != '1) begin
        timer_q[index] <= timer_q[index] + 1'b1;
      end
    end
    if (send) begin
      tag_q[guard]    <= req_i.tag;
      gen_q[guard]    <= free_gen[guard];
      timer_q[guard]  <= 32'd1;
      addr_q[guard]   <= req_i.addr;
      domain_q[guard] <= req_i.domain;
    end
  end

  // RESPONSES
  always_comb begin
    rsp_valid_o = 1'b0;
    rsp_o       = '0;
    if (reply_match) begin
      rsp_valid_o = 1'b1;
      rsp_o.error = reply_error_i;
      rsp_o.tag   = tag_q[reply_guard];
      rsp_o.data  = reply_data_i;
    end else if (timeout_done) begin
      rsp_valid_o = 1'b1;
      rsp_o.error = 1'b1;
      rsp_o.tag   = tag_q[expired_guard];
    end else if (answer_done) begin
      rsp_valid_o = 1'b1;
      rsp_o.error = answer_error_q;
      rsp_o.tag   = answer_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else if (accept && !send) begin
      answer_valid_q <= 1'b1;
    end else if (answer_done) begin
      answer_valid_q <= 1'b0;
    end
  end

  // A store without bytes is done. Bytes that are not one run, or no free generation, refuse the op
  // without a packet.
  always_ff @(posedge clk_i) begin
    if (accept && !send) begin
      answer_tag_q    <= req_i.tag;
      answer_error_q  <= !(req_i.write && no_bytes);
      answer_addr_q   <= req_i.addr;
      answer_domain_q <= req_i.domain;
    end
  end

  always_comb begin
    err_valid_o = ((expired_q != '0) && !reply_match) || answer_log;
    err_report_o.cls = ErrTimeout;
    err_report_o.addr = addr_q[expired_guard];
    err_report_o.source = report_source(ReqNiOut, tile_id_i, domain_q[expired_guard]);
    if (expired_q == '0) begin
      err_report_o.cls = ErrLocalAccess;
      err_report_o.addr = answer_addr_q;
      err_report_o.source = report_source(ReqCore, tile_id_i, answer_domain_q);
    end
  end

  // A reply that completes no waiting op is dropped and logged.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stale_valid_o <= 1'b0;
    end else begin
      stale_valid_o <= reply_valid_i && !reply_match;
    end
  end

  assign stale_report_o.cls = ErrStaleReply;
  assign stale_report_o.addr = '0;
  assign stale_report_o.source = report_source(ReqNiOut, tile_id_i, DomainW'(0));

  // PACKET
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      packet_valid_q     <= 1'b0;
      packet_head_sent_q <= 1'b0;
    end else if (send) begin
      packet_valid_q     <= 1'b1;
      packet_head_sent_q <= 1'b0;
    end else if (flit_valid_o && flit_ready_i) begin
      if (flit_o.tail) begin
        packet_valid_q <= 1'b0;
      end else begin
        packet_head_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      header_q             <= '0;
      header_q.dest_tile   <= req_i.addr[TileBit] ? req_i.addr[TileBit-1:TileLsb] : memory_tile_i;
      header_q.source_tile <= tile_id_i;
      header_q.opcode      <= req_i.write ? OpWrite : OpRead;
      header_q.length      <= PacketLenW'(last_lane - first_lane);
      header_q.domain      <= req_i.domain;
      header_q.target      <= {req_i.addr[PaddrW-1:LaneW], first_lane};
      header_q.core_tag    <= {req_i.write, guard, free_gen[guard]};
      header_q.incarnation <= incarnation_i;
      header_q.flags.core  <= 1'b1;
      packet_data_q        <= req_i.write;
      data_q               <= req_i.data;
    end
  end

  assign flit_valid_o = packet_valid_q;

  always_comb begin
    flit_o     = '0;
    flit_o.cls = ClassRequest;
    if (!packet_head_sent_q) begin
      flit_o.head = 1'b1;
      flit_o.tail = !packet_data_q;
      flit_o.data = header_q;
    end else begin
      flit_o.tail = 1'b1;
      flit_o.data = data_q;
    end
  end

endmodule
