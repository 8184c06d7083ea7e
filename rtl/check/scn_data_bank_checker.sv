// Assertions on the data bank: no stall, no FIFO overflow, stable FIFO head, scrub write-back, report word.
module scn_data_bank_checker
  import scn_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                init_active,
    input logic                                d1_valid,
    input logic                                d1_scrub,
    input logic                                d2_scrub,
    input logic                                fifo_push,
    input bank_rsp_t                           response,
    input logic      [        WordsPerRow-1:0] found_corrected,
    input logic      [        WordsPerRow-1:0] found_uncorrectable,
    input logic      [$clog2(WordsPerRow)-1:0] err_word,
    input logic                                d3_valid,
    input logic      [           RowCodeW-1:0] d3_code,
    input logic      [        WordsPerRow-1:0] d3_poison,
    input logic      [        RowsPerLine-1:0] ram_read,
    input logic      [        RowsPerLine-1:0] ram_write,
    input logic                                fifo_full,
    input logic                                rsp_valid_o,
    input bank_rsp_t                           rsp_o,
    input logic                                rsp_pop_i,

    // Cover points only
    input logic     d1_from_d2,
    input logic     d1_from_d3,
    // Only the op, requester and address are read
    /* verilator lint_off UNUSEDSIGNAL */
    input data_op_t d1_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     d2_fire,
    // Also proved in dv/formal
    input data_op_e d1_kind,
    input logic     d1_row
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
  assert property (@(posedge clk_i) disable iff (!checks_on) !(fifo_push && fifo_full && !rsp_pop_i))
  else $error("data bank: response pushed into a full FIFO");

  // UNCORRECTABLE WORD FLAGS
  a_poison_flags :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      fifo_push && (response.resp != BrspEcc) |-> (response.poison == '0))
  else $error("data bank: words flagged on a response that is not BrspEcc");

  // SCRUB CHECKS
  a_scrub_silent :
  assert property (@(posedge clk_i) disable iff (!checks_on) d1_scrub |-> d1_valid && !fifo_push)
  else $error("data bank: scrub check answered");

  a_scrub_writes_repair :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      d1_scrub && (found_corrected == '0) |=> ##1 !d3_valid)
  else $error("data bank: scrub check wrote a row it did not correct");

  a_scrub_scope :
  assert property (@(posedge clk_i) disable iff (!checks_on) d2_scrub |-> $past(d1_scrub))
  else $error("data bank: scrub flag out of step");

  // ERROR REPORT WORD
  // An op's report names the lowest word of the kind it reports.
  logic [WordsPerRow-1:0] reported_kind;
  logic [WordsPerRow-1:0] below_word;

  assign reported_kind = (|found_uncorrectable) ? found_uncorrectable : found_corrected;
  assign below_word = (WordsPerRow'(1) << err_word) - WordsPerRow'(1);

  a_report_lowest_word :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (|reported_kind) |-> reported_kind[err_word] && ((reported_kind & below_word) == '0))
  else $error("data bank: error report names word %0d of flags %b", err_word, reported_kind);

  // Every row written is a clean codeword except its poisoned words, which must stay uncorrectable.
  logic [WordsPerRow-1:0] write_corrected;
  logic [WordsPerRow-1:0] write_uncorrectable;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [RowW-1:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_row_decode u_write_decode (
      .code_i         (d3_code),
      .data_o         (write_data),
      .corrected_o    (write_corrected),
      .uncorrectable_o(write_uncorrectable)
  );

  a_write_codeword :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      d3_valid |-> (write_corrected == '0) && (write_uncorrectable == d3_poison))
  else $error("data bank: row written with a correctable word or lost poison");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on) rsp_pop_i |-> rsp_valid_o)
  else $error("data bank: pop of an empty FIFO");

  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      rsp_valid_o && !rsp_pop_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("data bank: FIFO head changed before its pop");

  // Responses leave in push order, none lost or duplicated; the same property is proved by
  // SymbiYosys on the FIFO alone.
  bank_rsp_t pushed        [$];
  bank_rsp_t expected_head;
  logic      pushed_empty;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed.delete();
    end else begin
      if (fifo_push) begin
        pushed.push_back(response);
      end
      if (rsp_pop_i && pushed.size() != 0) begin
        void'(pushed.pop_front());
      end
    end
  end

  always_comb begin
    pushed_empty  = pushed.size() == 0;
    expected_head = pushed_empty ? response : pushed[0];
  end

  a_fifo_order :
  assert property (@(posedge clk_i) disable iff (!checks_on) rsp_pop_i |-> rsp_o == expected_head)
  else $error("data bank: response popped out of push order");

  a_fifo_held :
  assert property (@(posedge clk_i) disable iff (!checks_on) rsp_valid_o == (!pushed_empty || fifo_push))
  else $error("data bank: FIFO valid differs from the responses held");

  // COVER POINTS
  c_fifo_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) fifo_full);
  c_flow_through :
  cover property (@(posedge clk_i) disable iff (!checks_on) fifo_push && rsp_pop_i && pushed_empty);

  // Forwarding to a D1 read
  c_forward_d2 :
  cover property (@(posedge clk_i) disable iff (!checks_on) d1_valid && d1_from_d2);
  c_forward_d3 :
  cover property (@(posedge clk_i) disable iff (!checks_on) d1_valid && !d1_from_d2 && d1_from_d3);

  // Zero crossings by requester; an acknowledgment and a core store added back to back on one counter
  logic                       d2_add_q;
  logic                       d3_add_q;
  requester_e                 d2_requester_q;
  requester_e                 d3_requester_q;
  logic       [HalfAddrW-1:0] d2_addr_q;
  logic       [HalfAddrW-1:0] d3_addr_q;
  logic                       pair_ahead;
  logic                       pair_behind;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d2_add_q <= 1'b0;
      d3_add_q <= 1'b0;
    end else begin
      d2_add_q <= d1_valid && (d1_op.op == DopAdd);
      d3_add_q <= d2_add_q;
    end
    d2_requester_q <= d1_op.requester;
    d3_requester_q <= d2_requester_q;
    d2_addr_q      <= d1_op.half_addr;
    d3_addr_q      <= d2_addr_q;
  end

  function automatic logic ack_and_store(requester_e first, requester_e second);
    return ((first == ReqNiIn) && (second == ReqCore)) || ((first == ReqCore) && (second == ReqNiIn));
  endfunction

  assign pair_ahead = d3_add_q && (d3_addr_q == d2_addr_q) && ack_and_store(
      d3_requester_q, d2_requester_q
  );
  assign pair_behind = d1_valid && (d1_op.op == DopAdd) && (d1_op.half_addr == d2_addr_q)
      && ack_and_store(
      d2_requester_q, d1_op.requester
  );

  c_crossing_by_ack :
  cover property (@(posedge clk_i) disable iff (!checks_on) d2_fire && (d2_requester_q == ReqNiIn));
  c_crossing_by_store :
  cover property (@(posedge clk_i) disable iff (!checks_on) d2_fire && (d2_requester_q == ReqCore));
  c_crossing_ack_and_store :
  cover property (@(posedge clk_i) disable iff (!checks_on) d2_fire && (pair_ahead || pair_behind));

  // FORMAL PROPERTIES
  // Also an assertion of a proof in dv/formal. A D3 write is the op that was in D1 two cycles before
  // and writes its row, so the slot rule at the grant keeps the halves apart. The two cycles are
  // counted in flops, as $past over two cycles judged the wrong cycle in this bench.
  for (genvar half = 0; half < RowsPerLine; half++) begin : g_formal
    logic d1_writes;
    logic d2_writes_q;
    logic d3_writes_q;

    assign d1_writes = d1_valid && (d1_kind inside {DopMerge, DopWrite, DopAdd, DopCommand, DopZero})
        && ((d1_kind == DopZero) || (d1_row == 1'(half)));

    always_ff @(posedge clk_i) begin
      d2_writes_q <= d1_writes;
      d3_writes_q <= d2_writes_q;
    end

    a_write_from_d1 :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        ram_write[half] && !init_active |-> d3_writes_q)
    else $error("data bank: half %0d written by no op that was in D1 two cycles before", half);
  end

endmodule

bind scn_data_bank scn_data_bank_checker u_data_bank_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_active        (init_active),
    .d1_valid           (d1_valid),
    .d1_scrub           (d1_scrub),
    .d2_scrub           (d2_scrub),
    .fifo_push          (fifo_push),
    .response           (response),
    .found_corrected    (found_corrected),
    .found_uncorrectable(found_uncorrectable),
    .err_word           (err_word),
    .d3_valid           (d3_valid),
    .d3_code            (d3_code),
    .d3_poison          (d3_poison),
    .ram_read           (ram_read),
    .ram_write          (ram_write),
    .fifo_full          (fifo_full),
    .rsp_valid_o        (rsp_valid_o),
    .rsp_o              (rsp_o),
    .rsp_pop_i          (rsp_pop_i),
    .d1_from_d2         (d1_from_d2),
    .d1_from_d3         (d1_from_d3),
    .d1_op              (d1_op),
    .d2_fire            (d2_fire),
    .d1_kind            (d1_op.op),
    .d1_row             (d1_op.row)
);
