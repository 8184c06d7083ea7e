// AXI4 master of the memory tile: DRAM bursts of the transaction entries and of the packet slots.
module scn_home_mem
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BURSTS
    scn_home_dram_if.sink     dram,
    scn_home_slot_dram_if.mem slots,

    // ROWS
    scn_home_row_write_if.writer rows_write,
    scn_home_row_read_if.reader  rows_read,

    // ERRORS AND STATUS
           scn_home_err_if.reporter err,
    output logic                    outstanding_o,

    // MEMORY PORT
    output logic [  MemIdW-1:0] m_axi_awid,
    output logic [  PaddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  MemIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  MemIdW-1:0] m_axi_arid,
    output logic [  PaddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  MemIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned Ids = 1 << MemIdW;
  localparam int unsigned Sources = 2;
  localparam int unsigned SourceEntry = 0;
  localparam int unsigned SourceSlot = 1;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned BlockByteW = $clog2(MaxPacketBytes);
  localparam int unsigned BlockRowW = $clog2(SlotRows);
  localparam int unsigned BeatW = $clog2(LinesPerPacket * RowsPerLine);
  localparam int unsigned WordsPerRowW = WordsPerLine / RowsPerLine;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [2:0] SizeRow = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef struct packed {
    logic                                        write;
    logic                                        slot_owner;   // else the entries
    logic [TileW-1:0]                            tile;
    logic [LineW-1:0]                            first_line;
    logic [PacketLineW-1:0]                      last_line;
    logic [LinesPerPacket-1:0]                   lines;        // lines of its 256-byte block
    logic [LinesPerPacket-1:0][EntryW-1:0]       entries;
    logic [LinesPerPacket-1:0][WordsPerLine-1:0] word_poison;
    logic [NcSlotW-1:0]                          slot;
    logic [BlockByteW-1:0]                       first_byte;
    logic [BlockByteW-1:0]                       last_byte;
    logic                                        over;         // read beats written over the rows
  } burst_t;

  localparam int unsigned BurstW = $bits(burst_t);

  function automatic logic [LinesPerPacket-1:0] block_lines(logic [PacketLineW-1:0] first_line,
                                                            logic [PacketLineW-1:0] last_line);
    logic [PacketLineW:0] first;
    logic [PacketLineW:0] last;
    logic [LinesPerPacket-1:0] lines;
    first = {1'b0, first_line};
    last  = first + {1'b0, last_line};
    for (int unsigned line = 0; line < LinesPerPacket; line++) begin
      lines[line] = ((PacketLineW + 1)'(line) >= first) && ((PacketLineW + 1)'(line) <= last);
    end
    return lines;
  endfunction

  function automatic logic overlaps(
      logic [LineW-PacketLineW-1:0] a_block, logic [LinesPerPacket-1:0] a_lines,
      logic [LineW-PacketLineW-1:0] b_block, logic [LinesPerPacket-1:0] b_lines);
    return (a_block == b_block) && ((a_lines & b_lines) != '0);
  endfunction

  function automatic logic [MemIdW-1:0] first_free(logic [Ids-1:0] busy);
    logic [MemIdW-1:0] id;
    id = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        id = MemIdW'(i);
      end
    end
    return id;
  endfunction

  // SOURCE QUEUES
  burst_t [Sources-1:0] incoming;
  burst_t [Sources-1:0] head;
  logic [Sources-1:0] head_valid;
  logic [Sources-1:0] queue_full;
  logic [Sources-1:0] queue_push;
  logic [Sources-1:0] queue_pop;
  logic [Sources-1:0][$clog2(QueueDepth + 1)-1:0] queue_count;

  always_comb begin
    incoming[SourceEntry] = '0;
    incoming[SourceEntry].write = dram.request.write;
    incoming[SourceEntry].tile = dram.request.tile;
    incoming[SourceEntry].first_line = dram.request.first_line;
    incoming[SourceEntry].last_line = dram.request.last_line;
    incoming[SourceEntry].lines =
        block_lines(dram.request.first_line[PacketLineW-1:0], dram.request.last_line);
    incoming[SourceEntry].entries = dram.request.entries;
    incoming[SourceEntry].word_poison = dram.request.word_poison;
    incoming[SourceEntry].over = dram.request.over;

    incoming[SourceSlot] = '0;
    incoming[SourceSlot].write = slots.write;
    incoming[SourceSlot].slot_owner = 1'b1;
    incoming[SourceSlot].tile = slots.tile;
    incoming[SourceSlot].first_line = slots.first_line;
    incoming[SourceSlot].last_line = slots.last_line;
    incoming[SourceSlot].lines = block_lines(slots.first_line[PacketLineW-1:0], slots.last_line);
    incoming[SourceSlot].slot = slots.slot;
    incoming[SourceSlot].first_byte = slots.first_byte;
    incoming[SourceSlot].last_byte = slots.last_byte;
    incoming[SourceSlot].over = 1'b1;
  end

  assign dram.ready = !queue_full[SourceEntry];
  assign slots.ready = !queue_full[SourceSlot];
  assign queue_push[SourceEntry] = dram.valid && dram.ready;
  assign queue_push[SourceSlot] = slots.valid && slots.ready;

  for (genvar source = 0; source < Sources; source++) begin : g_queue
    assign head_valid[source] = (queue_count[source] != '0);
    assign queue_full[source] = (queue_count[source] == $clog2(QueueDepth + 1)'(QueueDepth));

    scn_home_mem_fifo #(
        .Width(BurstW),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (queue_push[source]),
        .data_i (incoming[source]),
        .pop_i  (queue_pop[source]),
        .data_o (head[source]),
        .count_o(queue_count[source])
    );
  end

  // ID TABLES
  // An ID stays busy from its address until its completion has been passed on.
  logic   [              Ids-1:0] read_busy_q;
  logic   [              Ids-1:0] write_busy_q;
  burst_t                         read_table_q    [Ids];
  burst_t                         write_table_q   [Ids];

  // LINE CONFLICTS
  // A burst waits while an outstanding burst of either channel touches one of its lines. The heads are
  // compared with the tables in one cycle and the outcome is used in the next, together with a compare
  // against the one burst issued in between, which the tables did not hold yet.
  logic   [          Sources-1:0] conflict;
  logic   [          Sources-1:0] conflict_q;
  logic   [          Sources-1:0] known_q;
  logic   [          Sources-1:0] recent_conflict;
  logic                           recent_valid_q;
  logic   [LineW-PacketLineW-1:0] recent_block_q;
  logic   [   LinesPerPacket-1:0] recent_lines_q;

  always_comb begin
    conflict = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      for (int unsigned id = 0; id < Ids; id++) begin
        if ((read_busy_q[id] && overlaps(
                read_table_q[id].first_line[LineW-1:PacketLineW],
                read_table_q[id].lines,
                head[source].first_line[LineW-1:PacketLineW],
                head[source].lines
            )) || (write_busy_q[id] && overlaps(
                write_table_q[id].first_line[LineW-1:PacketLineW],
                write_table_q[id].lines,
                head[source].first_line[LineW-1:PacketLineW],
                head[source].lines
            ))) begin
          conflict[source] = 1'b1;
        end
      end
    end
  end

  // ISSUE
  // One burst a cycle, round robin between the two queues.
  logic                 ar_valid_q;
  logic                 aw_valid_q;
  logic                 ar_open;
  logic                 aw_open;
  logic   [ MemIdW-1:0] read_id;
  logic   [ MemIdW-1:0] write_id;
  logic                 read_free;
  logic                 write_free;
  logic   [Sources-1:0] eligible;
  logic                 slot_first_q;
  logic                 issue;
  logic                 issue_slot;
  burst_t               issued;
  logic                 issue_read;
  logic                 issue_write;

  assign ar_open = !ar_valid_q || m_axi_arready;
  assign aw_open = !aw_valid_q || m_axi_awready;
  assign read_id = first_free(read_busy_q);
  assign write_id = first_free(write_busy_q);
  assign read_free = !(&read_busy_q);
  assign write_free = !(&write_busy_q);

  for (genvar source = 0; source < Sources; source++) begin : g_eligible
    assign recent_conflict[source] = recent_valid_q && overlaps(
        recent_block_q,
        recent_lines_q,
        head[source].first_line[LineW-1:PacketLineW],
        head[source].lines
    );
    assign eligible[source] = head_valid[source] && known_q[source] && !conflict_q[source]
        && !recent_conflict[source]
        && (head[source].write ? (write_free && aw_open) : (read_free && ar_open));
  end

  assign issue = |eligible;
  assign issue_slot = eligible[SourceSlot] && (!eligible[SourceEntry] || slot_first_q);
  assign issued = issue_slot ? head[SourceSlot] : head[SourceEntry];
  assign issue_read = issue && !issued.write;
  assign issue_write = issue && issued.write;
  assign queue_pop[SourceSlot] = issue && issue_slot;
  assign queue_pop[SourceEntry] = issue && !issue_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_first_q   <= 1'b0;
      known_q        <= '0;
      conflict_q     <= '0;
      recent_valid_q <= 1'b0;
    end else begin
      if (&eligible) begin
        slot_first_q <= !slot_first_q;
      end
      known_q        <= head_valid & ~queue_pop;
      conflict_q     <= conflict;
      recent_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      recent_block_q <= issued.first_line[LineW-1:PacketLineW];
      recent_lines_q <= issued.lines;
    end
  end

  // ADDRESS CHANNELS
  logic [ MemIdW-1:0] ar_id_q;
  logic [ PaddrW-1:0] ar_addr_q;
  logic [AxiLenW-1:0] ar_len_q;
  logic [ MemIdW-1:0] aw_id_q;
  logic [ PaddrW-1:0] aw_addr_q;
  logic [AxiLenW-1:0] aw_len_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else begin
      if (issue_read) begin
        ar_valid_q <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
      if (issue_write) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read) begin
      ar_id_q   <= read_id;
      ar_addr_q <= {1'b0, issued.first_line, LineOffsetW'(0)};
      ar_len_q  <= AxiLenW'({issued.last_line, 1'b1});
    end
    if (issue_write) begin
      aw_id_q   <= write_id;
      aw_addr_q <= {1'b0, issued.first_line, LineOffsetW'(0)};
      aw_len_q  <= AxiLenW'({issued.last_line, 1'b1});
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = SizeRow;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_awsize  = SizeRow;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot  = 3'b000;

  // WRITE DATA
  // Each reader of a burst record uses only some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t                       write_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [         MemIdW-1:0] order_id;
  logic   [$clog2(Ids + 1)-1:0] order_count;

  assign write_burst = write_table_q[order_id];

  scn_home_mem_write #(
      .Ids(Ids)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue_write),
      .id_i         (write_id),
      .head_id_o    (order_id),
      .count_o      (order_count),
      .slot_owner_i (write_burst.slot_owner),
      .first_line_i (write_burst.first_line[PacketLineW-1:0]),
      .last_line_i  (write_burst.last_line),
      .entries_i    (write_burst.entries),
      .word_poison_i(write_burst.word_poison),
      .slot_i       (write_burst.slot),
      .first_byte_i (write_burst.first_byte),
      .last_byte_i  (write_burst.last_byte),
      .rows_read    (rows_read),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready)
  );

  // READ BEATS INTO THE ROWS
  // Entry rows are written under, so bytes the entry already holds win, unless the burst asks for over;
  // slot rows are written over.
  logic                read_beat_valid_q;
  logic [  MemIdW-1:0] read_beat_id_q;
  logic [AxiDataW-1:0] read_beat_data_q;
  logic                read_beat_error_q;
  logic                read_beat_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_beat_valid_q <= 1'b0;
    end else begin
      read_beat_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid && m_axi_rready) begin
      read_beat_id_q    <= m_axi_rid;
      read_beat_data_q  <= m_axi_rdata;
      read_beat_error_q <= (m_axi_rresp != RespOkay);
      read_beat_last_q  <= m_axi_rlast;
    end
  end

  assign m_axi_rready = rst_ni;

  /* verilator lint_off UNUSEDSIGNAL */
  burst_t                                          read_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      Ids-1:0][           BeatW-1:0] read_beat_q;
  logic      [      Ids-1:0][2*LinesPerPacket-1:0] read_failed_q;  // beats answered with an error
  logic      [    BeatW-1:0]                       read_beat;
  logic      [BlockRowW-1:0]                       read_block_row;
  logic      [BlockRowW-1:0]                       read_first_row;
  logic                                            read_in_packet;
  row_addr_t                                       read_row;

  assign read_burst = read_table_q[read_beat_id_q];
  assign read_beat = read_beat_q[read_beat_id_q];
  assign read_block_row = {read_burst.first_line[PacketLineW-1:0], 1'b0} + read_beat;
  assign read_first_row = read_burst.first_byte[BlockByteW-1:RowOffsetW];
  assign read_in_packet = (read_block_row >= read_first_row)
      && (read_block_row <= read_burst.last_byte[BlockByteW-1:RowOffsetW]);

  always_comb begin
    read_row = '0;
    if (read_burst.slot_owner) begin
      read_row.pool  = PoolNcRead;
      read_row.index = {read_burst.slot, read_block_row - read_first_row};
    end else begin
      read_row.pool  = PoolEntry;
      read_row.index = RowIndexW'({read_burst.entries[read_beat[BeatW-1:1]], read_beat[0]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_beat_q   <= '0;
      read_failed_q <= '0;
    end else begin
      if (issue_read) begin
        read_beat_q[read_id]   <= '0;
        read_failed_q[read_id] <= '0;
      end
      if (read_beat_valid_q) begin
        read_beat_q[read_beat_id_q] <= read_beat + 1'b1;
        read_failed_q[read_beat_id_q][read_beat] <= read_beat_error_q;
      end
    end
  end

  logic                     row_write_valid_q;
  row_addr_t                row_write_addr_q;
  logic      [AxiDataW-1:0] row_write_data_q;
  logic                     row_write_over_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_write_valid_q <= 1'b0;
    end else begin
      row_write_valid_q <= read_beat_valid_q && (!read_burst.slot_owner || read_in_packet);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_beat_valid_q) begin
      row_write_addr_q <= read_row;
      row_write_data_q <= read_beat_data_q;
      row_write_over_q <= read_burst.over;
    end
  end

  assign rows_write.valid = row_write_valid_q;
  assign rows_write.addr  = row_write_addr_q;
  assign rows_write.data  = row_write_data_q;
  assign rows_write.strb  = '1;
  assign rows_write.over  = row_write_over_q;

  // COMPLETIONS
  // Both queues hold at most one completion per ID, so neither fills. A read's completion is queued with
  // its last beat and leaves at the earliest in the cycle after that beat's row write, so whoever acts on
  // it reads the new row.
  logic                       reads_done_valid;
  logic [         MemIdW-1:0] reads_done_id;
  logic                       reads_done_pop;
  logic                       writes_done_valid;
  logic [         MemIdW-1:0] writes_done_id;
  logic                       writes_done_error;
  logic                       writes_done_pop;
  logic [$clog2(Ids + 1)-1:0] reads_done_count;
  logic [$clog2(Ids + 1)-1:0] writes_done_count;

  assign reads_done_valid  = (reads_done_count != '0);
  assign writes_done_valid = (writes_done_count != '0);

  scn_home_mem_fifo #(
      .Width(MemIdW),
      .Depth(Ids)
  ) u_reads_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_beat_valid_q && read_beat_last_q),
      .data_i (read_beat_id_q),
      .pop_i  (reads_done_pop),
      .data_o (reads_done_id),
      .count_o(reads_done_count)
  );

  assign m_axi_bready = rst_ni;

  scn_home_mem_fifo #(
      .Width(MemIdW + 1),
      .Depth(Ids)
  ) u_writes_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (m_axi_bvalid && m_axi_bready),
      .data_i ({m_axi_bid, m_axi_bresp != RespOkay}),
      .pop_i  (writes_done_pop),
      .data_o ({writes_done_id, writes_done_error}),
      .count_o(writes_done_count)
  );

  // Each cycle passes at most one completion to each owner and at most one error report, taking turns
  // between reads and writes when they clash.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t                                        done_read_burst;
  burst_t                                        done_write_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          done_read_error;
  logic   [LinesPerPacket-1:0][WordsPerLine-1:0] done_read_poison;
  logic                                          clash;
  logic                                          read_first_q;

  assign done_read_burst = read_table_q[reads_done_id];
  assign done_write_burst = write_table_q[writes_done_id];
  assign done_read_error = (read_failed_q[reads_done_id] != '0);
  assign clash = (done_read_burst.slot_owner == done_write_burst.slot_owner)
      || (done_read_error && writes_done_error);
  assign reads_done_pop = reads_done_valid && (!writes_done_valid || !clash || read_first_q);
  assign writes_done_pop = writes_done_valid && (!reads_done_valid || !clash || !read_first_q);

  always_comb begin
    for (int unsigned line = 0; line < LinesPerPacket; line++) begin
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        done_read_poison[line][word] = read_failed_q[reads_done_id][line*RowsPerLine+word/WordsPerRowW];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_first_q <= 1'b1;
    end else if (reads_done_valid && writes_done_valid && clash) begin
      read_first_q <= !read_first_q;
    end
  end

  // TABLE UPDATES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      if (issue_read) begin
        read_busy_q[read_id] <= 1'b1;
      end
      if (reads_done_pop) begin
        read_busy_q[reads_done_id] <= 1'b0;
      end
      if (issue_write) begin
        write_busy_q[write_id] <= 1'b1;
      end
      if (writes_done_pop) begin
        write_busy_q[writes_done_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read) begin
      read_table_q[read_id] <= issued;
    end
    if (issue_write) begin
      write_table_q[write_id] <= issued;
    end
  end

  // ANSWERS
  logic                           dram_done_q;
  dram_response_t                 dram_response_q;
  logic                           slot_done_q;
  logic                           slot_done_write_q;
  logic             [NcSlotW-1:0] slot_done_slot_q;
  logic                           slot_done_error_q;
  logic                           err_valid_q;
  home_err_report_t               err_report_q;
  logic                           entry_read;
  logic                           entry_write;
  logic                           slot_read;
  logic                           slot_write;

  assign entry_read  = reads_done_pop && !done_read_burst.slot_owner;
  assign entry_write = writes_done_pop && !done_write_burst.slot_owner;
  assign slot_read   = reads_done_pop && done_read_burst.slot_owner;
  assign slot_write  = writes_done_pop && done_write_burst.slot_owner;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dram_done_q <= 1'b0;
      slot_done_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      dram_done_q <= entry_read || entry_write;
      slot_done_q <= slot_read || slot_write;
      err_valid_q <= (reads_done_pop && done_read_error) || (writes_done_pop && writes_done_error);
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_read) begin
      dram_response_q.write       <= 1'b0;
      dram_response_q.entry       <= done_read_burst.entries[0];
      dram_response_q.error       <= done_read_error;
      dram_response_q.word_poison <= done_read_poison;
    end else if (entry_write) begin
      dram_response_q.write       <= 1'b1;
      dram_response_q.entry       <= done_write_burst.entries[0];
      dram_response_q.error       <= writes_done_error;
      dram_response_q.word_poison <= '0;
    end
    if (slot_read) begin
      slot_done_write_q <= 1'b0;
      slot_done_slot_q  <= done_read_burst.slot;
      slot_done_error_q <= done_read_error;
    end else if (slot_write) begin
      slot_done_write_q <= 1'b1;
      slot_done_slot_q  <= done_write_burst.slot;
      slot_done_error_q <= writes_done_error;
    end
    if (reads_done_pop && done_read_error) begin
      err_report_q.cls    <= HomeErrDramRead;
      err_report_q.addr   <= {1'b0, done_read_burst.first_line, LineOffsetW'(0)};
      err_report_q.tile   <= done_read_burst.tile;
      err_report_q.domain <= '0;
    end else if (writes_done_pop && writes_done_error) begin
      err_report_q.cls    <= HomeErrDramWrite;
      err_report_q.addr   <= {1'b0, done_write_burst.first_line, LineOffsetW'(0)};
      err_report_q.tile   <= done_write_burst.tile;
      err_report_q.domain <= '0;
    end
  end

  assign dram.done        = dram_done_q;
  assign dram.response    = dram_response_q;
  assign slots.done       = slot_done_q;
  assign slots.done_write = slot_done_write_q;
  assign slots.done_slot  = slot_done_slot_q;
  assign slots.done_error = slot_done_error_q;
  assign err.valid        = err_valid_q;
  assign err.report       = err_report_q;

  // STATUS
  assign outstanding_o    = (read_busy_q != '0) || (write_busy_q != '0) || (head_valid != '0);

endmodule
