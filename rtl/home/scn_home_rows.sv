// Row buffers of the home: entry rows with their byte masks, and the READ and WRITE slot pools.
module scn_home_rows
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // WRITERS
    scn_home_row_write_if.rows in_write,
    scn_home_row_write_if.rows mem_write,

    // READERS
    scn_home_row_read_if.rows out_read,
    scn_home_row_read_if.rows mem_read,

    // ENTRIES AND SLOTS TAKEN
    scn_home_req_if.monitor requests,
    scn_home_req_if.monitor slot_requests
);

  localparam int unsigned Pools = 3;
  localparam int unsigned EntryIndexW = $clog2(EntryRows);
  localparam int unsigned PoolRows = NcReadSlots * SlotRows;
  localparam int unsigned PoolIndexW = $clog2(PoolRows);
  localparam int unsigned BlockRowW = $clog2(SlotRows);
  localparam int unsigned WriteSlotRowW = RowW + RowBytes;  // data and the strobes of its last write

  function automatic logic [RowW-1:0] bit_mask(logic [RowBytes-1:0] strb);
    logic [RowW-1:0] mask;
    for (int unsigned i = 0; i < RowBytes; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // WRITE ARBITRATION
  // DRAM read beats cannot wait, because RREADY stays high, so the memory unit's write takes a RAM first
  // and the input unit's write waits a cycle.
  logic [Pools-1:0] in_write_hit;
  logic [Pools-1:0] mem_write_hit;
  logic [Pools-1:0] in_write_grant;

  for (genvar pool = 0; pool < Pools; pool++) begin : g_write_hit
    assign in_write_hit[pool]   = in_write.valid && (in_write.addr.pool == row_pool_e'(pool));
    assign mem_write_hit[pool]  = mem_write.valid && (mem_write.addr.pool == row_pool_e'(pool));
    assign in_write_grant[pool] = in_write_hit[pool] && !mem_write_hit[pool];
  end

  assign in_write.ready  = !(|(in_write_hit & mem_write_hit));
  assign mem_write.ready = 1'b1;

  // READ ARBITRATION
  // Round robin per RAM between the output and the memory unit; out_first_q[pool] names the next winner.
  logic [Pools-1:0] out_read_hit;
  logic [Pools-1:0] mem_read_hit;
  logic [Pools-1:0] out_read_grant;
  logic [Pools-1:0] mem_read_grant;
  logic [Pools-1:0] out_first_q;

  for (genvar pool = 0; pool < Pools; pool++) begin : g_read_hit
    assign out_read_hit[pool] = out_read.valid && (out_read.addr.pool == row_pool_e'(pool));
    assign mem_read_hit[pool] = mem_read.valid && (mem_read.addr.pool == row_pool_e'(pool));
    assign out_read_grant[pool] = out_read_hit[pool] && (!mem_read_hit[pool] || out_first_q[pool]);
    assign mem_read_grant[pool] = mem_read_hit[pool] && (!out_read_hit[pool] || !out_first_q[pool]);
  end

  assign out_read.ready = |out_read_grant;
  assign mem_read.ready = |mem_read_grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_first_q <= '1;
    end else begin
      for (int unsigned pool = 0; pool < Pools; pool++) begin
        if (out_read_hit[pool] && mem_read_hit[pool]) begin
          out_first_q[pool] <= !out_first_q[pool];
        end
      end
    end
  end

  // WRITE PORT OF EACH RAM
  // Only entry rows keep a mask, so an under write acts as an over write in the slot pools.
  logic      [Pools-1:0]               ram_we;
  row_addr_t [Pools-1:0]               ram_waddr;
  logic      [Pools-1:0][    RowW-1:0] ram_wdata;
  logic      [Pools-1:0][RowBytes-1:0] ram_wstrb;
  logic                                entry_wover;

  for (genvar pool = 0; pool < Pools; pool++) begin : g_write_port
    assign ram_we[pool]    = in_write_grant[pool] || mem_write_hit[pool];
    assign ram_waddr[pool] = mem_write_hit[pool] ? mem_write.addr : in_write.addr;
    assign ram_wdata[pool] = mem_write_hit[pool] ? mem_write.data : in_write.data;
    assign ram_wstrb[pool] = mem_write_hit[pool] ? mem_write.strb : in_write.strb;
  end

  assign entry_wover = mem_write_hit[PoolEntry] ? mem_write.over : in_write.over;

  // READ PORT OF EACH RAM
  logic      [Pools-1:0] ram_re;
  row_addr_t [Pools-1:0] ram_raddr;

  for (genvar pool = 0; pool < Pools; pool++) begin : g_read_port
    assign ram_re[pool]    = out_read_grant[pool] || mem_read_grant[pool];
    assign ram_raddr[pool] = out_read_grant[pool] ? out_read.addr : mem_read.addr;
  end

  // ENTRY BYTE MASKS
  // An under write keeps the bytes that an earlier write of the row has set.
  logic [  EntryRows-1:0][RowBytes-1:0] entry_mask_q;
  logic [EntryIndexW-1:0]               entry_windex;
  logic [   RowBytes-1:0]               entry_wstrb;
  logic [  EntryRows-1:0]               entry_taken;

  assign entry_windex = ram_waddr[PoolEntry].index[EntryIndexW-1:0];
  assign entry_wstrb = entry_wover ? ram_wstrb[PoolEntry]
      : ram_wstrb[PoolEntry] & ~entry_mask_q[entry_windex];

  // Every row of each entry taken by a coherent request starts empty.
  always_comb begin
    entry_taken = '0;
    if (requests.valid && requests.ready) begin
      for (int unsigned line = 0; line < LinesPerPacket; line++) begin
        if (PacketLineW'(line) <= requests.request.last_line) begin
          entry_taken[{requests.entries[line], 1'b0}] = 1'b1;
          entry_taken[{requests.entries[line], 1'b1}] = 1'b1;
        end
      end
    end
  end

  // A write in the cycle of its entry's take belongs to the transaction before, so the take wins.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_mask_q <= '0;
    end else begin
      if (ram_we[PoolEntry]) begin
        entry_mask_q[entry_windex] <= entry_mask_q[entry_windex] | ram_wstrb[PoolEntry];
      end
      for (int unsigned row = 0; row < EntryRows; row++) begin
        if (entry_taken[row]) begin
          entry_mask_q[row] <= '0;
        end
      end
    end
  end

  // WRITE SLOT ROWS WRITTEN
  // A row that no flit of the slot's packet wrote still holds an earlier packet's data and strobes, so its
  // strobes are read as none.
  logic [  PoolRows-1:0] slot_written_q;
  logic [  PoolRows-1:0] slot_taken;
  logic [PoolIndexW-1:0] slot_windex;

  assign slot_windex = ram_waddr[PoolNcWrite].index[PoolIndexW-1:0];

  always_comb begin
    slot_taken = '0;
    if (slot_requests.valid && slot_requests.ready && (slot_requests.request.kind == KindWrite)) begin
      for (int unsigned row = 0; row < SlotRows; row++) begin
        slot_taken[{slot_requests.slot, BlockRowW'(row)}] = 1'b1;
      end
    end
  end

  // As for the entries, the take wins over a write in its cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_written_q <= '0;
    end else begin
      if (ram_we[PoolNcWrite]) begin
        slot_written_q[slot_windex] <= 1'b1;
      end
      for (int unsigned row = 0; row < PoolRows; row++) begin
        if (slot_taken[row]) begin
          slot_written_q[row] <= 1'b0;
        end
      end
    end
  end

  // RAMS
  logic [RowW-1:0] entry_rdata;
  logic [RowW-1:0] read_pool_rdata;
  logic [WriteSlotRowW-1:0] write_pool_rdata;

  scn_ram_1r1w_mask #(
      .Depth     (EntryRows),
      .Width     (RowW),
      .MacroDepth(64),
      .UseMacro  (1'b1)
  ) u_entry_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re[PoolEntry]),
      .raddr_i(ram_raddr[PoolEntry].index[EntryIndexW-1:0]),
      .rdata_o(entry_rdata),
      .we_i   (ram_we[PoolEntry]),
      .waddr_i(entry_windex),
      .wdata_i(ram_wdata[PoolEntry]),
      .wmask_i(bit_mask(entry_wstrb))
  );

  // Only DRAM read beats fill READ slot rows, whole, so their mask reads all bytes. A WRITE slot row
  // keeps the strobes of its last write beside its data, so the row of a poisoned flit leaves with none.
  scn_ram_1r1w_mask #(
      .Depth     (PoolRows),
      .Width     (RowW),
      .MacroDepth(64),
      .UseMacro  (1'b1)
  ) u_read_pool_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re[PoolNcRead]),
      .raddr_i(ram_raddr[PoolNcRead].index[PoolIndexW-1:0]),
      .rdata_o(read_pool_rdata),
      .we_i   (ram_we[PoolNcRead]),
      .waddr_i(ram_waddr[PoolNcRead].index[PoolIndexW-1:0]),
      .wdata_i(ram_wdata[PoolNcRead]),
      .wmask_i(bit_mask(ram_wstrb[PoolNcRead]))
  );

  scn_ram_1r1w_mask #(
      .Depth     (PoolRows),
      .Width     (WriteSlotRowW),
      .MacroDepth(64),
      .UseMacro  (1'b1)
  ) u_write_pool_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re[PoolNcWrite]),
      .raddr_i(ram_raddr[PoolNcWrite].index[PoolIndexW-1:0]),
      .rdata_o(write_pool_rdata),
      .we_i   (ram_we[PoolNcWrite]),
      .waddr_i(ram_waddr[PoolNcWrite].index[PoolIndexW-1:0]),
      .wdata_i({ram_wstrb[PoolNcWrite], ram_wdata[PoolNcWrite]}),
      .wmask_i({{RowBytes{1'b1}}, bit_mask(ram_wstrb[PoolNcWrite])})
  );

  // READ DATA
  // The entry mask is taken with the read, so data and mask are of the same cycle.
  logic                     out_rvalid_q;
  row_pool_e                out_pool_q;
  logic      [RowBytes-1:0] out_mask_q;
  logic                     mem_rvalid_q;
  row_pool_e                mem_pool_q;
  logic      [RowBytes-1:0] mem_mask_q;
  logic                     out_written_q;
  logic                     mem_written_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_rvalid_q <= 1'b0;
      mem_rvalid_q <= 1'b0;
      out_pool_q   <= PoolEntry;
      mem_pool_q   <= PoolEntry;
    end else begin
      out_rvalid_q <= out_read.valid && out_read.ready;
      mem_rvalid_q <= mem_read.valid && mem_read.ready;
      if (out_read.valid && out_read.ready) begin
        out_pool_q <= out_read.addr.pool;
      end
      if (mem_read.valid && mem_read.ready) begin
        mem_pool_q <= mem_read.addr.pool;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_read.valid && out_read.ready) begin
      out_mask_q    <= entry_mask_q[out_read.addr.index[EntryIndexW-1:0]];
      out_written_q <= slot_written_q[out_read.addr.index[PoolIndexW-1:0]];
    end
    if (mem_read.valid && mem_read.ready) begin
      mem_mask_q    <= entry_mask_q[mem_read.addr.index[EntryIndexW-1:0]];
      mem_written_q <= slot_written_q[mem_read.addr.index[PoolIndexW-1:0]];
    end
  end

  always_comb begin
    unique case (out_pool_q)
      PoolNcRead: {out_read.rmask, out_read.rdata} = {{RowBytes{1'b1}}, read_pool_rdata};
      PoolNcWrite: begin
        out_read.rmask = write_pool_rdata[WriteSlotRowW-1:RowW] & {RowBytes{out_written_q}};
        out_read.rdata = write_pool_rdata[RowW-1:0];
      end
      default: {out_read.rmask, out_read.rdata} = {out_mask_q, entry_rdata};
    endcase
    unique case (mem_pool_q)
      PoolNcRead: {mem_read.rmask, mem_read.rdata} = {{RowBytes{1'b1}}, read_pool_rdata};
      PoolNcWrite: begin
        mem_read.rmask = write_pool_rdata[WriteSlotRowW-1:RowW] & {RowBytes{mem_written_q}};
        mem_read.rdata = write_pool_rdata[RowW-1:0];
      end
      default: {mem_read.rmask, mem_read.rdata} = {mem_mask_q, entry_rdata};
    endcase
  end

  assign out_read.rvalid = out_rvalid_q;
  assign mem_read.rvalid = mem_rvalid_q;

endmodule
