// Assertions on the home input: request and row handshakes, staged rows, data completions, reports.
module scn_home_in_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Sources = 6
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         coh_valid,
    input logic                         coh_ready,
    input home_request_t                coh_request,
    input logic                         coh_done,
    input logic                         coh_done_poisoned,
    input logic                         coh_done_malformed,
    input logic                         nc_valid,
    input logic                         nc_ready,
    input home_request_t                nc_request,
    input logic                         nc_done,
    input logic                         nc_done_poisoned,
    input logic                         nc_done_malformed,
    input logic                         answer_valid,
    input logic                         answer_stale,
    input logic                         answer_take,
    input logic                         answer_dirty,
    input logic                         row_valid,
    input logic                         row_ready,
    input row_addr_t                    row_addr,
    input logic          [    RowW-1:0] row_data,
    input logic          [RowBytes-1:0] row_strb,
    input logic                         row_over,
    input logic                         err_valid,
    input home_err_e                    err_class,
    input logic          [ Sources-1:0] report_valid,
    input logic          [ Sources-1:0] report_free,
    input logic          [ Sources-1:0] report_held,
    input logic                         config_enable
);

  // Checks start at the first reset, as state is random before it. The flag's initial value
  // is testbench state, never synthesized.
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

  // REQUESTS
  home_request_t                coh_request_q;
  home_request_t                nc_request_q;
  logic                         coh_waiting_q;
  logic                         nc_waiting_q;
  row_addr_t                    row_addr_q;
  logic          [    RowW-1:0] row_data_q;
  logic          [RowBytes-1:0] row_strb_q;
  logic                         row_over_q;
  logic                         row_waiting_q;

  always_ff @(posedge clk_i) begin
    coh_request_q <= coh_request;
    nc_request_q  <= nc_request;
    coh_waiting_q <= rst_ni && coh_valid && !coh_ready;
    nc_waiting_q  <= rst_ni && nc_valid && !nc_ready;
    row_addr_q    <= row_addr;
    row_data_q    <= row_data;
    row_strb_q    <= row_strb;
    row_over_q    <= row_over;
    row_waiting_q <= rst_ni && row_valid && !row_ready;
  end

  // Only a clear of ENABLE withdraws a request.
  a_coh_stable :
  assert property (coh_waiting_q && $past(
      config_enable
  ) |-> coh_valid && coh_request == coh_request_q)
  else $error("home_in: coherent request changed before it was taken");

  a_nc_stable :
  assert property (nc_waiting_q && $past(config_enable) |-> nc_valid && nc_request == nc_request_q)
  else $error("home_in: non-coherent request changed before it was taken");

  a_one_sink :
  assert property (!(coh_valid && nc_valid))
  else $error("home_in: a request offered to both sinks");

  a_nc_served :
  assert property (nc_valid |-> nc_request.refuse == RefuseNone
      && (nc_request.kind inside {KindRead, KindWrite}))
  else $error("home_in: a refused request or a coherence message sent to the packet slots");

  a_enable_first :
  assert property ((coh_valid || nc_valid) && !$past(
      coh_valid || nc_valid
  ) |-> $past(
      config_enable
  ))
  else $error("home_in: request presented while ENABLE was clear");

  a_one_done :
  assert property (!(coh_done && nc_done))
  else $error("home_in: two data completions in one cycle");

  // Every WRITE taken and every PUTM served gets one data completion, in the order they were taken.
  logic [2:0] data_owed_q;
  logic       data_taken;
  logic       data_done;

  assign data_taken = (coh_valid && coh_ready && ((coh_request.kind == KindWrite)
      || ((coh_request.kind == KindPutm) && (coh_request.refuse == RefuseNone))))
      || (nc_valid && nc_ready && (nc_request.kind == KindWrite));
  assign data_done = coh_done || nc_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_owed_q <= '0;
    end else begin
      data_owed_q <= data_owed_q + 3'(data_taken) - 3'(data_done);
    end
  end

  a_done_after_take :
  assert property (data_done |-> data_owed_q != '0)
  else $error("home_in: data completion with no WRITE or PUTM taken");

  a_done_flags :
  assert property (!(coh_done_poisoned && coh_done_malformed) && !(nc_done_poisoned && nc_done_malformed))
  else $error("home_in: a data completion both poisoned and malformed");

  a_done_bound :
  assert property (data_owed_q <= 3'd4)
  else $error("home_in: more than four requests wait for their data");

  // ANSWERS
  a_rows_stable :
  assert property (row_waiting_q |-> row_valid && row_addr == row_addr_q && row_data == row_data_q
      && row_strb == row_strb_q && row_over == row_over_q)
  else $error("home_in: row write changed before it was taken");

  a_row_pool :
  assert property (row_valid |-> row_addr.pool != PoolNcRead)
  else $error("home_in: network data written into the READ slots");

  a_answer_rows_under :
  assert property (row_valid && !row_over |-> row_addr.pool == PoolEntry && row_strb == '1)
  else $error("home_in: answer rows written outside the entries or in part");

  a_take_fresh :
  assert property (answer_valid && answer_take |-> !answer_stale && answer_dirty)
  else $error("home_in: the entries took the data of a stale or clean answer");

  // REPORTS
  // Every source offers only when its slot is free, so no report is lost.
  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_report_kept :
    assert property (report_valid[source] |-> report_free[source])
    else $error("home_in: report of source %0d offered while its slot was full", source);
  end

  a_report_class :
  assert property (err_valid |-> 32'(err_class) < HomeErrClasses)
  else $error("home_in: report of an unknown class");

  a_report_held :
  assert property (err_valid == (report_held != '0))
  else $error("home_in: log port and held reports disagree");

  // COVER POINTS
  c_both_rows :
  cover property (row_valid && !row_ready ##1 row_valid && row_ready);
  c_reports_meet :
  cover property ($countones(report_valid) > 1);
  c_stale :
  cover property (answer_valid && answer_stale);

endmodule

bind scn_home_in scn_home_in_checker #(
    .Sources(Sources)
) u_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .coh_valid         (coh_req.valid),
    .coh_ready         (coh_req.ready),
    .coh_request       (coh_req.request),
    .coh_done          (coh_req.data_done),
    .coh_done_poisoned (coh_req.data_poisoned),
    .coh_done_malformed(coh_req.data_malformed),
    .nc_valid          (nc_req.valid),
    .nc_ready          (nc_req.ready),
    .nc_request        (nc_req.request),
    .nc_done           (nc_req.data_done),
    .nc_done_poisoned  (nc_req.data_poisoned),
    .nc_done_malformed (nc_req.data_malformed),
    .answer_valid      (answers.valid),
    .answer_stale      (answers.stale),
    .answer_take       (answers.take_data),
    .answer_dirty      (answers.answer.dirty),
    .row_valid         (row_write.valid),
    .row_ready         (row_write.ready),
    .row_addr          (row_write.addr),
    .row_data          (row_write.data),
    .row_strb          (row_write.strb),
    .row_over          (row_write.over),
    .err_valid         (err.valid),
    .err_class         (err.report.cls),
    .report_valid      (report_valid),
    .report_free       (report_free),
    .report_held       (u_err.held_q),
    .config_enable     (config_i.enable)
);
