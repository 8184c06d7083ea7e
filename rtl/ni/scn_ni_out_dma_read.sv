// DRAM-source transfers of the cache build: read bursts into a stream buffer, then WRITE packets.
module scn_ni_out_dma_read
  import scn_pkg::*;
(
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

    // FLITS
    output logic  flit_valid_o,
    input  logic  flit_ready_i,
    output flit_t flit_o,

    // FINISHED TRANSFERS
    output logic                 release_valid_o,
    output logic [XferSlotW-1:0] release_slot_o,
    input  logic                 release_ready_i,

    // FAILED BURSTS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned BurstRows = 16;  // 512 bytes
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
    logic [RowAddrW-1:0] first_row;
    logic [RowAddrW-1:0] last_row;
    logic [DomainW-1:0]  owner;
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

  assign job_ready_o = (issue_count_q != JobCountW'(Jobs)) && (cut_count_q != JobCountW'(Jobs));
  assign job_push = job_valid_i && job_ready_o;
  assign job_last_byte = job_i.source + PaddrW'(job_i.size) - 1'b1;

  logic unused_last_byte;
  assign unused_last_byte = ^job_last_byte[RowOffsetW-1:0];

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
        cut_tail_q   <= cut_tail_q + 1'b1;
      end
      if (issue_pop) begin
        issue_head_q <= issue_head_q + 1'b1;
      end
      if (cut_pop) begin
        cut_head_q <= cut_head_q + 1'b1;
      end
      issue_count_q <= issue_count_q + JobCountW'(job_push) - JobCountW'(issue_pop);
      cut_count_q   <= cut_count_q + JobCountW'(job_push) - JobCountW'(cut_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      issue_jobs_q[issue_tail_q] <= '{
          first_row: job_i.source[PaddrW-1:RowOffsetW],
          last_row: job_last_byte[PaddrW-1:RowOffsetW],
          owner: job_i.owner
      };
      cut_jobs_q[cut_tail_q] <= job_i;
    end
  end

  // SEGMENTS
  // Burst tag t owns rows 16t to 16t+15 of the stream buffer from its AR until the feeder has read
  // its last row, so a burst is asked for only with room for all its beats.
  logic       [NumDmaBursts-1:0] seg_busy_q;
  logic       [NumDmaBursts-1:0] seg_error_q;
  logic       [ BurstCountW-1:0] seg_rows_q      [NumDmaBursts];
  logic       [ BurstCountW-1:0] seg_beats_q     [NumDmaBursts];
  logic       [    RowAddrW-1:0] seg_addr_q      [NumDmaBursts];
  logic       [     DomainW-1:0] seg_owner_q     [NumDmaBursts];
  logic       [  StreamRows-1:0] row_poison_q;

  // BURST ISSUER
  issue_job_t                    issue_job;
  logic                          issue_started_q;
  logic       [    RowAddrW-1:0] issue_row_q;
  logic       [     DmaTagW-1:0] issue_tag_q;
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

  assign ar_valid_o = (issue_count_q != '0) && !seg_busy_q[issue_tag_q];
  assign ar_addr_o = {issue_row, {RowOffsetW{1'b0}}};
  assign ar_len_o = AxiLenW'(burst_rows - 1'b1);
  assign ar_tag_o = issue_tag_q;
  assign burst_fire = ar_valid_o && ar_ready_i;
  assign issue_pop = burst_fire && burst_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_started_q <= 1'b0;
      issue_tag_q     <= '0;
    end else if (burst_fire) begin
      issue_started_q <= !burst_last;
      issue_tag_q     <= issue_tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      issue_row_q <= issue_row + RowAddrW'(burst_rows);
    end
  end

  // READ DATA
  // Beats always sink: the segment was reserved at the burst's AR.
  logic [  DmaTagW-1:0] feed_tag_q;
  logic [BurstRowW-1:0] feed_index_q;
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
      .re_i   (feed_read),
      .raddr_i(feed_row),
      .rdata_o(stream_data),
      .we_i   (r_valid_i),
      .waddr_i(write_row),
      .wdata_i(r_data_i)
  );

  // FEEDER
  assign feed_row = {feed_tag_q, feed_index_q};
  assign feed_available = seg_busy_q[feed_tag_q]
      && (seg_beats_q[feed_tag_q] > BurstCountW'(feed_index_q));
  assign feed_seg_end = (BurstCountW'(feed_index_q) == seg_rows_q[feed_tag_q] - 1'b1);

  // A failed burst is logged once, as the feeder reads its last row.
  assign feed_report = feed_available && feed_seg_end && seg_error_q[feed_tag_q] && !feed_reported_q;
  assign err_valid_o = feed_report;
  assign feed_read = feed_available && feed_space && (!feed_report || err_ready_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      feed_tag_q      <= '0;
      feed_index_q    <= '0;
      feed_reported_q <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      read_pending_q <= feed_read;
      if (feed_read) begin
        feed_reported_q <= 1'b0;
        if (feed_seg_end) begin
          feed_tag_q   <= feed_tag_q + 1'b1;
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
    err_report_o.addr   = {seg_addr_q[feed_tag_q], {RowOffsetW{1'b0}}};
    err_report_o.source = report_source(ReqNiOut, tile_id_i, seg_owner_q[feed_tag_q]);
  end

  // SEGMENT STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_busy_q <= '0;
    end else begin
      if (burst_fire) begin
        seg_busy_q[issue_tag_q] <= 1'b1;
      end
      if (feed_read && feed_seg_end) begin
        seg_busy_q[feed_tag_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      seg_rows_q[issue_tag_q]  <= burst_rows;
      seg_beats_q[issue_tag_q] <= '0;
      seg_error_q[issue_tag_q] <= 1'b0;
      seg_addr_q[issue_tag_q]  <= issue_row;
      seg_owner_q[issue_tag_q] <= issue_job.owner;
    end
    if (r_valid_i) begin
      seg_beats_q[r_tag_i] <= seg_beats_q[r_tag_i] + 1'b1;
      row_poison_q[write_row] <= r_error_i;
      if (r_error_i) begin
        seg_error_q[r_tag_i] <= 1'b1;
      end
    end
  end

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
  logic                      head_pop;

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
      if (head_pop) begin
        heads_head_q <= heads_head_q + 1'b1;
      end
      heads_count_q <= heads_count_q + HeadCountW'(cut_push) - HeadCountW'(head_pop);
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
  logic              packet_row_pop;
  logic  [RowsW-1:0] pops_q;
  logic              keep_row;

  assign head = heads_q[heads_head_q];
  assign head_valid = (heads_count_q != '0) && !(head.last && release_valid_o);
  assign keep_row = head.keep_last && (pops_q == head.rows - 1'b1);
  assign rows_pop = packet_row_pop && !keep_row;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (head_pop) begin
      pops_q <= '0;
    end else if (packet_row_pop) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  scn_ni_out_packetizer u_packetizer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid),
      .head_header_i     (head.header),
      .head_local_i      (1'b1),
      .head_source_lane_i(head.source_lane),
      .head_pop_o        (head_pop),
      .row_valid_i       (rows_count_q != '0),
      .row_poison_i      (rows_poison_q[rows_head_q]),
      .row_data_i        (rows_data_q[rows_head_q]),
      .row_pop_o         (packet_row_pop),
      .flit_valid_o      (flit_valid_o),
      .flit_ready_i      (flit_ready_i),
      .flit_o            (flit_o)
  );

  // RELEASE
  // The slot frees when the last packet of its transfer has left.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
    end else if (head_pop && head.last) begin
      release_valid_o <= 1'b1;
    end else if (release_ready_i) begin
      release_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop && head.last) begin
      release_slot_o <= head.slot;
    end
  end

endmodule
