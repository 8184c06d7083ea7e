// Source path of NI-out transfers: packet queue, bank reads ahead of the link and the row buffer.
module scn_ni_out_source
  import scn_pkg::*;
#(
    parameter int unsigned Packets = 4,
    parameter int unsigned BufferRows = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // PACKETS FROM THE SCHEDULER
    input  logic                     packet_valid_i,
    output logic                     packet_ready_o,
    input  noc_header_t              packet_header_i,
    input  logic                     packet_local_i,
    input  logic        [PaddrW-1:0] packet_source_i,
    input  logic        [  WayW-1:0] packet_way_i,
    input  logic                     packet_epoch_i,   // region table epoch of the way's lookup

    // BANK READS
    output logic                               bank_valid_o,
    input  logic                               bank_ready_i,
    output logic      [             BankW-1:0] bank_o,
    output bank_req_t                          bank_req_o,
    input  logic                               row_valid_i,
    input  logic      [$clog2(BufferRows)-1:0] row_index_i,
    input  logic                               row_poison_i,
    input  logic      [              RowW-1:0] row_data_i,

    // Local packets and rows not yet answered, per epoch
    output logic [1:0] unlanded_o,

    // PACKETS TO THE SENDER
    output logic                         head_valid_o,
    output noc_header_t                  head_header_o,
    output logic                         head_local_o,
    output logic        [RowOffsetW-1:0] head_source_lane_o,
    input  logic                         head_pop_i,

    // SOURCE ROWS IN ORDER
    output logic            row_out_valid_o,
    output logic            row_out_poison_o,
    output logic [RowW-1:0] row_out_data_o,
    input  logic            row_out_pop_i
);

  localparam int unsigned PacketW = $clog2(Packets);
  localparam int unsigned PacketCountW = $clog2(Packets + 1);
  localparam int unsigned BufferW = $clog2(BufferRows);
  localparam int unsigned BufferCountW = $clog2(BufferRows + 1);
  localparam int unsigned RowsW = $clog2(MaxPacketFlits + 2);
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;
  localparam int unsigned SpanW = PacketLenW + 1;
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchW = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  // PACKET QUEUE
  // The sender works on the head entry while the reader runs up to Packets-1 entries ahead of it.
  noc_header_t                    header_q       [Packets];
  logic                           local_q        [Packets];
  logic        [      PaddrW-1:0] source_q       [Packets];
  logic        [        WayW-1:0] way_q          [Packets];
  logic        [     Packets-1:0] epoch_q;
  logic        [     Packets-1:0] unread_local_q;
  logic        [     PacketW-1:0] head_q;
  logic        [     PacketW-1:0] tail_q;
  logic        [     PacketW-1:0] reader_q;
  logic        [PacketCountW-1:0] count_q;
  logic        [PacketCountW-1:0] unread_q;
  logic                           push;
  logic                           reader_next;

  assign packet_ready_o = (count_q != PacketCountW'(Packets));
  assign push = packet_valid_i && packet_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      reader_q <= '0;
      count_q  <= '0;
      unread_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == PacketW'(Packets - 1)) ? '0 : tail_q + 1'b1;
      end
      if (head_pop_i) begin
        head_q <= (head_q == PacketW'(Packets - 1)) ? '0 : head_q + 1'b1;
      end
      if (reader_next) begin
        reader_q <= (reader_q == PacketW'(Packets - 1)) ? '0 : reader_q + 1'b1;
      end
      count_q  <= count_q + PacketCountW'(push) - PacketCountW'(head_pop_i);
      unread_q <= unread_q + PacketCountW'(push) - PacketCountW'(reader_next);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      header_q[tail_q] <= packet_header_i;
      local_q[tail_q]  <= packet_local_i;
      source_q[tail_q] <= packet_source_i;
      way_q[tail_q]    <= packet_way_i;
      epoch_q[tail_q]  <= packet_epoch_i;
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_header_o = header_q[head_q];
  assign head_local_o = local_q[head_q];
  assign head_source_lane_o = source_q[head_q][RowOffsetW-1:0];

  // READER
  logic                    reader_valid;
  logic                    reader_local;
  logic [       RowsW-1:0] reader_rows;
  logic                    reader_started_q;
  logic [    RowAddrW-1:0] row_addr_q;
  logic [       RowsW-1:0] rows_left_q;
  logic [    RowAddrW-1:0] row_addr;
  logic [       RowsW-1:0] rows_left;
  logic [      PaddrW-1:0] read_addr;
  logic                    buffer_free;
  logic                    issue;
  logic [     BufferW-1:0] alloc_q;
  logic [BufferCountW-1:0] used_q;
  logic                    free_row;

  assign reader_valid = (unread_q != '0);
  assign reader_local = local_q[reader_q];

  // Rows a packet reads: from its first source byte to its last
  assign reader_rows = RowsW'((SpanW'(source_q[reader_q][RowOffsetW-1:0]) + SpanW'(header_q[reader_q].length))
      >> RowOffsetW) + 1'b1;

  assign row_addr = reader_started_q ? row_addr_q : source_q[reader_q][PaddrW-1:RowOffsetW];
  assign rows_left = reader_started_q ? rows_left_q : reader_rows;
  assign read_addr = {row_addr, {RowOffsetW{1'b0}}};
  assign buffer_free = (used_q != BufferCountW'(BufferRows));

  assign bank_valid_o = reader_valid && reader_local && buffer_free;
  assign issue = bank_valid_o && bank_ready_i;
  assign reader_next = reader_valid && (!reader_local || (issue && (rows_left == RowsW'(1))));

  always_comb begin
    bank_req_o          = '0;
    bank_req_o.op       = BopRead;
    bank_req_o.cached   = 1'b0;
    bank_req_o.way      = way_q[reader_q];
    bank_req_o.tag      = read_addr[TileBit-1:TagLsb];
    bank_req_o.bank_set = read_addr[TagLsb-1:SetLsb+BankW];
    bank_req_o.row      = read_addr[LineOffsetW-1];
    bank_req_o.owner    = header_q[reader_q].domain;
    bank_req_o.rtag     = ReqTagW'(alloc_q);
  end

  assign bank_o = read_addr[BankLsb+:BankW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reader_started_q <= 1'b0;
    end else if (reader_next) begin
      reader_started_q <= 1'b0;
    end else if (issue) begin
      reader_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      row_addr_q  <= row_addr + 1'b1;
      rows_left_q <= rows_left - 1'b1;
    end
  end

  // UNLANDED READS
  // A local packet counts in its epoch from the queue until its last row read is issued, and each
  // row read from its issue until its bank answers.
  logic [BufferRows-1:0] row_epoch_q;
  logic [           1:0] rows_unlanded;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unread_local_q <= '0;
    end else begin
      if (reader_next) begin
        unread_local_q[reader_q] <= 1'b0;
      end
      if (push) begin
        unread_local_q[tail_q] <= packet_local_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      row_epoch_q[alloc_q] <= epoch_q[reader_q];
    end
  end

  scn_epoch_count #(
      .CountW(BufferCountW)
  ) u_unlanded (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .add_i         (issue),
      .add_epoch_i   (epoch_q[reader_q]),
      .remove_i      (row_valid_i),
      .remove_epoch_i(row_epoch_q[row_index_i]),
      .unlanded_o    (rows_unlanded)
  );

  assign unlanded_o[0] = rows_unlanded[0] || |(unread_local_q & ~epoch_q);
  assign unlanded_o[1] = rows_unlanded[1] || |(unread_local_q & epoch_q);

  // ROW BUFFER
  // A row is allocated at its read and freed when it moves on to the prefetch stage.
  logic [BufferRows-1:0] filled_q;
  logic [BufferRows-1:0] poison_q;
  logic [   BufferW-1:0] drain_q;
  logic                  buffer_read;
  logic                  bypass;
  logic                  prefetch_space;
  logic                  read_poison_q;
  logic                  read_pending_q;
  logic [      RowW-1:0] buffer_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q  <= '0;
      drain_q  <= '0;
      used_q   <= '0;
      filled_q <= '0;
    end else begin
      if (issue) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (buffer_read || bypass) begin
        drain_q <= drain_q + 1'b1;
      end
      used_q <= used_q + BufferCountW'(issue) - BufferCountW'(free_row);
      if (row_valid_i && !bypass) begin
        filled_q[row_index_i] <= 1'b1;
      end
      if (buffer_read) begin
        filled_q[drain_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      poison_q[row_index_i] <= row_poison_i;
    end
  end

  scn_ram_1r1w #(
      .Depth(BufferRows),
      .Width(RowW)
  ) u_rows (
      .clk_i  (clk_i),
      .re_i   (buffer_read),
      .raddr_i(drain_q),
      .rdata_o(buffer_data),
      .we_i   (row_valid_i && !bypass),
      .waddr_i(row_index_i),
      .wdata_i(row_data_i)
  );

  assign free_row = buffer_read || bypass;

  // PREFETCH
  // Three entries keep one row a cycle flowing past the read latency of the buffer.
  logic [          RowW-1:0] prefetch_data_q   [PrefetchDepth];
  logic [ PrefetchDepth-1:0] prefetch_poison_q;
  logic [     PrefetchW-1:0] prefetch_head_q;
  logic [     PrefetchW-1:0] prefetch_tail_q;
  logic [PrefetchCountW-1:0] prefetch_count_q;
  logic                      prefetch_push;

  // The next row in order skips the buffer when nothing is queued ahead of it.
  assign prefetch_space = (prefetch_count_q + PrefetchCountW'(read_pending_q)) < PrefetchCountW'(PrefetchDepth);
  assign buffer_read = filled_q[drain_q] && prefetch_space;
  assign bypass = row_valid_i && (row_index_i == drain_q) && !filled_q[drain_q] && !read_pending_q
      && prefetch_space;
  assign prefetch_push = read_pending_q || bypass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_pending_q   <= 1'b0;
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
    end else begin
      read_pending_q <= buffer_read;
      if (prefetch_push) begin
        prefetch_tail_q <= (prefetch_tail_q == PrefetchW'(PrefetchDepth - 1)) ? '0 : prefetch_tail_q + 1'b1;
      end
      if (row_out_pop_i) begin
        prefetch_head_q <= (prefetch_head_q == PrefetchW'(PrefetchDepth - 1)) ? '0 : prefetch_head_q + 1'b1;
      end
      prefetch_count_q <= prefetch_count_q + PrefetchCountW'(prefetch_push)
          - PrefetchCountW'(row_out_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_read) begin
      read_poison_q <= poison_q[drain_q];
    end
    if (prefetch_push) begin
      prefetch_data_q[prefetch_tail_q]   <= bypass ? row_data_i : buffer_data;
      prefetch_poison_q[prefetch_tail_q] <= bypass ? row_poison_i : read_poison_q;
    end
  end

  assign row_out_valid_o  = (prefetch_count_q != '0);
  assign row_out_poison_o = prefetch_poison_q[prefetch_head_q];
  assign row_out_data_o   = prefetch_data_q[prefetch_head_q];

endmodule
