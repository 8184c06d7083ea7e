// DRAM rows bound for the own scratchpad, written through NI-out's bank port and credited per burst.
module scn_ni_out_dma_direct
  import scn_pkg::*;
#(
    parameter int unsigned BurstRows = 16,
    parameter logic [ReqTagW-1:0] WriteTag  = '0,  // rtag of the row writes, burst tag in the low bits
    parameter logic [ReqTagW-1:0] AddTag = '0  // rtag of the counter adds, answered and ignored
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // BURSTS ASKED FOR
    input logic                         start_i,
    input logic [          DmaTagW-1:0] start_tag_i,
    input logic [PaddrW-RowOffsetW-1:0] start_row_i,
    input logic [  $clog2(BurstRows):0] start_rows_i,
    input logic [       RowOffsetW-1:0] start_first_lane_i,
    input logic [       RowOffsetW-1:0] start_last_lane_i,
    input logic [           PaddrW-1:0] start_delta_i,       // destination less source
    input logic [          DomainW-1:0] start_owner_i,
    input logic [           PaddrW-1:0] start_ack_i,

    // BEATS OF DIRECT BURSTS
    input logic               r_valid_i,
    input logic [DmaTagW-1:0] r_tag_i,
    input logic               r_error_i,

    // STREAM BUFFER, data the cycle after the grant
    output logic                                      read_o,
    output logic [$clog2(NumDmaBursts*BurstRows)-1:0] read_row_o,
    input  logic                                      read_grant_i,
    input  logic [                          RowW-1:0] read_data_i,
    input  logic                                      read_poison_i,

    // FREED SEGMENTS
    output logic               free_o,
    output logic [DmaTagW-1:0] free_tag_o,

    // REGION LOOKUP
    output logic lookup_o,
    output logic [PaddrW-1:0] lookup_addr_o,
    input logic lookup_grant_i,
    input region_hit_t lookup_result_i,
    input logic lookup_epoch_i,
    output logic [1:0] unlanded_o,  // checked bursts and adds not answered, per epoch

    // BANK PORT
    output logic                     bank_valid_o,
    input  logic                     bank_ready_i,
    output logic       [  BankW-1:0] bank_o,
    output bank_req_t                bank_req_o,
    input  logic                     rsp_valid_i,
    input  logic       [DmaTagW-1:0] rsp_tag_i,
    input  bank_resp_e               rsp_resp_i,

    // ERRORS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned BurstRowW = $clog2(BurstRows);
  localparam int unsigned BurstCountW = BurstRowW + 1;
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;
  localparam int unsigned LaneW = RowOffsetW;
  localparam int unsigned OpsW = BurstCountW + 1;  // two writes a row at most
  localparam int unsigned BytesW = BurstRowW + RowOffsetW + 1;
  localparam int unsigned BlockBit = RegionMinLog2 - RowOffsetW;  // row address bit of a 1 KiB block
  localparam int unsigned RowQueue = 4;
  localparam int unsigned QueueW = $clog2(RowQueue);
  localparam int unsigned RowQueueCountW = $clog2(RowQueue + 1);

  // SEGMENTS
  logic [NumDmaBursts-1:0] busy_q;
  logic [NumDmaBursts-1:0] checked_q;
  logic [NumDmaBursts-1:0] queued_q;  // waiting for its add
  logic [NumDmaBursts-1:0] mem_error_q;
  logic [NumDmaBursts-1:0] refused_q;  // failed lookup or refused write
  logic [NumDmaBursts-1:0] failed_q;  // any write answered other than okay
  logic [NumDmaBursts-1:0] block_q;  // 1 KiB block bit of the first destination byte
  logic [NumDmaBursts-1:0] allow_first_q;
  logic [NumDmaBursts-1:0] allow_last_q;
  logic [WayW-1:0] way_first_q[NumDmaBursts];
  logic [WayW-1:0] way_last_q[NumDmaBursts];
  logic [BurstCountW-1:0] rows_q[NumDmaBursts];
  logic [BurstCountW-1:0] arrived_q[NumDmaBursts];
  logic [BurstCountW-1:0] picked_q[NumDmaBursts];
  logic [BurstCountW-1:0] written_q[NumDmaBursts];  // rows whose writes have all been taken
  logic [OpsW-1:0] open_q[NumDmaBursts];  // writes taken and not yet answered
  logic [RowAddrW-1:0] row_q[NumDmaBursts];
  logic [LaneW-1:0] first_lane_q[NumDmaBursts];
  logic [LaneW-1:0] last_lane_q[NumDmaBursts];
  logic [PaddrW-1:0] delta_q[NumDmaBursts];
  logic [DomainW-1:0] owner_q[NumDmaBursts];
  logic [PaddrW-1:0] ack_q[NumDmaBursts];

  logic [NumDmaBursts-1:0] start_mask;
  logic [NumDmaBursts-1:0] check_done;
  logic [NumDmaBursts-1:0] complete;
  logic [NumDmaBursts-1:0] freed;

  assign start_mask = start_i ? (NumDmaBursts'(1) << start_tag_i) : '0;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rows_q[start_tag_i]       <= start_rows_i;
      row_q[start_tag_i]        <= start_row_i;
      first_lane_q[start_tag_i] <= start_first_lane_i;
      last_lane_q[start_tag_i]  <= start_last_lane_i;
      delta_q[start_tag_i]      <= start_delta_i;
      owner_q[start_tag_i]      <= start_owner_i;
      ack_q[start_tag_i]        <= start_ack_i;
    end
  end

  // CHECK
  // Two lookups a burst, of its first and last destination byte, once its first beat is in. A lookup
  // at the read request would keep a region that was unlocked and locked for another owner while the
  // read was open, so the check waits for the data. Bursts take turns round robin.
  typedef enum logic [1:0] {
    CheckIdle,
    CheckFirst,
    CheckLast
  } check_state_e;

  check_state_e                    check_state_q;
  logic                            check_valid;
  logic         [     DmaTagW-1:0] check_tag;
  logic         [     DmaTagW-1:0] check_tag_q;
  logic         [     DmaTagW-1:0] check_next;
  logic         [NumDmaBursts-1:0] check_waiting;
  logic         [NumDmaBursts-1:0] check_mask_q;
  logic         [NumDmaBursts-1:0] check_masked;
  logic         [NumDmaBursts-1:0] check_any;
  logic         [NumDmaBursts-1:0] check_one;
  logic                            check_start;
  logic                            check_pop;
  logic         [      PaddrW-1:0] check_first_q;
  logic         [      PaddrW-1:0] check_last_q;
  logic         [      PaddrW-1:0] head_first;
  logic         [      PaddrW-1:0] head_last;
  logic                            check_grant;
  logic                            add_lookup;
  logic                            land;
  region_t                         check_region;

  always_comb begin
    for (int t = 0; t < NumDmaBursts; t++) begin
      check_waiting[t] = busy_q[t] && !checked_q[t] && (arrived_q[t] != '0);
    end
  end

  assign check_masked = check_waiting & check_mask_q;
  assign check_any = (check_masked != '0) ? check_masked : check_waiting;
  assign check_one = check_any & (~check_any + 1'b1);
  assign check_valid = (check_waiting != '0);
  assign check_start = (check_state_q == CheckIdle) && check_valid;
  assign check_tag = check_tag_q;

  always_comb begin
    check_next = '0;
    for (int t = 0; t < NumDmaBursts; t++) begin
      if (check_one[t]) begin
        check_next |= DmaTagW'(t);
      end
    end
  end

  assign head_first = {row_q[check_next], first_lane_q[check_next]} + delta_q[check_next];
  assign head_last = {row_q[check_next] + RowAddrW'(rows_q[check_next] - 1'b1), last_lane_q[check_next]}
      + delta_q[check_next];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_mask_q <= '1;
    end else if (check_start) begin
      check_mask_q <= ~(check_one | (check_one - 1'b1));
    end
  end

  // The rules of a WRITE at the network input
  assign check_region = lookup_result_i.region;

  logic unused_region;
  assign unused_region = ^{lookup_result_i.index, check_region.size_log2, check_region.base,
      check_region.local_perm, check_region.remote_perm.read};
  assign land = lookup_result_i.hit && check_region.valid && (check_region.kind == KindScratchpad)
      && (check_region.owner == owner_q[check_tag]) && check_region.remote_perm.write
      && lookup_addr_o[TileBit] && (lookup_addr_o[TileBit-1:TileLsb] == tile_id_i)
      && !lookup_addr_o[AliasBit];

  assign check_grant = lookup_grant_i && !add_lookup && (check_state_q != CheckIdle);
  assign check_pop = check_grant && (check_state_q == CheckLast);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_state_q <= CheckIdle;
    end else begin
      unique case (check_state_q)
        CheckIdle: begin
          if (check_start) begin
            check_state_q <= CheckFirst;
          end
        end
        CheckFirst: begin
          if (check_grant) begin
            check_state_q <= CheckLast;
          end
        end
        CheckLast: begin
          if (check_grant) begin
            check_state_q <= CheckIdle;
          end
        end
        default: check_state_q <= CheckIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_start) begin
      check_tag_q   <= check_next;
      check_first_q <= head_first;
      check_last_q  <= head_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_grant && (check_state_q == CheckFirst)) begin
      allow_first_q[check_tag] <= land;
      way_first_q[check_tag]   <= check_region.way;
      block_q[check_tag]       <= check_first_q[RegionMinLog2];
    end
    if (check_grant && (check_state_q == CheckLast)) begin
      allow_last_q[check_tag] <= land;
      way_last_q[check_tag]   <= check_region.way;
    end
  end

  assign check_done = check_pop ? (NumDmaBursts'(1) << check_tag) : '0;

  logic [               1:0] add_unlanded;  // the burst add's own lookup

  // PICK
  // Any burst with a row in may go next, so bursts are written in the order their data returns.
  logic [  NumDmaBursts-1:0] candidates;
  logic [  NumDmaBursts-1:0] pick_mask_q;
  logic [  NumDmaBursts-1:0] pick_masked;
  logic [  NumDmaBursts-1:0] pick_any;
  logic [  NumDmaBursts-1:0] pick_one;
  logic [       DmaTagW-1:0] pick_tag;
  logic                      queue_space;
  logic                      pick;
  logic                      pending_q;
  logic [       DmaTagW-1:0] pending_tag_q;
  logic [     BurstRowW-1:0] pending_index_q;
  logic [RowQueueCountW-1:0] queue_count_q;

  always_comb begin
    for (int tag = 0; tag < NumDmaBursts; tag++) begin
      candidates[tag] = busy_q[tag] && checked_q[tag] && (arrived_q[tag] > picked_q[tag]);
    end
  end

  assign pick_masked = candidates & pick_mask_q;
  assign pick_any = (pick_masked != '0) ? pick_masked : candidates;
  assign pick_one = pick_any & (~pick_any + 1'b1);

  always_comb begin
    pick_tag = '0;
    for (int tag = 0; tag < NumDmaBursts; tag++) begin
      if (pick_one[tag]) begin
        pick_tag |= DmaTagW'(tag);
      end
    end
  end

  assign queue_space = (queue_count_q + RowQueueCountW'(pending_q)) < RowQueueCountW'(RowQueue);
  assign read_o = (candidates != '0) && queue_space;
  assign read_row_o = {pick_tag, picked_q[pick_tag][BurstRowW-1:0]};
  assign pick = read_o && read_grant_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_mask_q <= '1;
      pending_q   <= 1'b0;
    end else begin
      pending_q <= pick;
      if (pick) begin
        pick_mask_q <= ~(pick_one | (pick_one - 1'b1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      pending_tag_q   <= pick_tag;
      pending_index_q <= picked_q[pick_tag][BurstRowW-1:0];
    end
  end

  // ROW SHAPE
  // A source row falls into at most two destination rows, A and A+1, rotated by the lane difference.
  typedef struct packed {
    logic [DmaTagW-1:0]  tag;
    logic [RowW-1:0]     data;
    logic [LaneW-1:0]    shift;
    logic [RowAddrW-1:0] dest_row;
    logic                write_a;
    logic                write_b;
    logic [RowBytes-1:0] strb_a;
    logic [RowBytes-1:0] strb_b;
    logic [WayW-1:0]     way_a;
    logic [WayW-1:0]     way_b;
  } entry_t;

  logic   [ DmaTagW-1:0] shape_tag;
  logic   [RowAddrW-1:0] source_row;
  logic   [RowAddrW-1:0] dest_row;
  logic   [RowAddrW-1:0] dest_row_b;
  logic   [   LaneW-1:0] low_lane;
  logic   [   LaneW-1:0] high_lane;
  logic   [   LaneW-1:0] shift;
  logic   [     LaneW:0] low_end;
  logic   [     LaneW:0] high_end;
  logic                  need_a;
  logic                  need_b;
  logic                  use_last_a;
  logic                  use_last_b;
  entry_t                shaped;

  assign shape_tag = pending_tag_q;
  assign source_row = row_q[shape_tag] + RowAddrW'(pending_index_q);
  assign shift = delta_q[shape_tag][LaneW-1:0];
  assign dest_row = source_row + delta_q[shape_tag][PaddrW-1:LaneW];
  assign dest_row_b = dest_row + 1'b1;
  assign low_lane = (pending_index_q == '0) ? first_lane_q[shape_tag] : '0;
  assign high_lane = (BurstCountW'(pending_index_q) == rows_q[shape_tag] - 1'b1) ? last_lane_q[shape_tag] : '1;
  assign low_end = (LaneW + 1)'(low_lane) + (LaneW + 1)'(shift);
  assign high_end = (LaneW + 1)'(high_lane) + (LaneW + 1)'(shift);
  assign need_a = !low_end[LaneW];
  assign need_b = high_end[LaneW];
  assign use_last_a = dest_row[BlockBit] != block_q[shape_tag];
  assign use_last_b = dest_row_b[BlockBit] != block_q[shape_tag];

  always_comb begin
    shaped = '0;
    shaped.tag = shape_tag;
    shaped.data = read_data_i;
    shaped.shift = shift;
    shaped.dest_row = dest_row;
    shaped.way_a = use_last_a ? way_last_q[shape_tag] : way_first_q[shape_tag];
    shaped.way_b = use_last_b ? way_last_q[shape_tag] : way_first_q[shape_tag];
    shaped.write_a  = need_a && !read_poison_i
        && (use_last_a ? allow_last_q[shape_tag] : allow_first_q[shape_tag]);
    shaped.write_b  = need_b && !read_poison_i
        && (use_last_b ? allow_last_q[shape_tag] : allow_first_q[shape_tag]);
    for (int lane = 0; lane < RowBytes; lane++) begin
      shaped.strb_a[lane] = ((LaneW + 1)'(lane) >= low_end) && ((LaneW + 1)'(lane) <= high_end);
      shaped.strb_b[lane] = ((LaneW + 1)'(lane + RowBytes) >= low_end)
          && ((LaneW + 1)'(lane + RowBytes) <= high_end);
    end
  end

  // ROW QUEUE
  // Four entries keep one row a cycle flowing past the read latency of the stream buffer.
  entry_t              queue_q      [RowQueue];
  logic   [QueueW-1:0] queue_head_q;
  logic   [QueueW-1:0] queue_tail_q;
  logic                queue_pop;
  entry_t              head;

  assign head = queue_q[queue_head_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (pending_q) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + RowQueueCountW'(pending_q) - RowQueueCountW'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_q) begin
      queue_q[queue_tail_q] <= shaped;
    end
  end

  // ROW WRITES
  logic                second_q;  // part A of the head row has been taken
  logic                write_valid;
  logic                write_b;
  logic                write_taken;
  logic [RowAddrW-1:0] write_row;
  logic [    RowW-1:0] rotated;
  logic                row_done;

  assign write_b = !head.write_a || second_q;
  assign write_valid = (queue_count_q != '0) && (write_b ? head.write_b : head.write_a);
  assign write_row = write_b ? head.dest_row + 1'b1 : head.dest_row;
  assign row_done = (queue_count_q != '0) && (!write_valid || (write_taken && (write_b || !head.write_b)));
  assign queue_pop = row_done;

  always_comb begin
    for (int lane = 0; lane < RowBytes; lane++) begin
      rotated[lane*8+:8] = head.data[LaneW'(LaneW'(lane)-head.shift)*8+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (queue_pop) begin
      second_q <= 1'b0;
    end else if (write_taken) begin
      second_q <= 1'b1;
    end
  end

  // ADDS
  // The lowest complete burst queues for its add, which reports its errors first. The burst at the head
  // is copied into registers before its add starts, because a 16-way select of its fields behind the tag
  // queue was too slow to drive the bank port and the error report in the same cycle.
  logic                    done_push;
  logic      [DmaTagW-1:0] done_push_tag;
  logic                    done_valid;
  logic                    done_pop;
  logic      [DmaTagW-1:0] done_tag;
  logic      [ BytesW-1:0] bytes;
  logic                    add_done;
  logic                    burst_valid_q;
  logic      [DmaTagW-1:0] burst_tag_q;
  logic      [ PaddrW-1:0] burst_ack_q;
  logic      [DomainW-1:0] burst_owner_q;
  logic      [ BytesW-1:0] burst_bytes_q;
  logic                    burst_mem_error_q;
  logic                    burst_refused_q;
  logic                    burst_failure_q;
  logic      [ PaddrW-1:0] burst_memory_addr_q;
  logic      [ PaddrW-1:0] burst_refused_addr_q;
  logic                    add_valid;
  logic                    add_ready;
  logic      [  BankW-1:0] add_bank;
  bank_req_t               add_req;
  logic                    bank_held_q;
  logic                    bank_add_q;
  logic                    bank_add;

  always_comb begin
    for (int t = 0; t < NumDmaBursts; t++) begin
      complete[t] = busy_q[t] && checked_q[t] && !queued_q[t] && (arrived_q[t] == rows_q[t])
          && (written_q[t] == rows_q[t]) && (open_q[t] == '0);
    end
  end

  always_comb begin
    done_push_tag = '0;
    for (int t = NumDmaBursts - 1; t >= 0; t--) begin
      if (complete[t]) begin
        done_push_tag = DmaTagW'(t);
      end
    end
  end

  assign done_push = (complete != '0);

  scn_ni_out_tag_fifo u_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (done_push),
      .tag_i  (done_push_tag),
      .pop_i  (done_pop),
      .valid_o(done_valid),
      .tag_o  (done_tag)
  );

  assign bytes = {rows_q[done_tag], LaneW'(0)} - BytesW'(first_lane_q[done_tag]) - BytesW'(RowBytes - 1)
      + BytesW'(last_lane_q[done_tag]);
  assign done_pop = done_valid && (!burst_valid_q || add_done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
    end else if (done_pop) begin
      burst_valid_q <= 1'b1;
    end else if (add_done) begin
      burst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_pop) begin
      burst_tag_q          <= done_tag;
      burst_ack_q          <= ack_q[done_tag];
      burst_owner_q        <= owner_q[done_tag];
      burst_bytes_q        <= bytes;
      burst_mem_error_q    <= mem_error_q[done_tag];
      burst_refused_q      <= refused_q[done_tag];
      burst_failure_q      <= mem_error_q[done_tag] || refused_q[done_tag] || failed_q[done_tag];
      burst_memory_addr_q  <= {row_q[done_tag], LaneW'(0)};
      burst_refused_addr_q <= {row_q[done_tag], first_lane_q[done_tag]} + delta_q[done_tag];
    end
  end

  logic [PaddrW-1:0] add_lookup_addr;

  scn_ni_out_counter_add #(
      .BytesW(BytesW),
      .AddTag(AddTag)
  ) u_add (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .valid_i        (burst_valid_q),
      .done_o         (add_done),
      .ack_i          (burst_ack_q),
      .owner_i        (burst_owner_q),
      .bytes_i        (burst_bytes_q),
      .failure_i      (burst_failure_q),
      .memory_error_i (burst_mem_error_q),
      .memory_addr_i  (burst_memory_addr_q),
      .refused_i      (burst_refused_q),
      .refused_addr_i (burst_refused_addr_q),
      .lookup_o       (add_lookup),
      .lookup_addr_o  (add_lookup_addr),
      .lookup_grant_i (lookup_grant_i),
      .lookup_result_i(lookup_result_i),
      .lookup_epoch_i (lookup_epoch_i),
      .unlanded_o     (add_unlanded),
      .bank_valid_o   (add_valid),
      .bank_ready_i   (add_ready),
      .bank_o         (add_bank),
      .bank_req_o     (add_req),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_report_o   (err_report_o)
  );

  // UNLANDED BURSTS
  // A burst counts in the epoch of its first lookup until its last write is answered. A fence
  // between its two lookups leaves it in the earlier epoch, which the walk waits for.
  logic [NumDmaBursts-1:0] epoch_q;
  logic                    unlanded_add;
  logic [             1:0] burst_unlanded;

  assign unlanded_add = check_grant && (check_state_q == CheckFirst);

  always_ff @(posedge clk_i) begin
    if (unlanded_add) begin
      epoch_q[check_tag] <= lookup_epoch_i;
    end
  end

  scn_epoch_count #(
      .CountW(DmaTagW + 1)
  ) u_unlanded (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .add_i         (unlanded_add),
      .add_epoch_i   (lookup_epoch_i),
      .remove_i      (done_push),
      .remove_epoch_i(epoch_q[done_push_tag]),
      .unlanded_o    (burst_unlanded)
  );

  assign unlanded_o = burst_unlanded | add_unlanded;

  // The add goes first; a lookup of the checker waits behind it.
  assign lookup_o = add_lookup || (check_state_q != CheckIdle);
  assign lookup_addr_o = add_lookup ? add_lookup_addr
      : ((check_state_q == CheckLast) ? check_last_q : check_first_q);

  assign free_o = add_done;
  assign free_tag_o = burst_tag_q;
  assign freed = add_done ? (NumDmaBursts'(1) << burst_tag_q) : '0;

  // BANK PORT
  // Adds go first; an offer waiting for ready keeps the port.
  assign bank_add = bank_held_q ? bank_add_q : add_valid;
  assign write_taken = write_valid && !bank_add && bank_ready_i;
  assign add_ready = bank_add && bank_ready_i;
  assign bank_valid_o = bank_add ? add_valid : write_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_held_q <= 1'b0;
      bank_add_q  <= 1'b0;
    end else begin
      bank_held_q <= bank_valid_o && !bank_ready_i;
      bank_add_q  <= bank_add;
    end
  end

  always_comb begin
    if (bank_add) begin
      bank_o     = add_bank;
      bank_req_o = add_req;
    end else begin
      bank_o              = write_row[BankLsb-RowOffsetW+:BankW];
      bank_req_o          = '0;
      bank_req_o.tile     = tile_id_i;
      bank_req_o.domain   = owner_q[head.tag];
      bank_req_o.op       = BopWrite;
      bank_req_o.way      = write_b ? head.way_b : head.way_a;
      bank_req_o.tag      = write_row[TagLsb-RowOffsetW+:TagW];
      bank_req_o.bank_set = write_row[SetLsb+BankW-RowOffsetW+:BankSetW];
      bank_req_o.row      = write_row[0];
      bank_req_o.owner    = owner_q[head.tag];
      bank_req_o.strb     = write_b ? head.strb_b : head.strb_a;
      bank_req_o.data     = rotated;
      bank_req_o.rtag     = WriteTag | ReqTagW'(head.tag);
    end
  end

  // SEGMENT STATE
  logic unused_row_high;
  assign unused_row_high = ^{write_row[RowAddrW-1], dest_row_b[RowAddrW-1:BlockBit+1],
      dest_row_b[BlockBit-1:0]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      checked_q <= '0;
      queued_q  <= '0;
    end else begin
      busy_q    <= (busy_q | start_mask) & ~freed;
      checked_q <= (checked_q | check_done) & ~start_mask;
      queued_q  <= (queued_q | (done_push ? (NumDmaBursts'(1) << done_push_tag) : '0)) & ~freed;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumDmaBursts; t++) begin
      if (start_mask[t]) begin
        arrived_q[t]   <= '0;
        picked_q[t]    <= '0;
        written_q[t]   <= '0;
        open_q[t]      <= '0;
        mem_error_q[t] <= 1'b0;
        refused_q[t]   <= 1'b0;
        failed_q[t]    <= 1'b0;
      end else begin
        if (r_valid_i && (r_tag_i == DmaTagW'(t))) begin
          arrived_q[t] <= arrived_q[t] + 1'b1;
          if (r_error_i) begin
            mem_error_q[t] <= 1'b1;
          end
        end
        if (pick && (pick_tag == DmaTagW'(t))) begin
          picked_q[t] <= picked_q[t] + 1'b1;
        end
        if (queue_pop && (head.tag == DmaTagW'(t))) begin
          written_q[t] <= written_q[t] + 1'b1;
        end
        open_q[t] <= open_q[t] + OpsW'(write_taken && (head.tag == DmaTagW'(t)))
            - OpsW'(rsp_valid_i && (rsp_tag_i == DmaTagW'(t)));
        if (check_grant && (check_tag == DmaTagW'(t)) && !land) begin
          refused_q[t] <= 1'b1;
        end
        if (rsp_valid_i && (rsp_tag_i == DmaTagW'(t)) && (rsp_resp_i != BrspOkay)) begin
          failed_q[t] <= 1'b1;
          if (rsp_resp_i == BrspError) begin
            refused_q[t] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
