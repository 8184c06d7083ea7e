// Assertions on the data bank: no stall, no FIFO overflow, stable FIFO head.
module scn_data_bank_checker
  import scn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        init_active,
    input logic                        d1_valid,
    input logic      [RowsPerLine-1:0] ram_read,
    input logic      [RowsPerLine-1:0] ram_write,
    input logic                        fifo_full,
    input logic                        rsp_valid_o,
    input bank_rsp_t                   rsp_o,
    input logic                        rsp_pop_i
);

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

  // NO STALL
  // A T2 read and a D3 write on one half in one cycle would need a stall the pipeline does not have.
  for (genvar half = 0; half < RowsPerLine; half++) begin : g_half
    a_slot_rule :
    assert property (@(posedge clk_i) disable iff (!checks_on) !(ram_read[half] && ram_write[half]))
    else $error("data bank: read and write of half %0d in one cycle", half);
  end

  a_no_op_in_walk :
  assert property (@(posedge clk_i) disable iff (!checks_on) init_active |=> !d1_valid)
  else $error("data bank: op during the zero walk");

  // OUTPUT FIFO
  a_fifo_credit :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(d1_valid && fifo_full && !rsp_pop_i))
  else $error("data bank: response pushed into a full FIFO");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on) rsp_pop_i |-> rsp_valid_o)
  else $error("data bank: pop of an empty FIFO");

  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      rsp_valid_o && !rsp_pop_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("data bank: FIFO head changed before its pop");

endmodule

bind scn_data_bank scn_data_bank_checker u_data_bank_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_active(init_active),
    .d1_valid   (d1_valid),
    .ram_read   (ram_read),
    .ram_write  (ram_write),
    .fifo_full  (fifo_full),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp_o),
    .rsp_pop_i  (rsp_pop_i)
);
