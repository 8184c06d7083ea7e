// AXI4 slave of the tile's core: splits bursts into row ops for the banks and NI-out.
module scn_core_port
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter int unsigned RobSlots = 16,
    parameter int unsigned WriteBursts = 8,
    parameter bit MissPresent = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,

    // AXI4 SLAVE
    input  logic [ CoreIdW-1:0] s_axi_awid,
    input  logic [  PaddrW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic [AxiUserW-1:0] s_axi_awuser,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [ CoreIdW-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [ CoreIdW-1:0] s_axi_arid,
    input  logic [  PaddrW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic [AxiUserW-1:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [ CoreIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // REGION LOOKUP, BANKS, NI-OUT, ERROR LOG
    scn_art_lookup_if.client  lookup,
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp,
    scn_remote_if.core        remote,
    scn_miss_rsp_if.core      miss_rsp,
    scn_err_if.reporter       err,

    // QUEUE STAMP, own incarnation and a table read port answered the next cycle
    input  logic [IncarnationW-1:0] incarnation_i,
    output logic                    inc_read_o,
    output logic [       TileW-1:0] inc_read_tile_o,
    input  logic [IncarnationW-1:0] inc_read_data_i
);

  localparam int unsigned SlotW = $clog2(RobSlots);
  localparam int unsigned EntryW = $clog2(WriteBursts);
  localparam int unsigned IndexW = 4;  // rtag bits naming a slot or a write entry
  localparam int unsigned Guards = 4;
  localparam int unsigned GuardW = $clog2(Guards);
  localparam int unsigned LineW = PaddrW - LineOffsetW;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned WriteBit = ReqTagW - 1;
  localparam int unsigned EpochBit = IndexW;  // region table epoch of a scratchpad access
  localparam int unsigned WatchBit = IndexW + 1;  // the access counts until its bank answers
  localparam int unsigned UnlandedW = 7;  // ops in flight through every bank queue and pipeline
  localparam int unsigned GuardLsb = WriteBit - GuardW;

  // BURST QUEUES
  logic                rd_valid;
  logic [ CoreIdW-1:0] rd_id;
  logic [  PaddrW-1:0] rd_addr;
  logic [         2:0] rd_size;
  logic [AxiUserW-1:0] rd_user;
  logic                rd_lock;
  logic [RowBytes-1:0] rd_lanes;
  logic                rd_first;
  logic                rd_last;
  logic                rd_bad;
  logic                rd_take;

  logic                wr_valid;
  logic [ CoreIdW-1:0] wr_id;
  logic [  PaddrW-1:0] wr_addr;
  logic [         2:0] wr_size;
  logic [AxiUserW-1:0] wr_user;
  logic                wr_lock;
  logic [RowBytes-1:0] wr_lanes;
  logic                wr_first;
  logic                wr_last;
  logic                wr_bad;
  logic                wr_take;

  scn_core_burst u_read_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_i),
      .ax_id_i     (s_axi_arid),
      .ax_addr_i   (s_axi_araddr),
      .ax_len_i    (s_axi_arlen),
      .ax_size_i   (s_axi_arsize),
      .ax_burst_i  (s_axi_arburst),
      .ax_user_i   (s_axi_aruser),
      .ax_lock_i   (s_axi_arlock),
      .ax_valid_i  (s_axi_arvalid),
      .ax_ready_o  (s_axi_arready),
      .beat_valid_o(rd_valid),
      .beat_id_o   (rd_id),
      .beat_addr_o (rd_addr),
      .beat_size_o (rd_size),
      .beat_user_o (rd_user),
      .beat_lock_o (rd_lock),
      .beat_lanes_o(rd_lanes),
      .beat_first_o(rd_first),
      .beat_last_o (rd_last),
      .beat_bad_o  (rd_bad),
      .beat_issue_i(rd_take)
  );

  scn_core_burst u_write_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_i),
      .ax_id_i     (s_axi_awid),
      .ax_addr_i   (s_axi_awaddr),
      .ax_len_i    (s_axi_awlen),
      .ax_size_i   (s_axi_awsize),
      .ax_burst_i  (s_axi_awburst),
      .ax_user_i   (s_axi_awuser),
      .ax_lock_i   (s_axi_awlock),
      .ax_valid_i  (s_axi_awvalid),
      .ax_ready_o  (s_axi_awready),
      .beat_valid_o(wr_valid),
      .beat_id_o   (wr_id),
      .beat_addr_o (wr_addr),
      .beat_size_o (wr_size),
      .beat_user_o (wr_user),
      .beat_lock_o (wr_lock),
      .beat_lanes_o(wr_lanes),
      .beat_first_o(wr_first),
      .beat_last_o (wr_last),
      .beat_bad_o  (wr_bad),
      .beat_issue_i(wr_take)
  );

  // An exclusive read runs as a normal read; cache and protection attributes are not used.
  // WLAST is checked by the bound checker only, the burst length counts the beats.
  logic unused_attributes;
  assign unused_attributes = ^{
    s_axi_awcache,
    s_axi_awprot,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_wlast,
    bank_rsp.rsp.requester,
    remote.rsp.tag[GuardLsb-1:IndexW],
    bank_rsp.rsp.rtag[WriteBit-1:WatchBit+1]
  };

  // WRITE DATA
  logic [AxiDataW-1:0] wbuf_data_q  [2];
  logic [AxiStrbW-1:0] wbuf_strb_q  [2];
  logic                wbuf_head_q;
  logic                wbuf_tail_q;
  logic [         1:0] wbuf_count_q;
  logic                wbuf_push;
  logic                wbuf_pop;

  assign s_axi_wready = init_done_i && rst_ni && (wbuf_count_q != 2'd2);
  assign wbuf_push = s_axi_wvalid && s_axi_wready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wbuf_head_q  <= 1'b0;
      wbuf_tail_q  <= 1'b0;
      wbuf_count_q <= '0;
    end else begin
      wbuf_head_q  <= wbuf_head_q ^ wbuf_pop;
      wbuf_tail_q  <= wbuf_tail_q ^ wbuf_push;
      wbuf_count_q <= wbuf_count_q + 2'(wbuf_push) - 2'(wbuf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wbuf_push) begin
      wbuf_data_q[wbuf_tail_q] <= s_axi_wdata;
      wbuf_strb_q[wbuf_tail_q] <= s_axi_wstrb;
    end
  end

  // CHANNEL ORDER
  // Bursts issue in the order of their address handshakes, AR and AW together, and a write goes
  // first when both handshake in one cycle. This keeps read-after-write and write-after-read
  // order on every line across the two channels.
  logic [ OrderDepth-1:0] order_write_q;
  logic [  OrderPtrW-1:0] order_head_q;
  logic [  OrderPtrW-1:0] order_tail_q;
  logic [OrderCountW-1:0] order_count_q;
  logic                   order_push_write;
  logic                   order_push_read;
  logic                   order_pop;
  logic                   order_valid;
  logic                   sel_write;

  // An empty queue shows this cycle's handshake, the write when both come, as its head.
  assign order_push_write = s_axi_awvalid && s_axi_awready;
  assign order_push_read = s_axi_arvalid && s_axi_arready;
  assign order_valid = (order_count_q != '0) || order_push_write || order_push_read;
  assign sel_write = (order_count_q != '0) ? order_write_q[order_head_q] : order_push_write;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_write_q <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push_write) begin
        order_write_q[order_tail_q] <= 1'b1;
      end
      if (order_push_read) begin
        order_write_q[order_tail_q+OrderPtrW'(order_push_write)] <= 1'b0;
      end
      order_tail_q <= order_tail_q + OrderPtrW'(order_push_write) + OrderPtrW'(order_push_read);
      order_head_q <= order_head_q + OrderPtrW'(order_pop);
      order_count_q <= order_count_q + OrderCountW'(order_push_write)
          + OrderCountW'(order_push_read) - OrderCountW'(order_pop);
    end
  end

  // NEXT BEAT
  logic                feed_valid;
  logic [ CoreIdW-1:0] feed_id;
  logic [  PaddrW-1:0] feed_addr;
  logic [         2:0] feed_size;
  logic [AxiUserW-1:0] feed_user;
  logic                feed_lock;
  logic [RowBytes-1:0] feed_lanes;
  logic                feed_first;
  logic                feed_last;
  logic                feed_bad;
  logic                feed_alias;

  always_comb begin
    if (sel_write) begin
      feed_valid = order_valid && wr_valid;
      feed_id    = wr_id;
      feed_addr  = wr_addr;
      feed_size  = wr_size;
      feed_user  = wr_user;
      feed_lock  = wr_lock;
      feed_lanes = wr_lanes;
      feed_first = wr_first;
      feed_last  = wr_last;
      feed_bad   = wr_bad;
    end else begin
      feed_valid = order_valid && rd_valid;
      feed_id    = rd_id;
      feed_addr  = rd_addr;
      feed_size  = rd_size;
      feed_user  = rd_user;
      feed_lock  = rd_lock;
      feed_lanes = rd_lanes;
      feed_first = rd_first;
      feed_last  = rd_last;
      feed_bad   = rd_bad;
    end
  end

  // Control alias accesses look up the line they describe
  assign feed_alias = feed_addr[TileBit] && (feed_addr[TileBit-1:TileLsb] == tile_id_i)
      && feed_addr[AliasBit];

  always_comb begin
    lookup.addr = feed_addr;
    if (feed_alias) begin
      lookup.addr[AliasBit] = 1'b0;
    end
  end

  assign lookup.counter_drain = 1'b0;

  // LOOKUP STAGE
  // The next beat is looked up in the cycle before it issues, in its handshake cycle when the
  // queues are empty. A waiting beat keeps its result through table commits, so a bank request
  // it offers stays valid until taken.
  logic                       beat_valid_q;
  logic                       beat_write_q;
  logic        [ CoreIdW-1:0] beat_id_q;
  logic        [  PaddrW-1:0] beat_addr_q;
  logic        [         2:0] beat_size_q;
  logic        [AxiUserW-1:0] beat_user_q;
  logic                       beat_lock_q;
  logic        [RowBytes-1:0] beat_lanes_q;
  logic                       beat_first_q;
  logic                       beat_last_q;
  logic                       beat_bad_q;
  region_hit_t                beat_region_q;
  logic                       beat_epoch_q;
  logic                       beat_take;
  logic                       issue;

  assign beat_take = feed_valid && (!beat_valid_q || issue);
  assign rd_take   = beat_take && !sel_write;
  assign wr_take   = beat_take && sel_write;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      if (beat_take) begin
        beat_valid_q <= 1'b1;
      end else if (issue) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_write_q <= sel_write;
      beat_id_q    <= feed_id;
      beat_addr_q  <= feed_addr;
      beat_size_q  <= feed_size;
      beat_user_q  <= feed_user;
      beat_lock_q  <= feed_lock;
      beat_lanes_q <= feed_lanes;
      beat_first_q <= feed_first;
      beat_last_q  <= feed_last;
      beat_bad_q   <= feed_bad;
      beat_region_q <= lookup.result;
      beat_epoch_q <= lookup.epoch;
    end
  end

  // BEAT AT ISSUE
  logic [RowW-1:0] beat_wdata;
  logic [RowBytes-1:0] beat_wstrb;

  assign beat_wdata = wbuf_data_q[wbuf_head_q];
  assign beat_wstrb = wbuf_strb_q[wbuf_head_q];

  // DECODE
  logic                     local_op;
  logic                     remote_op;
  logic                     fault;
  logic                     fault_logged;
  logic      [   BankW-1:0] op_bank;
  bank_req_t                op_req;
  logic      [RowBytes-1:0] op_strb;
  logic      [ DomainW-1:0] op_domain;

  scn_core_decode #(
      .Spm        (Spm),
      .MissPresent(MissPresent)
  ) u_decode (
      .tile_id_i      (tile_id_i),
      .write_i        (beat_write_q),
      .addr_i         (beat_addr_q),
      .size_i         (beat_size_q),
      .user_i         (beat_user_q),
      .lanes_i        (beat_lanes_q),
      .bad_i          (beat_bad_q),
      .wdata_i        (beat_wdata),
      .wstrb_i        (beat_wstrb),
      .lookup_result_i(beat_region_q),
      .local_o        (local_op),
      .remote_o       (remote_op),
      .fault_o        (fault),
      .log_o          (fault_logged),
      .bank_o         (op_bank),
      .req_o          (op_req),
      .strb_o         (op_strb),
      .domain_o       (op_domain)
  );

  // REMOTE LINE GUARD
  // One remote op per line is in flight, so NI-out needs no same-line order of its own.
  logic [Guards-1:0] guard_valid_q;
  logic [ LineW-1:0] guard_line_q  [Guards];
  logic              guard_free;
  logic [GuardW-1:0] guard_index;
  logic              guard_match;
  logic [GuardW-1:0] release_index;

  always_comb begin
    guard_free  = 1'b0;
    guard_index = '0;
    guard_match = 1'b0;
    for (int guard = Guards - 1; guard >= 0; guard--) begin
      if (!guard_valid_q[guard]) begin
        guard_free  = 1'b1;
        guard_index = GuardW'(guard);
      end
      if (guard_valid_q[guard] && (guard_line_q[guard] == beat_addr_q[PaddrW-1:LineOffsetW])) begin
        guard_match = 1'b1;
      end
    end
  end

  assign release_index = remote.rsp.tag[GuardLsb+:GuardW];

  // QUEUE STAMP
  // A dequeue is stamped with its response tile's incarnation as the table stands when it issues. The
  // table is read for the head of the write buffer in every cycle, so a beat shaped like a dequeue
  // waits one cycle when it has just reached the head.
  localparam int unsigned WordBytes = WordW / 8;
  localparam logic [RowBytes-1:0] DequeueStrobes = RowBytes'({WordBytes{1'b1}})
      << (QueueDequeueWord * WordBytes);

  logic        [       TileW-1:0] stamp_tile;
  logic                           stamp_fresh_q;
  logic                           stamp_wait;
  logic                           stamp_carried;
  logic        [IncarnationW-1:0] stamp;
  queue_side_t                    stamp_side;

  assign stamp_tile = beat_wdata[QueueDequeueWord*WordW+TileLsb+:TileW];
  assign inc_read_o = (wbuf_count_q != '0);
  assign inc_read_tile_o = stamp_tile;
  assign stamp_wait = ((beat_wstrb & beat_lanes_q) == DequeueStrobes) && !stamp_fresh_q;
  assign stamp_carried = !op_req.row && (op_req.strb == DequeueStrobes);
  assign stamp = (stamp_tile == tile_id_i) ? incarnation_i : inc_read_data_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_fresh_q <= 1'b0;
    end else begin
      stamp_fresh_q <= (wbuf_count_q != '0) && !wbuf_pop;
    end
  end

  assign stamp_side = '{
          unused: '0,
          source_tile: tile_id_i,
          core: 1'b1,
          ack_used: 1'b0,
          incarnation: stamp
      };

  // ISSUE
  logic              rob_ready;
  logic [ SlotW-1:0] rob_slot;
  logic              write_ready;
  logic [EntryW-1:0] write_entry;
  logic              resources;
  logic              go;
  logic              exclusive;
  logic              remote_issue;
  logic              read_issue;
  logic              write_issue;
  logic [IndexW-1:0] op_index;
  logic              miss_waited_q;  // a miss answer was refused last cycle

  assign resources = beat_write_q ? ((wbuf_count_q != '0) && (!beat_first_q || write_ready) && !stamp_wait)
      : rob_ready;
  assign go = beat_valid_q && resources;
  assign op_index = beat_write_q ? IndexW'(write_entry) : IndexW'(rob_slot);

  // An exclusive write beat that passed its checks is a failed exclusive: it consumes its data
  // and answers OKAY at issue without a bank or remote op.
  assign exclusive = beat_write_q && beat_lock_q && !fault;

  assign bank_req.valid = go && local_op && !exclusive;

  assign bank_req.bank = op_bank;

  // UNLANDED ACCESSES
  // A load or store that matched a scratchpad entry counts from its lookup, while it waits in the
  // lookup stage, and then in flight until its bank answers.
  logic       beat_watch;
  logic [1:0] sent_unlanded;

  assign beat_watch = beat_valid_q && beat_region_q.hit
      && (beat_region_q.region.kind == KindScratchpad);

  scn_epoch_count #(
      .CountW(UnlandedW)
  ) u_unlanded (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .add_i         (bank_req.valid && bank_req.ready && beat_watch),
      .add_epoch_i   (beat_epoch_q),
      .remove_i      (bank_rsp.valid && bank_rsp.rsp.rtag[WatchBit]),
      .remove_epoch_i(bank_rsp.rsp.rtag[EpochBit]),
      .unlanded_o    (sent_unlanded)
  );

  assign lookup.unlanded[0] = sent_unlanded[0] || (beat_watch && !beat_epoch_q);
  assign lookup.unlanded[1] = sent_unlanded[1] || (beat_watch && beat_epoch_q);

  always_comb begin
    bank_req.req = op_req;
    bank_req.req.rtag = '0;
    bank_req.req.rtag[WriteBit] = beat_write_q;
    bank_req.req.rtag[WatchBit] = beat_watch;
    bank_req.req.rtag[EpochBit] = beat_epoch_q;
    bank_req.req.rtag[IndexW-1:0] = op_index;
    if (stamp_carried) begin
      bank_req.req.data[QueueSideSlot*WordW+:WordW] = WordW'(stamp_side);
    end
  end

  assign remote.req_valid = go && remote_op && !exclusive && guard_free && !guard_match && !miss_waited_q;

  always_comb begin
    remote.req = '0;
    remote.req.write = beat_write_q;
    remote.req.addr = beat_addr_q;
    remote.req.domain = op_domain;
    remote.req.strb = op_strb;
    remote.req.data = beat_wdata;
    remote.req.tag[WriteBit] = beat_write_q;
    remote.req.tag[GuardLsb+:GuardW] = guard_index;
    remote.req.tag[IndexW-1:0] = op_index;
  end

  assign remote_issue = remote.req_valid && remote.req_ready;
  assign issue = go && (fault || exclusive || (local_op && bank_req.ready) || remote_issue);
  assign read_issue = issue && !beat_write_q;
  assign write_issue = issue && beat_write_q;
  assign wbuf_pop = write_issue;
  assign order_pop = beat_take && feed_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      guard_valid_q <= '0;
    end else begin
      if (remote.rsp_valid) begin
        guard_valid_q[release_index] <= 1'b0;
      end
      if (remote_issue) begin
        guard_valid_q[guard_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (remote_issue) begin
      guard_line_q[guard_index] <= beat_addr_q[PaddrW-1:LineOffsetW];
    end
  end

  // RETURNS
  // Miss unit answers share the remote return port and wait while NI-out returns, which always sinks.
  // A miss answer that was refused stops the issue of remote ops until it is taken. Every NI-out return
  // belongs to an op holding a guard, so at most four can still go ahead of it.
  logic        bank_read_return;
  logic        bank_write_return;
  logic        bank_error;
  logic        miss_valid;
  logic        miss_ready;
  logic        late_valid;
  remote_rsp_t late_rsp;
  logic        remote_read_return;
  logic        remote_write_return;

  assign bank_rsp.ready = 1'b1;
  assign bank_read_return = bank_rsp.valid && !bank_rsp.rsp.rtag[WriteBit];
  assign bank_write_return = bank_rsp.valid && bank_rsp.rsp.rtag[WriteBit];
  assign bank_error = (bank_rsp.rsp.resp != BrspOkay);
  assign miss_valid = miss_rsp.valid;
  assign miss_ready = !remote.rsp_valid;
  assign miss_rsp.ready = miss_ready;
  assign late_valid = remote.rsp_valid || miss_rsp.valid;
  assign late_rsp = remote.rsp_valid ? remote.rsp : miss_rsp.rsp;
  assign remote_read_return = late_valid && !late_rsp.tag[WriteBit];
  assign remote_write_return = late_valid && late_rsp.tag[WriteBit];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      miss_waited_q <= 1'b0;
    end else begin
      miss_waited_q <= miss_valid && !miss_ready;
    end
  end

  // A miss unit answer carries the bank op's rtag, with no guard
  logic unused_miss_tag;
  assign unused_miss_tag = ^miss_rsp.rsp.tag[WriteBit-1:IndexW];

  // READ REORDER BUFFER
  scn_core_rob #(
      .Slots(RobSlots)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (rob_ready),
      .alloc_slot_o  (rob_slot),
      .alloc_i       (read_issue),
      .alloc_id_i    (beat_id_q),
      .alloc_last_i  (beat_last_q),
      .alloc_fault_i (fault),
      .bank_valid_i  (bank_read_return),
      .bank_slot_i   (bank_rsp.rsp.rtag[SlotW-1:0]),
      .bank_error_i  (bank_error),
      .bank_data_i   (bank_rsp.rsp.data),
      .remote_valid_i(remote_read_return),
      .remote_slot_i (late_rsp.tag[SlotW-1:0]),
      .remote_error_i(late_rsp.error),
      .remote_data_i (late_rsp.data),
      .r_id_o        (s_axi_rid),
      .r_data_o      (s_axi_rdata),
      .r_resp_o      (s_axi_rresp),
      .r_last_o      (s_axi_rlast),
      .r_valid_o     (s_axi_rvalid),
      .r_ready_i     (s_axi_rready)
  );

  // WRITE TRACKER
  scn_core_write #(
      .Entries(WriteBursts)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (write_ready),
      .entry_o       (write_entry),
      .issue_i       (write_issue),
      .issue_first_i (beat_first_q),
      .issue_last_i  (beat_last_q),
      .issue_id_i    (beat_id_q),
      .issue_fault_i (fault),
      .issue_okay_i  (exclusive),
      .bank_valid_i  (bank_write_return),
      .bank_entry_i  (bank_rsp.rsp.rtag[EntryW-1:0]),
      .bank_error_i  (bank_error),
      .remote_valid_i(remote_write_return),
      .remote_entry_i(late_rsp.tag[EntryW-1:0]),
      .remote_error_i(late_rsp.error),
      .b_id_o        (s_axi_bid),
      .b_resp_o      (s_axi_bresp),
      .b_valid_o     (s_axi_bvalid),
      .b_ready_i     (s_axi_bready)
  );

  // ERROR REPORT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= issue && fault_logged;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && fault_logged) begin
      err.report.cls    <= ErrLocalAccess;
      err.report.addr   <= beat_addr_q;
      err.report.source <= report_source(ReqCore, tile_id_i, op_domain);
    end
  end

endmodule
