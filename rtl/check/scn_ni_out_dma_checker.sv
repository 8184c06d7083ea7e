// Assertions on the DRAM burst reader: segments, beats and the row queue.
module scn_ni_out_dma_checker
  import scn_pkg::*;
#(
    parameter int unsigned BurstCountW = 5,
    parameter int unsigned PrefetchCountW = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      r_valid,
    input logic [       DmaTagW-1:0] r_tag,
    input logic                      burst_fire,
    input logic [       DmaTagW-1:0] issue_tag,
    input logic [  NumDmaBursts-1:0] seg_busy,
    input logic [   BurstCountW-1:0] seg_rows  [NumDmaBursts],
    input logic [   BurstCountW-1:0] seg_beats [NumDmaBursts],
    input logic                      rows_pop,
    input logic [PrefetchCountW-1:0] rows_count
);

  localparam int unsigned Prefetch = 4;

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  beat_lands_in_its_segment :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    r_valid |-> seg_busy[r_tag] && (seg_beats[r_tag] < seg_rows[r_tag]));

  burst_into_free_segment :
  assert property (@(posedge clk_i) disable iff (!checks_on) burst_fire |-> !seg_busy[issue_tag]);

  row_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!checks_on) rows_count <= PrefetchCountW'(Prefetch));

  pop_of_queued_row :
  assert property (@(posedge clk_i) disable iff (!checks_on) rows_pop |-> rows_count != '0);

endmodule

bind scn_ni_out_dma_read scn_ni_out_dma_checker #(
    .BurstCountW   (BurstCountW),
    .PrefetchCountW(PrefetchCountW)
) u_dma_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .r_valid   (r_valid_i),
    .r_tag     (r_tag_i),
    .burst_fire(burst_fire),
    .issue_tag (issue_tag_q),
    .seg_busy  (seg_busy_q),
    .seg_rows  (seg_rows_q),
    .seg_beats (seg_beats_q),
    .rows_pop  (rows_pop),
    .rows_count(rows_count_q)
);
