// Assertions on the row buffers: one writer and one reader per RAM a cycle, turns, and read data timing.
module scn_home_rows_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Pools = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic in_write_valid,
    input logic in_write_ready,
    input logic mem_write_valid,
    input logic mem_write_ready,
    input logic out_read_valid,
    input logic out_read_ready,
    input logic out_read_rvalid,
    input logic mem_read_valid,
    input logic mem_read_ready,
    input logic mem_read_rvalid,

    // WRITE SLOT BYTES
    input logic                     in_write_fire,
    input row_addr_t                in_write_addr,
    input logic      [RowBytes-1:0] in_write_strb,
    input row_pool_e                mem_write_pool,
    input logic                     slot_take,
    input logic      [ NcSlotW-1:0] slot_taken,
    input row_addr_t                mem_read_addr,
    input logic      [RowBytes-1:0] mem_read_rmask,

    // INTERNALS
    input logic [Pools-1:0] in_write_grant,
    input logic [Pools-1:0] mem_write_hit,
    input logic [Pools-1:0] out_read_hit,
    input logic [Pools-1:0] mem_read_hit,
    input logic [Pools-1:0] out_read_grant,
    input logic [Pools-1:0] mem_read_grant
);

  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  // WRITES
  a_mem_write_taken :
  assert property (mem_write_valid |-> mem_write_ready)
  else $error("home rows: a DRAM read beat's write waited");

  a_one_writer :
  assert property ((in_write_grant & mem_write_hit) == '0)
  else $error("home rows: two writes to one RAM in a cycle");

  a_in_write_ready :
  assert property (in_write_valid && in_write_ready |-> (in_write_grant != '0))
  else $error("home rows: the input's write taken with no RAM granted");

  // READS
  a_one_reader :
  assert property ((out_read_grant & mem_read_grant) == '0)
  else $error("home rows: two reads of one RAM in a cycle");

  a_reader_served :
  assert property ((out_read_hit & ~mem_read_hit) == (out_read_grant & ~mem_read_hit)
      && (mem_read_hit & ~out_read_hit) == (mem_read_grant & ~out_read_hit))
  else $error("home rows: a read refused with its RAM free");

  // Two readers that meet on a RAM in two cycles running take one cycle each.
  logic [Pools-1:0] contended;
  logic [Pools-1:0] contended_q;
  logic [Pools-1:0] out_won_q;

  assign contended = out_read_hit & mem_read_hit;

  always_ff @(posedge clk_i) begin
    contended_q <= contended;
    out_won_q   <= out_read_grant & contended;
  end

  a_turns :
  assert property (((contended & contended_q) != '0) |-> (((out_read_grant & contended & contended_q) != '0)
      == ((out_won_q & contended) == '0)))
  else $error("home rows: one reader won a RAM twice running over the other");

  a_out_rvalid :
  assert property (out_read_rvalid == $past(out_read_valid && out_read_ready))
  else $error("home rows: output read data not one cycle after its read");

  a_mem_rvalid :
  assert property (mem_read_rvalid == $past(mem_read_valid && mem_read_ready))
  else $error("home rows: memory unit read data not one cycle after its read");

  // WRITE SLOT BYTES
  // The bytes that the flits of each WRITE slot's packet carried, kept since the slot was taken. A DRAM
  // write reads its strobes from the row mask, so the mask may name no other byte.
  localparam int unsigned SlotPoolRows = NcWriteSlots * SlotRows;

  logic [RowBytes-1:0] carried_q      [SlotPoolRows];
  logic [RowBytes-1:0] read_carried_q;
  logic                read_slot_q;

  always_ff @(posedge clk_i) begin
    if (in_write_fire && (in_write_addr.pool == PoolNcWrite)) begin
      carried_q[in_write_addr.index] <= carried_q[in_write_addr.index] | in_write_strb;
    end
    for (int unsigned row = 0; row < SlotPoolRows; row++) begin
      if (!rst_ni || (slot_take && ((row / SlotRows) == 32'(slot_taken)))) begin
        carried_q[row] <= '0;
      end
    end
    if (mem_read_valid && mem_read_ready) begin
      read_slot_q    <= mem_read_addr.pool == PoolNcWrite;
      read_carried_q <= carried_q[mem_read_addr.index];
    end
  end

  a_slot_write_only_input :
  assert property (mem_write_valid |-> mem_write_pool != PoolNcWrite)
  else $error("home rows: DRAM data written into the WRITE slots");

  a_slot_strobes_carried :
  assert property (mem_read_rvalid && read_slot_q |-> (mem_read_rmask & ~read_carried_q) == '0)
  else $error("home rows: a WRITE slot row names bytes that no flit of its packet carried");

endmodule

bind scn_home_rows scn_home_rows_checker #(
    .Pools(Pools)
) u_home_rows_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_write_valid(in_write.valid),
    .in_write_ready(in_write.ready),
    .mem_write_valid(mem_write.valid),
    .mem_write_ready(mem_write.ready),
    .out_read_valid(out_read.valid),
    .out_read_ready(out_read.ready),
    .out_read_rvalid(out_read.rvalid),
    .mem_read_valid(mem_read.valid),
    .mem_read_ready(mem_read.ready),
    .mem_read_rvalid(mem_read.rvalid),
    .in_write_fire(in_write.valid && in_write.ready),
    .in_write_addr(in_write.addr),
    .in_write_strb(in_write.strb),
    .mem_write_pool(mem_write.addr.pool),
    .slot_take      (slot_requests.valid && slot_requests.ready
        && (slot_requests.request.kind == KindWrite)),
    .slot_taken(slot_requests.slot),
    .mem_read_addr(mem_read.addr),
    .mem_read_rmask(mem_read.rmask),
    .in_write_grant(in_write_grant),
    .mem_write_hit(mem_write_hit),
    .out_read_hit(out_read_hit),
    .mem_read_hit(mem_read_hit),
    .out_read_grant(out_read_grant),
    .mem_read_grant(mem_read_grant)
);
