// Reply output: DATA, PUT_ACK, RDATA and ACK of the entries and the packet slots, with their payload rows.
module scn_home_out
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Jobs     = 4,
    parameter int unsigned DataRows = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,

    scn_home_reply_if.sink      entry_reply,
    scn_home_reply_if.sink      slot_reply,
    scn_home_row_read_if.reader row_read,
    scn_flit_if.source          flit_out
);

  localparam int unsigned JobW = $clog2(Jobs);
  localparam int unsigned JobPtrW = JobW + 1;
  localparam int unsigned DataW = $clog2(DataRows);
  localparam int unsigned DataCountW = $clog2(DataRows + 1);
  localparam int unsigned RowCountW = 4;  // 0 to 9 rows
  localparam int unsigned ShiftW = RowOffsetW + 1;  // bytes, 1 to 32
  localparam int unsigned SpanW = PacketLenW + 1;
  localparam logic [DataW-1:0] LastData = DataW'(DataRows - 1);

  // A reply as queued: its header and where its payload comes from.
  typedef struct packed {
    logic from_slots;
    logic [4:0] tag;
    logic drop;  // an ACK that no one is owed
    coh_header_t header;
    row_pool_e pool;
    logic [LinesPerPacket-1:0][EntryW-1:0] entries;
    logic [NcSlotW-1:0] slot;
    logic first_row;  // row of the first line that holds the first byte
    logic [RowCountW-1:0] source_rows;  // rows read
    logic [RowCountW-1:0] data_flits;  // rows sent
    logic lead;  // first row read before the first flit
    logic [ShiftW-1:0] shift;  // bytes from the older of two rows
  } job_t;

  // ROUND ROBIN AT PACKET BOUNDARIES
  // A taken reply is registered before it is formatted, to keep the entries' reply choice off this
  // unit's header logic.
  logic           turn_q;  // 1 when the slots go first
  logic           full;
  logic           entry_take;
  logic           slot_take;
  logic           taken_valid_q;
  logic           taken_from_slots_q;
  logic           room;
  logic           move;
  // Row counts are computed here from the targets and the length
  /* verilator lint_off UNUSEDSIGNAL */
  reply_request_t taken_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign move              = taken_valid_q && !full;
  assign room              = !taken_valid_q || !full;

  // Nothing is taken while in reset
  assign entry_reply.ready = rst_ni && room && (!turn_q || !slot_reply.valid);
  assign slot_reply.ready  = rst_ni && room && (turn_q || !entry_reply.valid);
  assign entry_take        = entry_reply.valid && entry_reply.ready;
  assign slot_take         = slot_reply.valid && slot_reply.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_q        <= 1'b0;
      taken_valid_q <= 1'b0;
    end else begin
      if (entry_take || slot_take) begin
        turn_q        <= entry_take;
        taken_valid_q <= 1'b1;
      end else if (move) begin
        taken_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_take || slot_take) begin
      taken_q            <= slot_take ? slot_reply.request : entry_reply.request;
      taken_from_slots_q <= slot_take;
    end
  end

  // HEADER
  // Payload row counts follow from the lane of each target and the length.
  function automatic logic [RowCountW-1:0] rows_of(logic [RowOffsetW-1:0] lane,
                                                   logic [PacketLenW-1:0] length);
    logic [SpanW-1:0] span;
    span = SpanW'(lane) + SpanW'(length);
    return RowCountW'(span >> RowOffsetW) + 1'b1;
  endfunction

  job_t                  formatted;
  logic [RowOffsetW-1:0] reply_lane;  // first lane of the reply's target
  logic [  RowOffsetW:0] lane_difference;

  always_comb begin
    formatted                      = '0;
    formatted.from_slots           = taken_from_slots_q;
    formatted.tag                  = taken_from_slots_q ? taken_q.slot : taken_q.entries[0];
    formatted.pool                 = taken_q.pool;
    formatted.entries              = taken_q.entries;
    formatted.slot                 = taken_q.slot;
    formatted.first_row            = (taken_q.pool == PoolEntry) && taken_q.target[RowOffsetW];
    formatted.shift                = ShiftW'(RowBytes);
    formatted.header.source_tile   = tile_id_i;
    formatted.header.dest_tile     = taken_q.dest_tile;
    formatted.header.incarnation   = taken_q.incarnation;
    formatted.header.flags.error   = taken_q.error;
    formatted.header.flags.failure = taken_q.failure;
    reply_lane                     = taken_q.target[RowOffsetW-1:0];
    lane_difference                = '0;

    unique case (taken_q.kind)
      ReplyData: begin
        formatted.header.opcode   = OpCohReply;
        formatted.header.sub_op   = SubData;
        formatted.header.target   = taken_q.target;
        formatted.header.req_tag  = taken_q.req_tag;
        formatted.header.req_gen  = taken_q.req_gen;
        formatted.header.home_tag = taken_q.home_tag;
        formatted.header.home_gen = taken_q.home_gen;
        formatted.header.home_inc = incarnation_i;
        if (!taken_q.failure) begin
          formatted.header.length      = PacketLenW'(LineBytes - 1);
          formatted.header.grant       = taken_q.grant;
          formatted.header.word_poison = taken_q.word_poison;
          formatted.source_rows        = RowCountW'(RowsPerLine);
          formatted.data_flits         = RowCountW'(RowsPerLine);
        end
      end
      ReplyPutAck: begin
        formatted.header.opcode  = OpCohReply;
        formatted.header.sub_op  = SubPutAck;
        formatted.header.target  = taken_q.target;
        formatted.header.req_tag = taken_q.req_tag;
        formatted.header.req_gen = taken_q.req_gen;
      end
      ReplyRdata: begin
        formatted.header.opcode     = OpRdata;
        formatted.header.length     = taken_q.length;
        formatted.header.domain     = taken_q.domain;
        formatted.header.core_tag   = taken_q.core_tag;
        formatted.header.flags.core = taken_q.core;
        if (taken_q.core) begin
          formatted.header.target = taken_q.target;
        end else begin
          reply_lane                 = taken_q.return_addr[RowOffsetW-1:0];
          formatted.header.dest_tile = taken_q.return_addr[TileLsb+:TileW];
          formatted.header.target    = taken_q.return_addr;
          formatted.header.ack_addr  = taken_q.ack_addr;
        end
        // The payload moves from the READ's lanes to the lanes of the RDATA's target.
        lane_difference = {1'b0, taken_q.target[RowOffsetW-1:0]} - {1'b0, reply_lane};
        if (!taken_q.failure) begin
          formatted.source_rows = rows_of(taken_q.target[RowOffsetW-1:0], taken_q.length);
          formatted.data_flits  = rows_of(reply_lane, taken_q.length);
          formatted.lead        = !lane_difference[RowOffsetW] && (lane_difference != '0);
          if (lane_difference != '0) begin
            formatted.shift = {1'b0, lane_difference[RowOffsetW-1:0]};
          end
        end
      end
      default: begin
        formatted.header.opcode     = OpAck;
        formatted.header.length     = taken_q.length;
        formatted.header.domain     = taken_q.domain;
        formatted.header.core_tag   = taken_q.core_tag;
        formatted.header.flags.core = taken_q.core;
        if (!taken_q.core) begin
          formatted.header.dest_tile = taken_q.ack_addr[TileLsb+:TileW];
          formatted.header.target    = taken_q.ack_addr;
          formatted.drop             = (taken_q.ack_addr == '0);
        end
      end
    endcase
  end

  // JOBS
  // Taken replies wait in order. The reader walks them ahead of the sender, which can also pass the
  // reader on replies without payload, so a place is free only once both have left it.
  job_t               jobs_q      [Jobs];
  logic [JobPtrW-1:0] write_ptr_q;
  logic [JobPtrW-1:0] read_ptr_q;
  logic [JobPtrW-1:0] send_ptr_q;

  assign full = ((write_ptr_q - read_ptr_q) == JobPtrW'(Jobs))
      || ((write_ptr_q - send_ptr_q) == JobPtrW'(Jobs));

  always_ff @(posedge clk_i) begin
    if (move) begin
      jobs_q[write_ptr_q[JobW-1:0]] <= formatted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (move) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // ROW READS
  logic                  data_fire_q;  // a row arrives this cycle
  logic [DataCountW-1:0] data_count_q;
  // The reader uses only the row fields of its job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                  read_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  read_pending;
  logic [ RowCountW-1:0] read_count_q;
  logic [           2:0] read_position;  // counted from row 0 of the first line
  logic                  read_credit;
  logic                  read_fire;
  logic                  read_skip;
  logic                  read_done;

  assign read_job = jobs_q[read_ptr_q[JobW-1:0]];
  assign read_pending = (read_ptr_q != write_ptr_q);
  assign read_credit = ({1'b0, data_count_q} + (DataCountW + 1)'(data_fire_q))
      < (DataCountW + 1)'(DataRows);
  assign read_position = read_count_q[2:0] + 3'(read_job.first_row);

  assign row_read.valid = read_pending && (read_count_q != read_job.source_rows) && read_credit;
  assign row_read.addr.pool = read_job.pool;
  assign row_read.addr.index = (read_job.pool == PoolEntry)
      ? RowIndexW'({read_job.entries[read_position[2:1]], read_position[0]})
      : RowIndexW'({read_job.slot, read_count_q[2:0]});

  assign read_fire = row_read.valid && row_read.ready;
  assign read_skip = read_pending && (read_job.source_rows == '0);
  assign read_done = read_skip || (read_fire && (read_count_q + 1'b1 == read_job.source_rows));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr_q   <= '0;
      read_count_q <= '0;
      data_fire_q  <= 1'b0;
    end else begin
      data_fire_q <= read_fire;
      if (read_done) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        read_count_q <= '0;
      end else if (read_fire) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  // ROW DATA
  // Rows wait here while the link is held; one that arrives to an empty queue can go straight out.
  logic [ RowW-1:0] data_q      [DataRows];
  logic [DataW-1:0] data_head_q;
  logic [DataW-1:0] data_tail_q;
  logic             row_ready;
  logic [ RowW-1:0] row_data;
  logic             row_pop;
  logic             data_push;
  logic             data_pop;

  assign row_ready = (data_count_q != '0) || row_read.rvalid;
  assign row_data  = (data_count_q != '0) ? data_q[data_head_q] : row_read.rdata;
  assign data_push = row_read.rvalid && !(row_pop && (data_count_q == '0));
  assign data_pop  = row_pop && (data_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_head_q  <= '0;
      data_tail_q  <= '0;
      data_count_q <= '0;
    end else begin
      if (data_push) begin
        data_tail_q <= (data_tail_q == LastData) ? '0 : data_tail_q + 1'b1;
      end
      if (data_pop) begin
        data_head_q <= (data_head_q == LastData) ? '0 : data_head_q + 1'b1;
      end
      data_count_q <= data_count_q + DataCountW'(data_push) - DataCountW'(data_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_push) begin
      data_q[data_tail_q] <= row_read.rdata;
    end
  end

  // SENDER
  logic                  out_valid_q;
  flit_t                 out_flit_q;
  logic                  out_from_slots_q;
  logic  [          4:0] out_tag_q;
  // The sender uses no row address of its job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                  send_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  send_pending;
  logic  [RowCountW-1:0] send_index_q;  // 0 for the head, k + 1 for data flit k
  logic  [RowCountW-1:0] send_taken_q;  // rows taken of the job
  logic  [     RowW-1:0] older_q;  // last row taken
  logic                  at_head;
  logic                  take_row;
  logic                  send_last;
  logic                  out_free;
  logic                  send_go;
  logic                  drop_go;
  logic  [   2*RowW-1:0] window;
  logic  [     RowW-1:0] payload;

  assign send_job = jobs_q[send_ptr_q[JobW-1:0]];
  assign send_pending = (send_ptr_q != write_ptr_q);
  assign at_head = (send_index_q == '0);
  assign take_row = at_head ? send_job.lead : (send_taken_q != send_job.source_rows);
  assign send_last = at_head ? (send_job.data_flits == '0) : (send_index_q == send_job.data_flits);
  assign out_free = !out_valid_q || flit_out.ready;
  assign send_go = send_pending && !send_job.drop && out_free && (!take_row || row_ready);
  assign drop_go = send_pending && send_job.drop && !out_valid_q;
  assign row_pop = send_go && take_row;

  // A flit past the last row read takes zeros in the lanes beyond the payload.
  assign window = {take_row ? row_data : '0, older_q};
  assign payload = RowW'(window >> {send_job.shift, 3'b000});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_ptr_q   <= '0;
      send_index_q <= '0;
      send_taken_q <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (send_go) begin
        out_valid_q <= 1'b1;
      end else if (flit_out.ready) begin
        out_valid_q <= 1'b0;
      end
      if (drop_go || (send_go && send_last)) begin
        send_ptr_q   <= send_ptr_q + 1'b1;
        send_index_q <= '0;
        send_taken_q <= '0;
      end else if (send_go) begin
        send_index_q <= send_index_q + 1'b1;
        if (take_row) begin
          send_taken_q <= send_taken_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_go) begin
      out_flit_q.cls    <= ClassReply;
      out_flit_q.head   <= at_head;
      out_flit_q.tail   <= send_last;
      out_flit_q.poison <= 1'b0;
      out_flit_q.data   <= at_head ? FlitW'(send_job.header) : payload;
      out_from_slots_q  <= send_job.from_slots;
      out_tag_q         <= send_job.tag;
      if (take_row) begin
        older_q <= row_data;
      end else if (at_head) begin
        older_q <= '0;
      end
    end
  end

  assign flit_out.valid = out_valid_q;
  assign flit_out.flit  = out_flit_q;

  // SENT
  logic out_sent;

  assign out_sent = out_valid_q && flit_out.ready && out_flit_q.tail;

  assign entry_reply.sent = (out_sent && !out_from_slots_q) || (drop_go && !send_job.from_slots);
  assign slot_reply.sent = (out_sent && out_from_slots_q) || (drop_go && send_job.from_slots);
  assign entry_reply.sent_tag = drop_go ? send_job.tag : out_tag_q;
  assign slot_reply.sent_tag = drop_go ? send_job.tag : out_tag_q;

endmodule
