// Assertions on the DRAM burst reader: segments, beats, the row queues and the direct path.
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
    input logic [PrefetchCountW-1:0] rows_count,

    input logic [NumDmaBursts-1:0] seg_direct,
    input logic                    feed_read,
    input logic                    direct_read,
    input logic                    direct_grant,

    // DIRECT PATH
    input logic                         start,
    input logic      [     DmaTagW-1:0] start_tag,
    input logic      [NumDmaBursts-1:0] direct_busy,
    input logic      [ BurstCountW-1:0] direct_rows       [NumDmaBursts],
    input logic      [ BurstCountW-1:0] direct_arrived    [NumDmaBursts],
    input logic      [ BurstCountW-1:0] direct_picked     [NumDmaBursts],
    input logic      [ BurstCountW-1:0] direct_written    [NumDmaBursts],
    input logic      [   BurstCountW:0] direct_open       [NumDmaBursts],
    input logic                         pick,
    input logic      [     DmaTagW-1:0] pick_tag,
    input logic      [             2:0] direct_queue_count,
    input logic                         direct_queue_pop,
    input logic                         direct_bank_valid,
    input logic      [       DmaTagW:0] unlanded_count    [           2],
    input logic                         direct_bank_ready,
    input logic      [       BankW-1:0] direct_bank,
    input bank_req_t                    direct_bank_req,
    input logic                         direct_rsp_valid,
    input logic      [     DmaTagW-1:0] direct_rsp_tag,
    input logic                         free,
    input logic      [     DmaTagW-1:0] free_tag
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

  // STREAM BUFFER READ PORT
  one_reader_a_cycle :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(feed_read && direct_grant));

  direct_grant_when_asked :
  assert property (@(posedge clk_i) disable iff (!checks_on) direct_grant |-> direct_read);

  // DIRECT SEGMENTS
  direct_start_into_free_segment :
  assert property (@(posedge clk_i) disable iff (!checks_on) start |-> !direct_busy[start_tag]);

  direct_beat_in_direct_segment :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    r_valid && seg_direct[r_tag] |-> direct_busy[r_tag] && (direct_arrived[r_tag] < direct_rows[r_tag]));

  direct_segment_only_for_direct_beats :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    r_valid && !seg_direct[r_tag] |-> !direct_busy[r_tag]);

  pick_of_arrived_row :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    pick |-> direct_busy[pick_tag] && (direct_picked[pick_tag] < direct_arrived[pick_tag]));

  direct_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!checks_on) direct_queue_count <= 3'd4);

  direct_pop_of_queued_row :
  assert property (@(posedge clk_i) disable iff (!checks_on) direct_queue_pop |-> direct_queue_count != '0);

  // DIRECT WRITES
  direct_write_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    direct_bank_valid && !direct_bank_ready |=> direct_bank_valid && $stable(
      direct_bank
  ) && $stable(
      direct_bank_req
  ));

  direct_write_answer_of_open_write :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    direct_rsp_valid |-> direct_busy[direct_rsp_tag] && (direct_open[direct_rsp_tag] != '0));

  direct_write_of_plain_kind :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    direct_bank_valid |-> direct_bank_req.op inside {BopWrite, BopAckAdd} && !direct_bank_req.cached
        && !direct_bank_req.uncached);

  direct_free_of_finished_segment :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    free |-> direct_busy[free_tag] && (direct_arrived[free_tag] == direct_rows[free_tag])
        && (direct_picked[free_tag] == direct_rows[free_tag])
        && (direct_written[free_tag] == direct_rows[free_tag]) && (direct_open[free_tag] == '0));

  // UNLANDED BURSTS
  // Each epoch counts the bursts looked up in it and not yet answered, at most one per segment.
  direct_unlanded_within_segments :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    (DmaTagW + 2)'(unlanded_count[0]) + (DmaTagW + 2)'(unlanded_count[1])
        <= (DmaTagW + 2)'($countones(
      direct_busy
  )));

endmodule

bind scn_ni_out_dma_read scn_ni_out_dma_checker #(
    .BurstCountW(BurstCountW)
) u_dma_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .r_valid           (r_valid_i),
    .r_tag             (r_tag_i),
    .burst_fire        (u_burst.burst_fire),
    .issue_tag         (u_burst.issue_tag),
    .seg_busy          (u_burst.seg_busy_q),
    .seg_rows          (u_burst.seg_rows_q),
    .seg_beats         (u_burst.seg_beats_q),
    .rows_pop          (u_burst.rows_pop),
    .rows_count        (u_burst.rows_count_q),
    .seg_direct        (u_burst.seg_direct_q),
    .feed_read         (u_burst.feed_read),
    .direct_read       (u_burst.direct_read_i),
    .direct_grant      (u_burst.direct_grant_o),
    .start             (u_direct.start_i),
    .start_tag         (u_direct.start_tag_i),
    .direct_busy       (u_direct.busy_q),
    .direct_rows       (u_direct.rows_q),
    .direct_arrived    (u_direct.arrived_q),
    .direct_picked     (u_direct.picked_q),
    .direct_written    (u_direct.written_q),
    .direct_open       (u_direct.open_q),
    .pick              (u_direct.pick),
    .pick_tag          (u_direct.pick_tag),
    .direct_queue_count(u_direct.queue_count_q),
    .direct_queue_pop  (u_direct.queue_pop),
    .direct_bank_valid (u_direct.bank_valid_o),
    .unlanded_count    (u_direct.u_unlanded.count_q),
    .direct_bank_ready (u_direct.bank_ready_i),
    .direct_bank       (u_direct.bank_o),
    .direct_bank_req   (u_direct.bank_req_o),
    .direct_rsp_valid  (u_direct.rsp_valid_i),
    .direct_rsp_tag    (u_direct.rsp_tag_i),
    .free              (u_direct.free_o),
    .free_tag          (u_direct.free_tag_o)
);
