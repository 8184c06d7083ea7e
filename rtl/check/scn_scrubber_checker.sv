// Assertions of the patrol scrubber in the tag pipe: idle slots only, walk order, never dropped.
module scn_scrubber_checker
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 grant_i,
    input logic                 scrub_request_i,
    input logic                 scrub_grant_i,
    input logic [HalfAddrW-1:0] scrub_half_addr_i,
    input logic                 scrub_row_i,
    input logic                 parked_i,
    input logic                 nack_i,
    input logic                 t1_scrub_i,
    input logic                 t2_valid_i,
    input logic                 t2_scrub_i,
    input logic                 slot_claim_i,
    input logic                 xfer_claim_i,

    input logic     data_valid_i,
    input logic     data_scrub_i,
    // Only the fields under check are read from the record
    /* verilator lint_off UNUSEDSIGNAL */
    input data_op_t data_op_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign active = rst_ni && reset_seen;

  default disable iff (!active);

  localparam int unsigned PositionW = HalfAddrW + 1;

  logic [PositionW-1:0] position;

  assign position = {scrub_half_addr_i, scrub_row_i};

  // SLOT
  a_idle_slot :
  assert property (@(posedge clk_i) !(grant_i && scrub_grant_i))
  else $error("scrubber: granted with a queue op");

  a_asked :
  assert property (@(posedge clk_i) scrub_grant_i |-> scrub_request_i)
  else $error("scrubber: granted without a request");

  // WALK
  a_advance :
  assert property (@(posedge clk_i) scrub_grant_i |=> position == PositionW'($past(
      position
  ) + 1'b1))
  else $error("scrubber: walk skipped a row");

  a_hold :
  assert property (@(posedge clk_i) !scrub_grant_i |=> $stable(position))
  else $error("scrubber: walk moved without a grant");

  a_park_at_end :
  assert property (@(posedge clk_i) scrub_grant_i && (position == '1) |=> parked_i)
  else $error("scrubber: pass ended without parking");

  a_parked_quiet :
  assert property (@(posedge clk_i) parked_i |-> !scrub_request_i)
  else $error("scrubber: request while parked");

  // PIPELINE
  a_never_dropped :
  assert property (@(posedge clk_i) scrub_grant_i |=> ##1 t2_valid_i && t2_scrub_i)
  else $error("scrubber: check dropped before T2");

  a_t1_flag :
  assert property (@(posedge clk_i) scrub_grant_i |=> t1_scrub_i)
  else $error("scrubber: check missing in T1");

  a_no_rule :
  assert property (@(posedge clk_i) t2_scrub_i |-> !nack_i && !slot_claim_i && !xfer_claim_i)
  else $error("scrubber: check took part in an event rule");

  a_data_op :
  assert property (@(posedge clk_i) data_valid_i && data_scrub_i |->
      (data_op_i.op inside {DopMerge, DopNone}) && (data_op_i.strb == '0))
  else $error("scrubber: check sent a data op that changes the row");

  a_data_scope :
  assert property (@(posedge clk_i) data_valid_i && data_scrub_i |-> t2_scrub_i)
  else $error("scrubber: scrub data op outside a scrub check");

endmodule

bind scn_tag_pipe scn_scrubber_checker u_scrubber_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .grant_i          (port.grant),
    .scrub_request_i  (port.scrub_request),
    .scrub_grant_i    (scrub_grant),
    .scrub_half_addr_i(scrub_half_addr),
    .scrub_row_i      (scrub_row),
    .parked_i         (scrub.parked),
    .nack_i           (nack),
    .t1_scrub_i       (t1_scrub),
    .t2_valid_i       (t2_valid),
    .t2_scrub_i       (t2_scrub),
    .slot_claim_i     (event_port.slot_claim),
    .xfer_claim_i     (event_port.xfer_claim),
    .data_valid_i     (data_pipe.valid),
    .data_scrub_i     (data_pipe.scrub),
    .data_op_i        (data_pipe.op)
);
