// Assertions on the read reorder buffer: no overflow, returns to open slots, per-ID order.
module scn_core_rob_checker
  import scn_pkg::*;
#(
    parameter  int unsigned Slots = 16,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               alloc_ready_o,
    input logic [  SlotW-1:0] alloc_slot_o,
    input logic               alloc_i,
    input logic [CoreIdW-1:0] alloc_id_i,
    input logic               bank_valid_i,
    input logic [  SlotW-1:0] bank_slot_i,
    input logic               remote_valid_i,
    input logic [  SlotW-1:0] remote_slot_i,
    input logic [  Slots-1:0] busy_q,
    input logic [  Slots-1:0] done_q,
    input logic               r_load,
    input logic [  SlotW-1:0] r_slot,
    input logic [CoreIdW-1:0] id_q          [Slots]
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

  localparam int unsigned NumIds = 1 << CoreIdW;

  // The simulator's first evaluation happens before any reset, so time zero is not checked.
  logic live;
  assign live = checks_on;
  localparam int unsigned SeqW = 16;

  // ALLOCATION AND RETURNS
  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!live) alloc_i |-> alloc_ready_o);

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!live) alloc_i |-> !busy_q[alloc_slot_o]);

  a_bank_return_open :
  assert property (@(posedge clk_i) disable iff (!live)
      bank_valid_i |-> busy_q[bank_slot_i] && !done_q[bank_slot_i]);

  a_remote_return_open :
  assert property (@(posedge clk_i) disable iff (!live)
      remote_valid_i |-> busy_q[remote_slot_i] && !done_q[remote_slot_i]);

  a_one_return_per_slot :
  assert property (@(posedge clk_i) disable iff (!live)
      bank_valid_i && remote_valid_i |-> bank_slot_i != remote_slot_i);

  a_r_from_open_slot :
  assert property (@(posedge clk_i) disable iff (!live) r_load |-> busy_q[r_slot]);

  // PER-ID ORDER
  logic [SeqW-1:0] issued_q  [NumIds];
  logic [SeqW-1:0] retired_q [NumIds];
  logic [SeqW-1:0] slot_seq_q[ Slots];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        issued_q[id]  <= '0;
        retired_q[id] <= '0;
      end
    end else begin
      if (alloc_i) begin
        issued_q[alloc_id_i] <= issued_q[alloc_id_i] + SeqW'(1);
      end
      if (r_load) begin
        retired_q[id_q[r_slot]] <= retired_q[id_q[r_slot]] + SeqW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      slot_seq_q[alloc_slot_o] <= issued_q[alloc_id_i];
    end
  end

  a_id_order :
  assert property (@(posedge clk_i) disable iff (!live)
      r_load |-> slot_seq_q[r_slot] == retired_q[id_q[r_slot]]);

endmodule

bind scn_core_rob scn_core_rob_checker #(.Slots(Slots)) u_core_rob_checker (.*);
