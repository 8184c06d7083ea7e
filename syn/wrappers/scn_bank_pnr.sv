// One bank, tag pipeline and data bank, with its interfaces as flat ports, a layout top.
module scn_bank_pnr
  import scn_pkg::*;
#(
    parameter bit Spm = 1'(`SCN_PNR_SPM)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // CROSSBAR
    input  logic       grant_i,
    input  requester_e grant_requester_i,
    input  bank_req_t  grant_req_i,
    output logic       nack_o,
    output logic       rsp_valid_o,
    input  logic       rsp_pop_i,
    output bank_rsp_t  rsp_o,
    output logic       ready_o,
    output logic       scrub_request_o,
    output logic       scrub_row_o,
    input  logic       scrub_grant_i,

    // EVENT UNIT, TAG SIDE
    output logic                             slot_claim_o,
    input  logic                             slot_grant_i,
    input  logic          [CounterSlotW-1:0] slot_granted_i,
    output logic          [      PaddrW-1:0] slot_line_o,
    input  logic                             slot_none_free_i,
    output logic                             slot_free_o,
    output logic          [CounterSlotW-1:0] slot_freed_o,
    output logic                             slot_drop_o,
    input  logic                             slot_dropped_i,
    output logic          [CounterSlotW-1:0] busy_slot_o,
    input  logic                             busy_i,
    output logic                             xfer_claim_o,
    input  logic                             xfer_grant_i,
    output logic                             follow_claim_o,
    input  logic                             follow_grant_i,
    output logic                             follow_push_o,
    output queue_follow_t                    follow_record_o,
    output logic                             follow_release_o,
    output logic          [        WayW-1:0] follow_query_way_o,
    output logic          [    BankSetW-1:0] follow_query_set_o,
    input  logic                             follow_pending_i,

    // EVENT UNIT, DATA SIDE
    output logic                        add_d1_o,
    output logic     [CounterSlotW-1:0] add_d1_slot_o,
    output logic                        add_d2_o,
    output logic     [CounterSlotW-1:0] add_d2_slot_o,
    output logic                        fire_o,
    output logic     [CounterSlotW-1:0] fire_slot_o,
    output logic                        command_valid_o,
    output logic                        command_poison_o,
    output command_t                    command_o,

    // ERRORS
    output logic        tag_err_valid_o,
    output err_report_t tag_err_report_o,
    output logic        data_err_valid_o,
    output err_report_t data_err_report_o,

    // MISS UNIT
    input  mshr_view_t  [MshrsPerBank-1:0] miss_view_i,
    input  logic                           miss_wb_free_i,
    input  logic        [        TagW-1:0] miss_wb_tag_i,
    input  logic        [    BankSetW-1:0] miss_wb_set_i,
    input  logic        [        WayW-1:0] miss_wb_way_i,
    input  logic        [     NumWays-1:0] miss_blocked_ways_i,
    output logic        [    BankSetW-1:0] miss_blocked_set_o,
    output logic                           miss_claim_o,
    output miss_claim_t                    miss_claim_info_o,

    // PATROL SCRUBBER
    input  logic                      scrub_enable_i,
    input  logic [ScrubIntervalW-1:0] scrub_interval_i,
    input  logic                      scrub_resume_i,
    output logic                      scrub_parked_o,
    output logic                      scrub_checked_o,
    output logic                      scrub_tag_corrected_o,
    output logic                      scrub_tag_uncorrected_o,
    output logic                      scrub_data_corrected_o,
    output logic                      scrub_data_uncorrected_o
);

  scn_bank_port_if port ();
  scn_data_pipe_if data_pipe ();
  scn_event_if event_port ();
  scn_miss_bank_if miss ();
  scn_bank_event_if bank_events ();
  scn_err_if tag_err ();
  scn_err_if data_err ();
  scn_scrub_if scrub ();

  logic data_ready;

  // CROSSBAR
  assign port.grant                = grant_i;
  assign port.grant_requester      = grant_requester_i;
  assign port.grant_req            = grant_req_i;
  assign nack_o                    = port.nack;
  assign rsp_valid_o               = port.rsp_valid;
  assign port.rsp_pop              = rsp_pop_i;
  assign rsp_o                     = port.rsp;
  assign ready_o                   = port.ready;
  assign scrub_request_o           = port.scrub_request;
  assign scrub_row_o               = port.scrub_row;
  assign port.scrub_grant          = scrub_grant_i;

  // PATROL SCRUBBER
  assign scrub.enable              = scrub_enable_i;
  assign scrub.interval            = scrub_interval_i;
  assign scrub.resume              = scrub_resume_i;
  assign scrub_parked_o            = scrub.parked;
  assign scrub_checked_o           = scrub.checked;
  assign scrub_tag_corrected_o     = scrub.tag_corrected;
  assign scrub_tag_uncorrected_o   = scrub.tag_uncorrectable;
  assign scrub_data_corrected_o    = scrub.data_corrected;
  assign scrub_data_uncorrected_o  = scrub.data_uncorrectable;

  // EVENT UNIT
  assign slot_claim_o              = event_port.slot_claim;
  assign event_port.slot_grant     = slot_grant_i;
  assign event_port.slot_granted   = slot_granted_i;
  assign slot_line_o               = event_port.slot_line;
  assign event_port.slot_none_free = slot_none_free_i;
  assign slot_free_o               = event_port.slot_free;
  assign slot_freed_o              = event_port.slot_freed;
  assign slot_drop_o               = event_port.slot_drop;
  assign event_port.slot_dropped   = slot_dropped_i;
  assign busy_slot_o               = event_port.busy_slot;
  assign event_port.busy           = busy_i;
  assign xfer_claim_o              = event_port.xfer_claim;
  assign event_port.xfer_grant     = xfer_grant_i;
  assign follow_claim_o            = event_port.follow_claim;
  assign event_port.follow_grant   = follow_grant_i;
  assign follow_push_o             = event_port.follow_push;
  assign follow_record_o           = event_port.follow_record;
  assign follow_release_o          = event_port.follow_release;
  assign follow_query_way_o        = event_port.follow_query_way;
  assign follow_query_set_o        = event_port.follow_query_set;
  assign event_port.follow_pending = follow_pending_i;

  assign add_d1_o                  = bank_events.add_d1;
  assign add_d1_slot_o             = bank_events.add_d1_slot;
  assign add_d2_o                  = bank_events.add_d2;
  assign add_d2_slot_o             = bank_events.add_d2_slot;
  assign fire_o                    = bank_events.fire;
  assign fire_slot_o               = bank_events.fire_slot;
  assign command_valid_o           = bank_events.command_valid;
  assign command_poison_o          = bank_events.command_poison;
  assign command_o                 = bank_events.command;

  // MISS UNIT
  assign miss.view                 = miss_view_i;
  assign miss.wb_free              = miss_wb_free_i;
  assign miss.wb_tag               = miss_wb_tag_i;
  assign miss.wb_set               = miss_wb_set_i;
  assign miss.wb_way               = miss_wb_way_i;
  assign miss.blocked_ways         = miss_blocked_ways_i;
  assign miss_blocked_set_o        = miss.blocked_set;
  assign miss_claim_o              = miss.claim;
  assign miss_claim_info_o         = miss.claim_info;

  // ERRORS
  assign tag_err_valid_o           = tag_err.valid;
  assign tag_err_report_o          = tag_err.report;
  assign data_err_valid_o          = data_err.valid;
  assign data_err_report_o         = data_err.report;

  scn_tag_pipe #(
      .Spm (Spm),
      .Bank(0)
  ) u_tag_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   (tile_id_i),
      .data_ready_i(data_ready),
      .port        (port),
      .data_pipe   (data_pipe),
      .event_port  (event_port),
      .miss        (miss),
      .err         (tag_err),
      .scrub       (scrub)
  );

  scn_data_bank #(
      .Spm (Spm),
      .Bank(0)
  ) u_data_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tile_id_i(tile_id_i),
      .pipe     (data_pipe),
      .port     (port),
      .events   (bank_events),
      .err      (data_err),
      .scrub    (scrub),
      .ready_o  (data_ready)
  );

endmodule
