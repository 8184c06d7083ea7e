// Flat-port wrapper of one tag pipe for the cocotb testbench.
module tag_pipe_tb
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             data_ready_i,

    // GRANT
    input  logic                  grant_i,
    input  logic [           1:0] grant_requester_i,
    input  logic [           2:0] grant_op_i,
    input  logic                  grant_cached_i,
    input  logic [      WayW-1:0] grant_way_i,
    input  logic [      TagW-1:0] grant_tag_i,
    input  logic [  BankSetW-1:0] grant_bank_set_i,
    input  logic                  grant_row_i,
    input  logic [   DomainW-1:0] grant_owner_i,
    input  logic [   DomainW-1:0] grant_domain_i,
    input  logic [RowOffsetW-1:0] grant_offset_i,
    input  logic [  RowBytes-1:0] grant_strb_i,
    input  logic [      RowW-1:0] grant_data_i,
    input  logic [   ReqTagW-1:0] grant_rtag_i,
    output logic                  nack_o,
    output logic                  ready_o,

    // DATA OP
    output logic                    dp_valid_o,
    output logic [             2:0] dp_op_o,
    output logic [             1:0] dp_requester_o,
    output logic [     ReqTagW-1:0] dp_rtag_o,
    output logic [             1:0] dp_resp_o,
    output logic [   HalfAddrW-1:0] dp_half_addr_o,
    output logic                    dp_row_o,
    output logic [    RowBytes-1:0] dp_strb_o,
    output logic [        RowW-1:0] dp_data_o,
    output logic [CounterSlotW-1:0] dp_slot_o,
    output logic [     DomainW-1:0] dp_owner_o,
    output logic [     DomainW-1:0] dp_domain_o,
    output logic [      StateW-1:0] dp_meta_state_o,
    output logic [        TagW-1:0] dp_meta_tag_o,
    output logic                    dp_scrub_o,

    // PATROL SCRUBBER
    input  logic                      scrub_enable_i,
    input  logic [ScrubIntervalW-1:0] scrub_interval_i,
    input  logic                      scrub_grant_i,
    output logic                      scrub_request_o,
    output logic [     HalfAddrW-1:0] scrub_half_addr_o,
    output logic                      scrub_row_o,
    output logic                      scrub_parked_o,
    output logic                      scrub_checked_o,
    output logic                      scrub_tag_corrected_o,
    output logic                      scrub_tag_uncorrectable_o,

    // EVENT UNIT
    output logic                             slot_claim_o,
    input  logic                             slot_grant_i,
    input  logic                             slot_none_free_i,
    input  logic [         CounterSlotW-1:0] slot_granted_i,
    output logic [               PaddrW-1:0] slot_line_o,
    output logic                             slot_free_o,
    output logic [         CounterSlotW-1:0] slot_freed_o,
    output logic                             slot_drop_o,
    input  logic                             slot_dropped_i,
    output logic [         CounterSlotW-1:0] busy_slot_o,
    input  logic                             busy_i,
    output logic                             xfer_claim_o,
    input  logic                             xfer_grant_i,
    output logic                             follow_claim_o,
    input  logic                             follow_grant_i,
    output logic                             follow_push_o,
    output logic [$bits(queue_follow_t)-1:0] follow_record_o,
    output logic                             follow_release_o,
    output logic [                 WayW-1:0] follow_query_way_o,
    output logic [             BankSetW-1:0] follow_query_set_o,
    input  logic                             follow_pending_i,

    // MISS UNIT
    input  logic                wb_free_i,
    output logic                claim_o,
    output logic                claim_maint_o,
    output logic                claim_drop_o,
    output logic                claim_alloc_o,
    output logic [    WayW-1:0] claim_victim_way_o,
    output logic [  StateW-1:0] claim_victim_state_o,
    output logic [    TagW-1:0] claim_victim_tag_o,
    output logic [BankSetW-1:0] claim_bank_set_o,

    // ERRORS
    output logic                  err_valid_o,
    output logic [           3:0] err_cls_o,
    output logic [    PaddrW-1:0] err_addr_o,
    output logic [ErrSourceW-1:0] err_source_o
);

`ifdef TAG_PIPE_SPM
  localparam bit Spm = 1'b1;
`else
  localparam bit Spm = 1'b0;
`endif
  localparam int unsigned Bank = 5;

  scn_bank_port_if port ();
  scn_data_pipe_if data_pipe ();
  scn_event_if event_port ();
  scn_err_if err ();
  scn_scrub_if scrub ();
  scn_miss_bank_if miss ();

  // Every MSHR busy, open to no line: a cached core op that misses is nacked. MSHR m holds way
  // HeldWay + m of the last set, and the write-back line way WriteBackWay of set 0 unless wb_free_i.
  localparam int unsigned HeldWay = 4;
  localparam int unsigned WriteBackWay = 9;

  always_comb begin
    for (int m = 0; m < MshrsPerBank; m++) begin
      miss.view[m] = '{
          valid: 1'b1,
          open: 1'b0,
          uncached: 1'b0,
          write: 1'b0,
          loads: 1'b0,
          tag: '1,
          bank_set: '1,
          way: WayW'(HeldWay + m)
      };
    end
  end
  assign miss.wb_free = wb_free_i;
  assign miss.wb_tag = '0;
  assign miss.wb_set = '0;
  assign miss.wb_way = WayW'(WriteBackWay);
  assign miss.blocked_ways = '0;

  scn_tag_pipe #(
      .Spm (Spm),
      .Bank(Bank)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   (tile_id_i),
      .data_ready_i(data_ready_i),
      .port        (port.pipe),
      .data_pipe   (data_pipe.tag),
      .event_port  (event_port.pipe),
      .miss        (miss.pipe),
      .err         (err.reporter),
      .scrub       (scrub.pipe)
  );

  // PATROL SCRUBBER, one bank alone resumes as soon as it parks
  assign scrub.enable = scrub_enable_i;
  assign scrub.interval = scrub_interval_i;
  assign scrub.resume = scrub.parked;
  assign port.scrub_grant = scrub_grant_i;
  assign scrub_request_o = port.scrub_request;
  assign scrub_half_addr_o = u_pipe.scrub_half_addr;
  assign scrub_row_o = port.scrub_row;
  assign scrub_parked_o = scrub.parked;
  assign scrub_checked_o = scrub.checked;
  assign scrub_tag_corrected_o = scrub.tag_corrected;
  assign scrub_tag_uncorrectable_o = scrub.tag_uncorrectable;

  // GRANT SIDE
  assign port.grant = grant_i;
  assign port.grant_requester = requester_e'(grant_requester_i);
  assign port.grant_req = '{
          tile: tile_id_i,
          domain: grant_domain_i,
          offset: grant_offset_i,
          uncached: 1'b0,
          op: bank_op_e'(grant_op_i),
          cached: grant_cached_i,
          way: grant_way_i,
          tag: grant_tag_i,
          bank_set: grant_bank_set_i,
          row: grant_row_i,
          owner: grant_owner_i,
          strb: grant_strb_i,
          data: grant_data_i,
          rtag: grant_rtag_i
      };
  assign port.rsp_pop = 1'b0;
  assign port.rsp_valid = 1'b0;
  assign port.rsp = '0;
  assign nack_o = port.nack;
  assign ready_o = port.ready;

  // DATA OP
  assign dp_valid_o = data_pipe.valid;
  assign dp_op_o = data_pipe.op.op;
  assign dp_requester_o = data_pipe.op.requester;
  assign dp_rtag_o = data_pipe.op.rtag;
  assign dp_resp_o = data_pipe.op.resp;
  assign dp_half_addr_o = data_pipe.op.half_addr;
  assign dp_row_o = data_pipe.op.row;
  assign dp_strb_o = data_pipe.op.strb;
  assign dp_data_o = data_pipe.op.data;
  assign dp_slot_o = data_pipe.op.slot;
  assign dp_owner_o = data_pipe.op.owner;
  assign dp_domain_o = data_pipe.op.domain;
  assign dp_meta_state_o = data_pipe.meta.state;
  assign dp_meta_tag_o = data_pipe.meta.tag;
  assign dp_scrub_o = data_pipe.scrub;

  // EVENT UNIT
  assign slot_claim_o = event_port.slot_claim;
  assign event_port.slot_grant = slot_grant_i;
  assign event_port.slot_none_free = slot_none_free_i;
  assign event_port.slot_granted = slot_granted_i;
  assign slot_line_o = event_port.slot_line;
  assign slot_free_o = event_port.slot_free;
  assign slot_freed_o = event_port.slot_freed;
  assign slot_drop_o = event_port.slot_drop;
  assign event_port.slot_dropped = slot_dropped_i;
  assign busy_slot_o = event_port.busy_slot;
  assign event_port.busy = busy_i;
  assign xfer_claim_o = event_port.xfer_claim;
  assign event_port.xfer_grant = xfer_grant_i;
  assign follow_claim_o = event_port.follow_claim;
  assign event_port.follow_grant = follow_grant_i;
  assign follow_push_o = event_port.follow_push;
  assign follow_record_o = event_port.follow_record;
  assign follow_release_o = event_port.follow_release;
  assign follow_query_way_o = event_port.follow_query_way;
  assign follow_query_set_o = event_port.follow_query_set;
  assign event_port.follow_pending = follow_pending_i;


  // MISS UNIT CLAIM
  assign claim_o = miss.claim;
  assign claim_maint_o = miss.claim_info.maint;
  assign claim_drop_o = miss.claim_info.drop;
  assign claim_alloc_o = miss.claim_info.alloc;
  assign claim_victim_way_o = miss.claim_info.victim_way;
  assign claim_victim_state_o = miss.claim_info.victim.state;
  assign claim_victim_tag_o = miss.claim_info.victim.tag;
  assign claim_bank_set_o = miss.claim_info.bank_set;

  // ERRORS
  assign err_valid_o = err.valid;
  assign err_cls_o = err.report.cls;
  assign err_addr_o = err.report.addr;
  assign err_source_o = err.report.source;

endmodule
