// Network input, request class: header check, reply reservation, cut-through bank ops and replies.
module scn_ni_in_request
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,

    // Flits in
    input  logic  flit_valid_i,
    input  flit_t flit_i,
    output logic  flit_ready_o,

    // Region lookup
    output logic lookup_request_o,
    output logic [PaddrW-1:0] lookup_addr_o,
    input logic lookup_grant_i,
    input region_hit_t lookup_result_i,
    input logic lookup_epoch_i,
    output logic [1:0] unlanded_o,  // accesses looked up and not answered, per epoch

    // Bank ops
    output logic                  op_valid_o,
    output logic      [BankW-1:0] op_bank_o,
    output bank_req_t             op_req_o,
    input  logic                  op_taken_i,

    // Follow-on entry of a write that may be a queue op
    output logic follow_reserve_o,
    input  logic follow_ready_i,

    // Incarnation table, answered the next cycle
    output logic                    inc_read_o,
    output logic [       TileW-1:0] inc_read_tile_o,
    input  logic [IncarnationW-1:0] inc_read_data_i,

    // Bank responses of this class
    input logic      rsp_valid_i,
    input bank_rsp_t rsp_i,

    // Replies out
    output logic  reply_valid_o,
    output flit_t reply_flit_o,
    input  logic  reply_ready_i,

    // Error reports
    output logic        head_err_valid_o,
    output err_report_t head_err_o,
    input  logic        head_err_ready_i,
    output logic        job_err_valid_o,
    output err_report_t job_err_o,
    input  logic        job_err_ready_i
);

  localparam int unsigned NumJobs = 4;
  localparam int unsigned JobW = $clog2(NumJobs);
  localparam int unsigned NumReadSlots = 2;
  localparam int unsigned FlitIndexW = 4;
  localparam int unsigned RowIndexW = $clog2(MaxPacketFlits);
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;

  // INPUT AND REGION LOOKUP
  // The lookup is made on the flit as it is taken, so a head acts in the next cycle.
  logic        in_packet_q;  // a packet's head was taken and its tail not yet
  logic        in_lookup;
  logic        c_free;
  // Only the target is read at the input
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_header = noc_header_t'(flit_i.data);
  assign in_lookup = flit_valid_i && !in_packet_q && flit_i.head;
  assign lookup_request_o = in_lookup && c_free;
  assign lookup_addr_o = in_header.target;

  // Nothing is taken while in reset
  assign flit_ready_o = rst_ni && c_free && (!in_lookup || lookup_grant_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (flit_valid_i && flit_ready_o) begin
      in_packet_q <= !flit_i.tail;
    end
  end

  // C REGISTERS
  logic        c_valid_q;
  // Class bit is the input's own
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t       c_flit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        c_start_q;
  logic        c_epoch_q;
  // Index of the winning entry is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  region_hit_t c_region_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        c_done;

  assign c_free = !c_valid_q || c_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (c_free) begin
      c_valid_q <= flit_valid_i && flit_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_valid_i && flit_ready_o) begin
      c_flit_q   <= flit_i;
      c_start_q  <= !in_packet_q;
      c_region_q <= lookup_result_i;
      c_epoch_q  <= lookup_epoch_i;
    end
  end

  // C: DECODE
  logic                         c_malformed;
  logic                         c_failure_unused;
  logic        [FlitIndexW-1:0] c_flits;
  logic                         c_drop;
  err_class_e                   c_drop_class;
  // The decode returns the whole header, read below
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t                  c_decoded_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_ni_in_decode #(
      .Reply(1'b0)
  ) u_decode (
      .tile_id_i  (tile_id_i),
      .flit_i     (c_flit_q),
      .header_o   (c_decoded_unused),
      .malformed_o(c_malformed),
      .failure_o  (c_failure_unused),
      .flits_o    (c_flits)
  );

  assign c_drop = !c_flit_q.head || c_flit_q.poison || c_malformed;
  assign c_drop_class = (c_flit_q.head && c_flit_q.poison) ? ErrPoison : ErrMalformed;

  // C: HEAD
  noc_header_t c_header;
  logic        c_read;
  logic        c_land;
  // Only kind, way, owner and remote permissions matter here
  /* verilator lint_off UNUSEDSIGNAL */
  region_t     c_region;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c_header = noc_header_t'(c_flit_q.data);
  assign c_read   = (c_header.opcode == OpRead);
  assign c_region = c_region_q.region;
  // An 8-byte WRITE of word 0 or 1 of a line may meet a queue descriptor.
  logic c_queue;

  assign c_queue = !c_read && (c_header.length == PacketLenW'(WordW / 8 - 1))
      && (c_header.target[LineOffsetW-1:0] inside {LineOffsetW'(0), LineOffsetW'(WordW / 8)});

  assign c_land = c_region_q.hit && (c_region.kind == KindScratchpad)
      && (c_region.owner == c_header.domain)
      && (c_read ? c_region.remote_perm.read : c_region.remote_perm.write)
      && c_header.target[TileBit] && !c_header.target[AliasBit];

  // Jobs and read slots
  logic                    job_full;
  logic [        JobW-1:0] job_push_index;
  logic                    job_push;
  logic                    job_push_closed;
  logic                    job_issue;
  logic [        JobW-1:0] job_issue_index;
  logic                    job_close;
  logic [        JobW-1:0] job_close_index;
  logic                    job_head_valid;
  logic [        JobW-1:0] job_head;
  logic                    job_head_ready;
  logic                    job_head_error;
  logic                    job_head_ecc;
  logic                    job_head_refused;
  logic                    job_pop;
  logic                    job_head_epoch;
  logic [             1:0] job_unlanded;
  logic [NumReadSlots-1:0] slot_busy_q;
  logic                    slot_free;
  logic                    slot_pick;
  logic                    slot_release;
  logic                    slot_released;

  assign slot_free = !(&slot_busy_q);
  assign slot_pick = slot_busy_q[0];

  // Packet context, set by the head
  logic                  ctx_drain_q;
  logic                  ctx_land_q;
  logic [      JobW-1:0] ctx_job_q;
  logic [FlitIndexW-1:0] ctx_index_q;
  logic [FlitIndexW-1:0] ctx_flits_q;
  logic                  ctx_bad_q;
  logic                  ctx_poison_q;
  logic [  RowAddrW-1:0] ctx_row_q;
  logic [  RowBytes-1:0] ctx_first_strb_q;
  logic [  RowBytes-1:0] ctx_last_strb_q;
  logic [      WayW-1:0] ctx_way_q;
  logic [   DomainW-1:0] ctx_domain_q;
  logic [     TileW-1:0] ctx_tile_q;
  logic                  ctx_slot_q;
  logic                  ctx_queue_q;
  logic                  follow_held_q;

  // READ issue
  logic                  read_active_q;
  logic [ RowIndexW-1:0] read_index_q;

  // Row strobes of the head's payload
  logic [  RowBytes-1:0] first_strb;
  logic [  RowBytes-1:0] last_strb;
  logic [RowOffsetW-1:0] last_lane;

  assign last_lane = c_header.target[RowOffsetW-1:0] + c_header.length[RowOffsetW-1:0];

  always_comb begin
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      first_strb[lane] = RowOffsetW'(lane) >= c_header.target[RowOffsetW-1:0];
      last_strb[lane]  = RowOffsetW'(lane) <= last_lane;
    end
  end

  // C: DATA FLIT
  logic                data_write;
  logic                data_mismatch;
  logic                data_last;
  logic [RowBytes-1:0] data_strb;

  assign data_last = (ctx_index_q == ctx_flits_q - FlitIndexW'(1));
  assign data_mismatch = ctx_bad_q || (c_flit_q.tail != data_last) || (ctx_index_q >= ctx_flits_q);
  assign data_write = ctx_land_q && !c_flit_q.poison && !data_mismatch;

  always_comb begin
    data_strb = '1;
    if (ctx_index_q == '0) begin
      data_strb = data_strb & ctx_first_strb_q;
    end
    if (data_last) begin
      data_strb = data_strb & ctx_last_strb_q;
    end
  end

  // Queue write side word; only the source, ack address, core flag and incarnation are read
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t                ctx_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    RowW-1:0] write_data;

  // C: ACTION
  logic                       c_head_drop;
  logic                       c_head_job;
  logic                       c_data;
  logic                       c_read_issue;
  // Bit 39 is never part of a bank op
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RowAddrW-1:0] op_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c_head_drop = c_valid_q && c_start_q && c_drop;
  assign c_head_job = c_valid_q && c_start_q && !c_drop && !read_active_q;
  assign c_data = c_valid_q && !c_start_q && !ctx_drain_q;
  assign c_read_issue = c_valid_q && read_active_q;

  assign head_err_valid_o = c_head_drop;
  assign head_err_o = '{
          cls: c_drop_class,
          addr: c_header.target,
          source: report_source(ReqNiIn, c_header.source_tile, c_header.domain)
      };

  always_comb begin
    c_done = 1'b0;
    job_push = 1'b0;
    job_push_closed = 1'b0;
    job_close = 1'b0;
    job_close_index = ctx_job_q;
    op_valid_o = 1'b0;
    op_row = ctx_row_q + RowAddrW'(ctx_index_q);

    if (c_head_drop) begin
      c_done = head_err_ready_i;
    end else if (c_head_job) begin
      if (!job_full && !(c_read && c_land && !slot_free)) begin
        job_push = 1'b1;
        job_push_closed = c_read && !c_land;
        c_done = !(c_read && c_land);
      end
    end else if (c_read_issue) begin
      op_valid_o = 1'b1;
      op_row = ctx_row_q + RowAddrW'(read_index_q);
      if (op_taken_i && (FlitIndexW'(read_index_q) == ctx_flits_q - FlitIndexW'(1))) begin
        c_done = 1'b1;
        job_close = 1'b1;
      end
    end else if (c_data) begin
      op_valid_o = data_write && (!ctx_queue_q || follow_held_q);
      c_done = !data_write || (op_valid_o && op_taken_i);
      job_close = c_done && c_flit_q.tail;
    end else if (c_valid_q) begin
      // Rest of a dropped packet
      c_done = 1'b1;
    end
  end

  assign job_issue = op_valid_o && op_taken_i;

  // A queue write takes its follow-on entry a cycle before it issues, so the reservation never
  // waits on the bank port and the pipes' claims see it early.
  assign follow_reserve_o = c_data && ctx_queue_q && data_write && !follow_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      follow_held_q <= 1'b0;
    end else if (follow_reserve_o && follow_ready_i) begin
      follow_held_q <= 1'b1;
    end else if (op_valid_o && op_taken_i && ctx_queue_q) begin
      follow_held_q <= 1'b0;
    end
  end
  assign job_issue_index = ctx_job_q;

  // Bank op of the current row
  assign op_bank_o = op_row[BankLsb-RowOffsetW+:BankW];
  assign op_req_o = '{
          tile: ctx_tile_q,
          domain: ctx_domain_q,
          offset: '0,
          uncached: 1'b0,
          op: read_active_q ? BopRead : BopWrite,
          cached: 1'b0,
          way: ctx_way_q,
          tag: op_row[TagLsb-RowOffsetW+:TagW],
          bank_set: op_row[SetLsb+BankW-RowOffsetW+:BankSetW],
          row: op_row[0],
          owner: ctx_domain_q,
          strb: read_active_q ? '1 : data_strb,
          data: read_active_q ? '0 : write_data,
          rtag: {
            1'b0,
            ctx_job_q,
            ctx_slot_q,
            ctx_queue_q && !read_active_q,
            read_active_q ? read_index_q : RowIndexW'(ctx_index_q)
          }
      };

  // CONTEXT UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_drain_q   <= 1'b0;
      read_active_q <= 1'b0;
      read_index_q  <= '0;
    end else begin
      if (c_head_drop && c_done) begin
        ctx_drain_q <= !c_flit_q.tail;
      end else if (job_push) begin
        ctx_drain_q   <= 1'b0;
        read_active_q <= c_read && c_land;
        read_index_q  <= '0;
      end else if (c_read_issue && op_taken_i) begin
        read_index_q <= read_index_q + RowIndexW'(1);
        if (c_done) begin
          read_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      ctx_land_q       <= c_land;
      ctx_job_q        <= job_push_index;
      ctx_index_q      <= '0;
      ctx_flits_q      <= c_flits;
      ctx_bad_q        <= 1'b0;
      ctx_poison_q     <= 1'b0;
      ctx_row_q        <= c_header.target[PaddrW-1:RowOffsetW];
      ctx_first_strb_q <= first_strb;
      ctx_last_strb_q  <= last_strb;
      ctx_way_q        <= c_region.way;
      ctx_domain_q     <= c_header.domain;
      ctx_tile_q       <= c_header.source_tile;
      ctx_slot_q       <= slot_pick;
      ctx_queue_q      <= c_queue && c_land;
    end else if (c_data && c_done) begin
      ctx_index_q  <= ctx_index_q + FlitIndexW'(1);
      ctx_bad_q    <= data_mismatch;
      ctx_poison_q <= ctx_poison_q || c_flit_q.poison;
    end
  end

  // JOB TABLE
  scn_ni_in_tracker #(
      .Depth(NumJobs)
  ) u_jobs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (job_push),
      .push_closed_i (job_push_closed),
      .full_o        (job_full),
      .push_index_o  (job_push_index),
      .issue_i       (job_issue),
      .issue_index_i (job_issue_index),
      .close_i       (job_close),
      .close_index_i (job_close_index),
      .done_i        (rsp_valid_i),
      .done_index_i  (rsp_i.rtag[ReqTagW-2-:JobW]),
      .done_resp_i   (rsp_i.resp),
      .head_valid_o  (job_head_valid),
      .head_index_o  (job_head),
      .head_ready_o  (job_head_ready),
      .head_error_o  (job_head_error),
      .head_ecc_o    (job_head_ecc),
      .head_refused_o(job_head_refused),
      .head_epoch_o  (job_head_epoch),
      .pop_i         (job_pop),
      .push_epoch_i  (c_epoch_q),
      .push_watch_i  (c_land),
      .unlanded_o    (job_unlanded)
  );

  // UNLANDED ACCESSES
  // A WRITE or READ head that will reach its bank counts from its lookup, while it waits for a job
  // entry or a read slot.
  logic c_head_land;

  assign c_head_land   = c_valid_q && c_start_q && !c_drop && c_land;
  assign unlanded_o[0] = job_unlanded[0] || (c_head_land && !c_epoch_q);
  assign unlanded_o[1] = job_unlanded[1] || (c_head_land && c_epoch_q);

  noc_header_t                    job_header    [NumJobs];
  logic                           job_land      [NumJobs];
  logic                           job_slot      [NumJobs];
  logic                           job_poison    [NumJobs];
  logic                           job_malformed [NumJobs];

  // QUEUE STAMP
  // A packet's stamp suits a reply to its source tile only. A dequeue answering elsewhere takes the own
  // incarnation for the own window, else the table's entry for its response tile, read in the cycle the
  // write takes its follow-on entry, so before it issues.
  logic        [       TileW-1:0] stamp_tile;
  logic                           stamp_load_q;
  logic        [IncarnationW-1:0] stamp_table_q;
  logic        [IncarnationW-1:0] stamp_table;
  logic        [IncarnationW-1:0] stamp;

  assign stamp_tile = c_flit_q.data[QueueDequeueWord*WordW+TileLsb+:TileW];
  assign inc_read_o = follow_reserve_o && follow_ready_i;
  assign inc_read_tile_o = stamp_tile;
  assign stamp_table = stamp_load_q ? inc_read_data_i : stamp_table_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_load_q <= 1'b0;
    end else begin
      stamp_load_q <= inc_read_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stamp_load_q) begin
      stamp_table_q <= inc_read_data_i;
    end
  end

  always_comb begin
    if (stamp_tile == ctx_header.source_tile) begin
      stamp = ctx_header.incarnation;
    end else if (stamp_tile == tile_id_i) begin
      stamp = incarnation_i;
    end else begin
      stamp = stamp_table;
    end
  end

  // The unused word 3 of a queue write carries what the queue rule needs of the header.
  queue_side_t side;

  assign ctx_header = job_header[ctx_job_q];
  assign side = '{
          unused: '0,
          source_tile: ctx_header.source_tile,
          core: ctx_header.flags.core,
          ack_used: ctx_header.ack_addr != '0,
          incarnation: stamp
      };

  always_comb begin
    write_data = c_flit_q.data;
    if (ctx_queue_q) begin
      write_data[QueueSideSlot*WordW+:WordW] = side;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      job_header[job_push_index] <= c_header;
      job_land[job_push_index]   <= c_land;
      job_slot[job_push_index]   <= slot_pick;
    end
    if (c_data && c_done && c_flit_q.tail) begin
      job_poison[ctx_job_q] <= ctx_poison_q || c_flit_q.poison;
      // A packet cut by the network ends early on a poisoned tail: poison, not malformed.
      job_malformed[ctx_job_q] <= (data_mismatch || ctx_bad_q)
          && !(ctx_poison_q || c_flit_q.poison);
    end else if (job_push) begin
      job_poison[job_push_index]    <= 1'b0;
      job_malformed[job_push_index] <= 1'b0;
    end
  end

  // READ SLOTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumReadSlots; slot++) begin
        if (job_push && c_read && c_land && (slot_pick == 1'(slot))) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (slot_release && (slot_released == 1'(slot))) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // READ BUFFER
  logic [NumReadSlots-1:0][MaxPacketFlits-1:0][RowW-1:0] read_rows_q;
  logic [NumReadSlots-1:0][MaxPacketFlits-1:0]           read_bad_q;
  logic                                                  rsp_read;
  logic                                                  rsp_slot;
  logic [   RowIndexW-1:0]                               rsp_row;

  assign rsp_read = rsp_valid_i && (job_header[rsp_i.rtag[ReqTagW-2-:JobW]].opcode == OpRead);
  assign rsp_slot = rsp_i.rtag[RowIndexW+1];
  assign rsp_row  = rsp_i.rtag[RowIndexW-1:0];

  always_ff @(posedge clk_i) begin
    if (rsp_read) begin
      read_rows_q[rsp_slot][rsp_row] <= rsp_i.data;
      read_bad_q[rsp_slot][rsp_row]  <= (rsp_i.resp == BrspEcc);
    end
  end

  // REPLY BUILD
  // Destination tile and pad are not echoed
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t                  head_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         head_read;
  logic                         head_failure;
  logic                         head_error;
  logic                         head_send;
  logic                         head_report;
  err_class_e                   head_class;
  noc_header_t                  reply_header;
  logic                         out_valid_q;
  flit_t                        out_flit_q;
  logic                         out_load;
  logic                         send_data_q;
  logic        [FlitIndexW-1:0] send_index_q;
  logic        [FlitIndexW-1:0] send_flits;
  logic        [      RowW-1:0] align_data;
  logic                         align_poison;
  logic        [    PaddrW-1:0] reply_target;

  assign head_job = job_header[job_head];
  assign head_read = (head_job.opcode == OpRead);
  assign head_error = !job_land[job_head] || job_head_error || job_poison[job_head]
      || (!head_read && job_head_ecc);
  // A full queue refuses an enqueue without an error.
  assign head_failure = head_error || job_head_refused;
  assign head_send = !job_malformed[job_head]
      && (head_read || head_job.flags.core || (head_job.ack_addr != '0));

  always_comb begin
    head_report = 1'b1;
    head_class  = ErrRemoteAccess;
    if (job_malformed[job_head]) begin
      head_class = ErrMalformed;
    end else if (job_poison[job_head]) begin
      head_class = ErrPoison;
    end else if (!job_land[job_head] || job_head_error) begin
      head_class = ErrRemoteAccess;
    end else begin
      head_report = 1'b0;
    end
  end

  assign job_err_o = '{
          cls: head_class,
          addr: head_job.target,
          source: report_source(ReqNiIn, head_job.source_tile, head_job.domain)
      };

  // A core READ answers in the lanes of its own target.
  assign reply_target = head_job.flags.core ? (head_read ? head_job.target : '0)
      : (head_read ? head_job.return_addr : head_job.ack_addr);

  always_comb begin
    reply_header = '0;
    reply_header.dest_tile = head_job.flags.core ? head_job.source_tile
        : reply_target[TileBit-1:TileLsb];
    reply_header.source_tile = tile_id_i;
    reply_header.opcode = head_read ? OpRdata : OpAck;
    reply_header.length = head_job.length;
    reply_header.domain = head_job.domain;
    reply_header.target = reply_target;
    reply_header.ack_addr = (head_read && !head_job.flags.core) ? head_job.ack_addr : '0;
    reply_header.core_tag = head_job.core_tag;
    reply_header.incarnation = head_job.incarnation;
    reply_header.flags.core = head_job.flags.core;
    reply_header.flags.error = head_error;
    reply_header.flags.failure = head_failure;
  end

  assign send_flits = FlitIndexW'(((RowOffsetW + PacketLenW)'(reply_target[RowOffsetW-1:0])
      + (RowOffsetW + PacketLenW)'(head_job.length)) >> RowOffsetW) + FlitIndexW'(1);

  scn_ni_in_align u_align (
      .rows_i       (read_rows_q[job_slot[job_head]]),
      .bad_i        (read_bad_q[job_slot[job_head]]),
      .source_lane_i(head_job.target[RowOffsetW-1:0]),
      .dest_lane_i  (reply_target[RowOffsetW-1:0]),
      .length_i     (head_job.length),
      .index_i      (send_index_q),
      .data_o       (align_data),
      .poison_o     (align_poison)
  );

  // SEND
  logic send_head;
  logic send_step;
  logic send_last;

  assign out_load  = !out_valid_q || reply_ready_i;
  assign send_last = (send_index_q == send_flits - FlitIndexW'(1));

  always_comb begin
    send_head = 1'b0;
    send_step = 1'b0;
    job_pop = 1'b0;
    job_err_valid_o = 1'b0;
    slot_release = 1'b0;
    slot_released = job_slot[job_head];

    if (send_data_q) begin
      if (out_load) begin
        send_step = 1'b1;
        if (send_last) begin
          job_pop = 1'b1;
          slot_release = 1'b1;
        end
      end
    end else if (job_head_ready) begin
      job_err_valid_o = head_report && (!head_send || out_load);
      if ((!head_send || out_load) && (!head_report || job_err_ready_i)) begin
        send_head = head_send;
        job_pop = !(head_send && head_read && !head_failure);
        slot_release = job_pop && head_read && job_land[job_head];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      send_data_q  <= 1'b0;
      send_index_q <= '0;
    end else begin
      if (send_head) begin
        out_valid_q  <= 1'b1;
        send_data_q  <= head_read && !head_failure;
        send_index_q <= '0;
      end else if (send_step) begin
        out_valid_q  <= 1'b1;
        send_index_q <= send_index_q + FlitIndexW'(1);
        if (send_last) begin
          send_data_q <= 1'b0;
        end
      end else if (reply_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_head) begin
      out_flit_q <= '{
          cls: ClassReply,
          head: 1'b1,
          tail: !(head_read && !head_failure),
          poison: 1'b0,
          data: FlitW'(reply_header)
      };
    end else if (send_step) begin
      out_flit_q <= '{
          cls: ClassReply,
          head: 1'b0,
          tail: send_last,
          poison: align_poison,
          data: align_data
      };
    end
  end

  assign reply_valid_o = out_valid_q;
  assign reply_flit_o  = out_flit_q;

  // Only the job index, slot and row of the return tag are used here
  logic unused;
  assign unused = ^{job_head_valid, job_head_epoch, c_failure_unused, rsp_i.requester, rsp_i.poison};

endmodule
