// Assertions on one bank's miss slice: MSHR stages and the copy-out ahead of the fill.
module scn_miss_slice_checker
  import scn_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic      [MshrsPerBank-1:0] valid_q,
    input logic      [MshrsPerBank-1:0] open_q,
    input logic      [MshrsPerBank-1:0] uncached_q,
    input logic      [MshrsPerBank-1:0] copy_q,
    input logic      [MshrsPerBank-1:0] fill0_q,
    input logic      [MshrsPerBank-1:0] fill1_q,
    input logic      [MshrsPerBank-1:0] filled_q,
    input logic      [MshrsPerBank-1:0] error_q,
    input logic      [MshrsPerBank-1:0] store_b_q,
    input logic      [MshrsPerBank-1:0] has_stores,
    input logic      [MshrsPerBank-1:0] release_mshr,
    input logic                         op_take_fill,
    input logic      [    MshrSelW-1:0] op_mshr,
    input logic                         op_fill_row,
    // Only the fill flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t                    op_req_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The initial value only holds the checks off until the first reset; it is not design state.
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

  // FORMAL PROPERTIES
  // Each is also an assertion of the miss_ownership proof; the invariants close its induction.
  a_fill_after_copy :
  assert property (op_take_fill |-> !copy_q[op_mshr])
  else $error("miss slice: fill of MSHR %0d before its victim was copied out", op_mshr);

  // Stores merged into a refill leave the MSHR in its line, which the row 1 fill installs DIRTY, or, after
  // a failed refill, in a write that memory has answered.
  a_fill_keeps_stores :
  assert property (op_take_fill && op_fill_row && has_stores[op_mshr] |->
                   op_req_o.owner[FillDirtyBit] && (op_req_o.owner[FillDropBit] == error_q[op_mshr]))
  else $error("miss slice: row 1 fill of MSHR %0d drops its merged stores", op_mshr);

  for (genvar m = 0; m < MshrsPerBank; m++) begin : g_stores
    a_release_keeps_stores :
    assert property (release_mshr[m] && !uncached_q[m] && has_stores[m] |->
                     filled_q[m] && (!error_q[m] || store_b_q[m]))
    else $error("miss slice: MSHR %0d freed before its merged stores were installed or written", m);
  end

  // INVARIANTS
  for (genvar m = 0; m < MshrsPerBank; m++) begin : g_mshr
    a_copy_while_open :
    assert property (copy_q[m] |-> valid_q[m] && open_q[m] && !uncached_q[m]);

    a_fill_when_closed :
    assert property (valid_q[m] && !uncached_q[m] && (fill0_q[m] || fill1_q[m]) |-> !open_q[m]);

    a_filled_after_fill :
    assert property (valid_q[m] && filled_q[m] |-> fill1_q[m]);
  end

endmodule

bind scn_miss_slice scn_miss_slice_checker u_slice_checker (.*);
