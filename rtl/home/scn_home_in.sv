// Input of the home: requests, answers and their data flits off the link, with the input checks.
module scn_home_in
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [TileW-1:0] tile_id_i,
    input home_config_t             config_i,

    // LINK
          scn_flit_if.sink request_in,
          scn_flit_if.sink reply_in,
          scn_flit_if.sink probe_in,
    input logic            bad_class_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the header fields that the log keeps.
    input flit_t           bad_class_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOME SIDE
    scn_home_req_if.source       coh_req,
    scn_home_req_if.source       nc_req,
    scn_home_answer_if.source    answers,
    scn_home_row_write_if.writer row_write,
    scn_home_err_if.reporter     err,

    output home_counts_t counts_o
);

  localparam int unsigned Sources = 6;
  localparam int unsigned SourceTake = 0;
  localparam int unsigned SourceRequest = 1;
  localparam int unsigned SourceReply = 2;
  localparam int unsigned SourceStale = 3;
  localparam int unsigned SourceProbe = 4;
  localparam int unsigned SourceClass = 5;

  logic [Sources-1:0] report_valid;
  home_err_report_t report[Sources];
  logic [Sources-1:0] report_free;
  logic [Sources-1:0] report_empty;  // keeps the log port off the request valid

  // REQUEST CLASS
  logic request_row_valid;
  row_addr_t request_row_addr;
  logic [RowW-1:0] request_row_data;
  logic [RowBytes-1:0] request_row_strb;
  logic request_row_grant;

  scn_home_in_request u_request (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .config_i          (config_i),
      .request_in        (request_in),
      .coh_req           (coh_req),
      .nc_req            (nc_req),
      .row_valid_o       (request_row_valid),
      .row_addr_o        (request_row_addr),
      .row_data_o        (request_row_data),
      .row_strb_o        (request_row_strb),
      .row_grant_i       (request_row_grant),
      .take_report_o     (report_valid[SourceTake]),
      .take_report_data_o(report[SourceTake]),
      .take_free_i       (report_empty[SourceTake]),
      .flit_report_o     (report_valid[SourceRequest]),
      .flit_report_data_o(report[SourceRequest]),
      .flit_free_i       (report_free[SourceRequest]),
      .counts_o          (counts_o)
  );

  // REPLY CLASS
  logic                 reply_row_valid;
  row_addr_t            reply_row_addr;
  logic      [RowW-1:0] reply_row_data;
  logic                 reply_row_ready;

  scn_home_in_reply u_reply (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .config_i           (config_i),
      .reply_in           (reply_in),
      .answers            (answers),
      .row_valid_o        (reply_row_valid),
      .row_addr_o         (reply_row_addr),
      .row_data_o         (reply_row_data),
      .row_ready_i        (reply_row_ready),
      .flit_report_o      (report_valid[SourceReply]),
      .flit_report_data_o (report[SourceReply]),
      .flit_free_i        (report_free[SourceReply]),
      .stale_report_o     (report_valid[SourceStale]),
      .stale_report_data_o(report[SourceStale]),
      .stale_free_i       (report_free[SourceStale])
  );

  // ROW PORT
  // Reply rows go first, as replies always sink; request data waits. A row offered and not taken
  // stays on the port until it is.
  logic request_hold_q;
  logic reply_selected;

  assign reply_selected    = reply_row_valid && !request_hold_q;
  assign row_write.valid   = reply_row_valid || request_row_valid;
  assign row_write.addr    = reply_selected ? reply_row_addr : request_row_addr;
  assign row_write.data    = reply_selected ? reply_row_data : request_row_data;
  assign row_write.strb    = reply_selected ? '1 : request_row_strb;
  assign row_write.over    = !reply_selected;
  assign reply_row_ready   = reply_selected && row_write.ready;
  assign request_row_grant = request_row_valid && !reply_selected && row_write.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_hold_q <= 1'b0;
    end else begin
      request_hold_q <= request_row_valid && !reply_selected && !row_write.ready;
    end
  end

  // PROBE CLASS
  // The home receives no probe, so every probe-class packet is drained and logged once.
  /* verilator lint_off UNUSEDSIGNAL */
  coh_header_t probe_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        probe_open_q;
  logic        probe_first;

  assign probe_header = coh_header_t'(probe_in.flit.data);
  assign probe_first = !probe_open_q;
  assign probe_in.ready = !probe_first || report_free[SourceProbe];
  assign report_valid[SourceProbe] = probe_in.valid && probe_in.ready && probe_first;
  assign report[SourceProbe] = '{
          cls: HomeErrMalformed,
          addr: probe_header.target,
          tile: probe_header.source_tile,
          domain: probe_header.domain
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      probe_open_q <= 1'b0;
    end else if (probe_in.valid && probe_in.ready) begin
      probe_open_q <= !probe_in.flit.tail;
    end
  end

  // CLASS 3
  // The link cannot hold these flits back, so their source is served first by the log port and its one
  // report slot is always free again in the next cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  coh_header_t bad_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bad_header = coh_header_t'(bad_class_flit_i.data);
  assign report_valid[SourceClass] = bad_class_i;
  assign report[SourceClass] = '{
          cls: HomeErrMalformed,
          addr: bad_class_flit_i.head ? bad_header.target : '0,
          tile: bad_class_flit_i.head ? bad_header.source_tile : '0,
          domain: bad_class_flit_i.head ? bad_header.domain : '0
      };

  // ERROR PORT
  scn_home_in_err #(
      .Sources(Sources),
      .Urgent (SourceClass)
  ) u_err (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (report_valid),
      .report_i(report),
      .free_o  (report_free),
      .empty_o (report_empty),
      .err     (err)
  );

endmodule
