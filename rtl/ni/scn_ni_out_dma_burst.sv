// Read bursts of the DRAM path: job queues, the stream buffer, and the packet cutter for remote targets.
module scn_ni_out_dma_burst
  import scn_pkg::*;
#(
    parameter int unsigned BurstRows = 16  // 512 bytes
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // JOBS FROM THE SCHEDULER
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  dma_job_t job_i,

    // READ BURSTS
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [  PaddrW-1:0] ar_addr_o,
    output logic [ AxiLenW-1:0] ar_len_o,
    output logic [ DmaTagW-1:0] ar_tag_o,
    input  logic                r_valid_i,
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [ DmaTagW-1:0] r_tag_i,
    input  logic                r_error_i,

    // FINISHED TRANSFERS
    output logic                 release_valid_o,
    output logic [XferSlotW-1:0] release_slot_o,
    input  logic                 release_ready_i,

    // FAILED BURSTS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o,

    // DIRECT BURSTS ASKED FOR
    output logic                         direct_start_o,
    output logic [          DmaTagW-1:0] direct_start_tag_o,
    output logic [PaddrW-RowOffsetW-1:0] direct_start_row_o,
    output logic [  $clog2(BurstRows):0] direct_start_rows_o,
    output logic [       RowOffsetW-1:0] direct_start_first_lane_o,
    output logic [       RowOffsetW-1:0] direct_start_last_lane_o,
    output logic [           PaddrW-1:0] direct_start_delta_o,
    output logic [          DomainW-1:0] direct_start_owner_o,
    output logic [           PaddrW-1:0] direct_start_ack_o,
    output logic                         direct_beat_o,

    // STREAM BUFFER READS OF THE DIRECT PATH, data the cycle after the grant
    input  logic                                      direct_read_i,
    input  logic [$clog2(NumDmaBursts*BurstRows)-1:0] direct_row_i,
    output logic                                      direct_grant_o,
    output logic [                          RowW-1:0] stream_data_o,
    output logic                                      direct_poison_o,

    // FREED DIRECT SEGMENTS
    input logic               direct_free_i,
    input logic [DmaTagW-1:0] direct_free_tag_i,

    // PACKETS
    output logic                         head_valid_o,
    output noc_header_t                  head_header_o,
    output logic        [RowOffsetW-1:0] head_source_lane_o,
    input  logic                         head_pop_i,
    output logic                         row_valid_o,
    output logic                         row_poison_o,
    output logic        [      RowW-1:0] row_data_o,
    input  logic                         row_pop_i
);

  localparam int unsigned BurstRowW = $clog2(BurstRows);
  localparam int unsigned BurstCountW = BurstRowW + 1;
  localparam int unsigned StreamRows = NumDmaBursts * BurstRows;
  localparam int unsigned StreamW = $clog2(StreamRows);
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;
  localparam int unsigned SizeW = 32;
  localparam int unsigned RoomW = PacketLenW + 1;
  localparam int unsigned BlockLsb = $clog2(MaxPacketBytes);
  localparam int unsigned RowsW = $clog2(MaxPacketFlits + 2);
  localparam int unsigned Jobs = 2;
  localparam int unsigned JobW = $clog2(Jobs);
  localparam int unsigned JobCountW = $clog2(Jobs + 1);
  localparam int unsigned Heads = 2;
  localparam int unsigned HeadW = $clog2(Heads);
  localparam int unsigned HeadCountW = $clog2(Heads + 1);
  localparam int unsigned Prefetch = 4;
  localparam int unsigned PrefetchW = $clog2(Prefetch);
  localparam int unsigned PrefetchCountW = $clog2(Prefetch + 1);

  // JOB QUEUES
  // The burst issuer and the packet cutter each keep their own copy, so the issuer can run a whole
  // job ahead of the packets.
  typedef struct packed {
    logic [RowAddrW-1:0]   first_row;
    logic [RowAddrW-1:0]   last_row;
    logic [RowOffsetW-1:0] first_lane;
    logic [RowOffsetW-1:0] last_lane;
    logic [DomainW-1:0]    owner;
    logic                  direct;
    logic [PaddrW-1:0]     delta;
    logic [PaddrW-1:0]     ack;
    logic [XferSlotW-1:0]  slot;
  } issue_job_t;

  issue_job_t                 issue_jobs_q  [Jobs];
  logic       [     JobW-1:0] issue_head_q;
  logic       [     JobW-1:0] issue_tail_q;
  logic       [JobCountW-1:0] issue_count_q;
  dma_job_t                   cut_jobs_q    [Jobs];
  logic       [     JobW-1:0] cut_head_q;
  logic       [     JobW-1:0] cut_tail_q;
  logic       [JobCountW-1:0] cut_count_q;
  logic                       job_push;
  logic                       issue_pop;
  logic                       cut_pop;
  logic       [   PaddrW-1:0] job_last_byte;
  logic                       job_direct;
  logic                       cut_push_job;

  // A destination in the own window takes the direct path and never becomes packets.
  assign job_direct = job_i.dest[TileBit] && (job_i.dest[TileBit-1:TileLsb] == tile_id_i);
  assign job_ready_o = (issue_count_q != JobCountW'(Jobs)) && (job_direct || (cut_count_q != JobCountW'(Jobs)));
  assign job_push = job_valid_i && job_ready_o;
  assign cut_push_job = job_push && !job_direct;
  assign job_last_byte = job_i.source + PaddrW'(job_i.size) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_head_q  <= '0;
      issue_tail_q  <= '0;
      issue_count_q <= '0;
      cut_head_q    <= '0;
      cut_tail_q    <= '0;
      cut_count_q   <= '0;
    end else begin
      if (job_push) begin
        issue_tail_q <= issue_tail_q + 1'b1;
      end
      if (cut_push_job) begin
        cut_tail_q <= cut_tail_q + 1'b1;
      end
      if (issue_pop) begin
        issue_head_q <= issue_head_q + 1'b1;
      end
      if (cut_pop) begin
        cut_head_q <= cut_head_q + 1'b1;
      end
      issue_count_q <= issue_count_q + JobCountW'(job_push) - JobCountW'(issue_pop);
      cut_count_q   <= cut_count_q + JobCountW'(cut_push_job) - JobCountW'(cut_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      issue_jobs_q[issue_tail_q] <= '{
          first_row: job_i.source[PaddrW-1:RowOffsetW],
          last_row: job_last_byte[PaddrW-1:RowOffsetW],
          first_lane: job_i.source[RowOffsetW-1:0],
          last_lane: job_last_byte[RowOffsetW-1:0],
          owner: job_i.owner,
          direct: job_direct,
          delta: job_i.dest - job_i.source,
          ack: job_i.ack,
          slot: job_i.slot
      };
    end
    if (cut_push_job) begin
      cut_jobs_q[cut_tail_q] <= job_i;
    end
  end

  // SEGMENTS
  // Burst tag t owns rows 16t to 16t+15 of the stream buffer from its AR until the feeder has read
  // its last row, or for the direct path until its add, so a burst is asked for only with room for
  // all its beats. Tags free out of order, and the lowest free one goes next.
  logic       [NumDmaBursts-1:0] seg_busy_q;
  logic       [NumDmaBursts-1:0] seg_direct_q;
  logic       [NumDmaBursts-1:0] seg_error_q;
  logic       [ BurstCountW-1:0] seg_rows_q       [NumDmaBursts];
  logic       [ BurstCountW-1:0] seg_beats_q      [NumDmaBursts];
  logic       [    RowAddrW-1:0] seg_addr_q       [NumDmaBursts];
  logic       [     DomainW-1:0] seg_owner_q      [NumDmaBursts];
  logic       [  StreamRows-1:0] row_poison_q;

  // BURST ISSUER
  issue_job_t                    issue_job;
  logic                          issue_started_q;
  logic       [    RowAddrW-1:0] issue_row_q;
  logic       [     DmaTagW-1:0] issue_tag;
  logic       [     DmaTagW-1:0] first_free;
  logic       [NumDmaBursts-1:0] free_first;
  logic                          ar_waiting_q;
  logic       [     DmaTagW-1:0] ar_tag_q;
  logic                          release_hold;
  logic                          direct_release_q;
  logic       [   XferSlotW-1:0] direct_slot_q;
  logic       [    RowAddrW-1:0] issue_row;
  logic       [    RowAddrW-1:0] rows_to_end;
  logic       [ BurstCountW-1:0] seg_room;
  logic       [ BurstCountW-1:0] burst_rows;
  logic                          burst_last;
  logic                          burst_fire;

  assign issue_job = issue_jobs_q[issue_head_q];
  assign issue_row = issue_started_q ? issue_row_q : issue_job.first_row;
  assign rows_to_end = issue_job.last_row - issue_row;
  assign seg_room = BurstCountW'(BurstRows) - BurstCountW'(issue_row[BurstRowW-1:0]);
  assign burst_last = (rows_to_end < RowAddrW'(seg_room));
  assign burst_rows = burst_last ? BurstCountW'(rows_to_end) + 1'b1 : seg_room;

  assign free_first = ~seg_busy_q & (seg_busy_q + 1'b1);

  always_comb begin
    first_free = '0;
    for (int tag = 0; tag < NumDmaBursts; tag++) begin
      if (free_first[tag]) begin
        first_free |= DmaTagW'(tag);
      end
    end
  end

  // A waiting AR keeps its tag, although a lower one may free meanwhile.
  assign issue_tag = ar_waiting_q ? ar_tag_q : first_free;

  // The last burst of a direct transfer releases its slot, so it waits while an earlier release does.
  assign release_hold = issue_job.direct && burst_last && direct_release_q;

  assign ar_valid_o = (issue_count_q != '0) && (seg_busy_q != '1) && !release_hold;
  assign ar_addr_o = {issue_row, {RowOffsetW{1'b0}}};
  assign ar_len_o = AxiLenW'(burst_rows - 1'b1);
  assign ar_tag_o = issue_tag;
  assign burst_fire = ar_valid_o && ar_ready_i;
  assign issue_pop = burst_fire && burst_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_started_q <= 1'b0;
      ar_waiting_q    <= 1'b0;
    end else begin
      ar_waiting_q <= ar_valid_o && !ar_ready_i;
      if (burst_fire) begin
        issue_started_q <= !burst_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ar_tag_q <= issue_tag;
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      issue_row_q <= issue_row + RowAddrW'(burst_rows);
    end
  end

  // PACKET SEGMENTS
  // Tags of packet bursts in the order they were asked for, which is the order of their rows.
  logic               packet_push;
  logic               packet_pop;
  logic               packet_valid;
  logic [DmaTagW-1:0] feed_tag;

  assign packet_push = burst_fire && !issue_job.direct;

  scn_ni_out_tag_fifo u_packet_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (packet_push),
      .tag_i  (issue_tag),
      .pop_i  (packet_pop),
      .valid_o(packet_valid),
      .tag_o  (feed_tag)
  );

  // READ DATA
  // Beats always sink: the segment was reserved at the burst's AR.
  logic [BurstRowW-1:0] feed_index_q;
  logic                 feed_want;
  logic                 direct_poison_q;
  logic                 turn_q;  // the direct path wins the next conflict
  logic [  StreamW-1:0] feed_row;
  logic                 feed_available;
  logic                 feed_seg_end;
  logic                 feed_space;
  logic                 feed_read;
  logic                 feed_reported_q;
  logic                 feed_report;
  logic                 read_pending_q;
  logic                 read_poison_q;
  logic [     RowW-1:0] stream_data;

  logic [  StreamW-1:0] write_row;

  assign write_row = {r_tag_i, seg_beats_q[r_tag_i][BurstRowW-1:0]};

  scn_ram_1r1w #(
      .Depth(StreamRows),
      .Width(RowW)
  ) u_stream (
      .clk_i  (clk_i),
      .re_i   (feed_read || direct_grant_o),
      .raddr_i(direct_grant_o ? direct_row_i : feed_row),
      .rdata_o(stream_data),
      .we_i   (r_valid_i),
      .waddr_i(write_row),
      .wdata_i(r_data_i)
  );

  // FEEDER
  assign feed_row = {feed_tag, feed_index_q};
  assign feed_available = packet_valid && (seg_beats_q[feed_tag] > BurstCountW'(feed_index_q));
  assign feed_seg_end = (BurstCountW'(feed_index_q) == seg_rows_q[feed_tag] - 1'b1);
  assign packet_pop = feed_read && feed_seg_end;

  // A failed burst is logged once, as the feeder reads its last row.
  assign feed_report = feed_available && feed_seg_end && seg_error_q[feed_tag] && !feed_reported_q;
  assign err_valid_o = feed_report;
  assign feed_want = feed_available && feed_space && (!feed_report || err_ready_i);

  // The feeder and the direct path share the read port and take turns when both ask.
  assign direct_grant_o = direct_read_i && (!feed_want || turn_q);
  assign feed_read = feed_want && !direct_grant_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else begin
      if (feed_want && direct_read_i) begin
        turn_q <= !turn_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct_grant_o) begin
      direct_poison_q <= row_poison_q[direct_row_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      feed_index_q    <= '0;
      feed_reported_q <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      read_pending_q <= feed_read;
      if (feed_read) begin
        feed_reported_q <= 1'b0;
        if (feed_seg_end) begin
          feed_index_q <= '0;
        end else begin
          feed_index_q <= feed_index_q + 1'b1;
        end
      end else if (feed_report && err_ready_i) begin
        feed_reported_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (feed_read) begin
      read_poison_q <= row_poison_q[feed_row];
    end
  end

  always_comb begin
    err_report_o.cls    = ErrLocalAccess;
    err_report_o.addr   = {seg_addr_q[feed_tag], {RowOffsetW{1'b0}}};
    err_report_o.source = report_source(ReqNiOut, tile_id_i, seg_owner_q[feed_tag]);
  end

  // SEGMENT STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_busy_q <= '0;
    end else begin
      if (burst_fire) begin
        seg_busy_q[issue_tag] <= 1'b1;
      end
      if (packet_pop) begin
        seg_busy_q[feed_tag] <= 1'b0;
      end
      if (direct_free_i) begin
        seg_busy_q[direct_free_tag_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      seg_rows_q[issue_tag]   <= burst_rows;
      seg_beats_q[issue_tag]  <= '0;
      seg_error_q[issue_tag]  <= 1'b0;
      seg_addr_q[issue_tag]   <= issue_row;
      seg_owner_q[issue_tag]  <= issue_job.owner;
      seg_direct_q[issue_tag] <= issue_job.direct;
    end
    if (r_valid_i) begin
      seg_beats_q[r_tag_i] <= seg_beats_q[r_tag_i] + 1'b1;
      row_poison_q[write_row] <= r_error_i;
      if (r_error_i) begin
        seg_error_q[r_tag_i] <= 1'b1;
      end
    end
  end

  // DIRECT PATH
  assign direct_start_o = burst_fire && issue_job.direct;
  assign direct_start_tag_o = issue_tag;
  assign direct_start_row_o = issue_row;
  assign direct_start_rows_o = burst_rows;
  assign direct_start_first_lane_o = issue_started_q ? RowOffsetW'(0) : issue_job.first_lane;
  assign direct_start_last_lane_o = burst_last ? issue_job.last_lane : RowOffsetW'(RowBytes - 1);
  assign direct_start_delta_o = issue_job.delta;
  assign direct_start_owner_o = issue_job.owner;
  assign direct_start_ack_o = issue_job.ack;
  assign direct_beat_o = r_valid_i && seg_direct_q[r_tag_i];
  assign stream_data_o = stream_data;
  assign direct_poison_o = direct_poison_q;

  // ROW QUEUE
  // Four entries keep one row a cycle flowing past the read latency of the stream buffer.
  logic [          RowW-1:0] rows_data_q   [Prefetch];
  logic [      Prefetch-1:0] rows_poison_q;
  logic [     PrefetchW-1:0] rows_head_q;
  logic [     PrefetchW-1:0] rows_tail_q;
  logic [PrefetchCountW-1:0] rows_count_q;
  logic                      rows_pop;

  assign feed_space = (rows_count_q + PrefetchCountW'(read_pending_q)) < PrefetchCountW'(Prefetch);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rows_head_q  <= '0;
      rows_tail_q  <= '0;
      rows_count_q <= '0;
    end else begin
      if (read_pending_q) begin
        rows_tail_q <= rows_tail_q + 1'b1;
      end
      if (rows_pop) begin
        rows_head_q <= rows_head_q + 1'b1;
      end
      rows_count_q <= rows_count_q + PrefetchCountW'(read_pending_q) - PrefetchCountW'(rows_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      rows_data_q[rows_tail_q]   <= stream_data;
      rows_poison_q[rows_tail_q] <= read_poison_q;
    end
  end

  // PACKET CUTTER
  // Packets end at 256-byte blocks of the destination. A packet whose source ends inside a row
  // shares that row with the next packet of its job, so the row stays queued for it.
  typedef struct packed {
    noc_header_t           header;
    logic [RowOffsetW-1:0] source_lane;
    logic [RowsW-1:0]      rows;
    logic                  keep_last;
    logic                  last;
    logic [XferSlotW-1:0]  slot;
  } head_t;

  dma_job_t                  cut_job;
  logic                      cut_started_q;
  logic     [    PaddrW-1:0] cut_source_q;
  logic     [    PaddrW-1:0] cut_dest_q;
  logic     [     SizeW-1:0] cut_remaining_q;
  logic     [    PaddrW-1:0] cut_source;
  logic     [    PaddrW-1:0] cut_dest;
  logic     [     SizeW-1:0] cut_remaining;
  logic     [     RoomW-1:0] dest_room;
  logic     [     RoomW-1:0] cut_length;
  logic                      cut_last;
  logic     [RowOffsetW-1:0] source_end;
  head_t                     cut_head;
  head_t                     heads_q         [Heads];
  logic     [     HeadW-1:0] heads_head_q;
  logic     [     HeadW-1:0] heads_tail_q;
  logic     [HeadCountW-1:0] heads_count_q;
  logic                      cut_push;

  assign cut_job = cut_jobs_q[cut_head_q];
  assign cut_source = cut_started_q ? cut_source_q : cut_job.source;
  assign cut_dest = cut_started_q ? cut_dest_q : cut_job.dest;
  assign cut_remaining = cut_started_q ? cut_remaining_q : cut_job.size;
  assign dest_room = RoomW'(MaxPacketBytes) - RoomW'(cut_dest[BlockLsb-1:0]);
  assign cut_length = (cut_remaining < SizeW'(dest_room)) ? RoomW'(cut_remaining) : dest_room;
  assign cut_last = (cut_remaining == SizeW'(cut_length));
  assign source_end = cut_source[RowOffsetW-1:0] + cut_length[RowOffsetW-1:0];

  always_comb begin
    cut_head = '0;
    cut_head.header.dest_tile = cut_dest[TileBit-1:TileLsb];
    cut_head.header.source_tile = tile_id_i;
    cut_head.header.opcode = OpWrite;
    cut_head.header.length = PacketLenW'(cut_length - 1'b1);
    cut_head.header.domain = cut_job.owner;
    cut_head.header.target = cut_dest;
    cut_head.header.ack_addr = cut_job.ack;
    cut_head.header.incarnation = cut_job.stamp;
    cut_head.source_lane = cut_source[RowOffsetW-1:0];
    cut_head.rows = RowsW'(((PacketLenW + 1)'(cut_source[RowOffsetW-1:0]) + (PacketLenW + 1)'(cut_length - 1'b1))
                           >> RowOffsetW) + 1'b1;
    cut_head.keep_last = !cut_last && (source_end != '0);
    cut_head.last = cut_last;
    cut_head.slot = cut_job.slot;
  end

  assign cut_push = (cut_count_q != '0) && (heads_count_q != HeadCountW'(Heads));
  assign cut_pop  = cut_push && cut_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cut_started_q <= 1'b0;
      heads_head_q  <= '0;
      heads_tail_q  <= '0;
      heads_count_q <= '0;
    end else begin
      if (cut_push) begin
        cut_started_q <= !cut_last;
        heads_tail_q  <= heads_tail_q + 1'b1;
      end
      if (head_pop_i) begin
        heads_head_q <= heads_head_q + 1'b1;
      end
      heads_count_q <= heads_count_q + HeadCountW'(cut_push) - HeadCountW'(head_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_push) begin
      heads_q[heads_tail_q] <= cut_head;
      cut_source_q          <= cut_source + PaddrW'(cut_length);
      cut_dest_q            <= cut_dest + PaddrW'(cut_length);
      cut_remaining_q       <= cut_remaining - SizeW'(cut_length);
    end
  end

  // PACKETS
  // The last packet of a job waits while an earlier release is still pending.
  head_t             head;
  logic              head_valid;
  logic  [RowsW-1:0] pops_q;
  logic              keep_row;

  assign head = heads_q[heads_head_q];
  assign head_valid = (heads_count_q != '0) && !(head.last && release_valid_o);
  assign keep_row = head.keep_last && (pops_q == head.rows - 1'b1);
  assign rows_pop = row_pop_i && !keep_row;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (head_pop_i) begin
      pops_q <= '0;
    end else if (row_pop_i) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  assign head_valid_o = head_valid;
  assign head_header_o = head.header;
  assign head_source_lane_o = head.source_lane;
  assign row_valid_o = rows_count_q != '0;
  assign row_poison_o = rows_poison_q[rows_head_q];
  assign row_data_o = rows_data_q[rows_head_q];

  // RELEASE
  // A packet transfer's slot frees when its last packet has left, a direct one's when its last burst
  // has been asked for. The direct release waits in its own register while the output holds one.
  logic direct_release_move;

  assign direct_release_move = direct_release_q && !(head_pop_i && head.last)
      && (!release_valid_o || release_ready_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_valid_o  <= 1'b0;
      direct_release_q <= 1'b0;
    end else begin
      if ((head_pop_i && head.last) || direct_release_move) begin
        release_valid_o <= 1'b1;
      end else if (release_ready_i) begin
        release_valid_o <= 1'b0;
      end
      if (burst_fire && burst_last && issue_job.direct) begin
        direct_release_q <= 1'b1;
      end else if (direct_release_move) begin
        direct_release_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop_i && head.last) begin
      release_slot_o <= head.slot;
    end else if (direct_release_move) begin
      release_slot_o <= direct_slot_q;
    end
    if (burst_fire && burst_last && issue_job.direct) begin
      direct_slot_q <= issue_job.slot;
    end
  end

endmodule
