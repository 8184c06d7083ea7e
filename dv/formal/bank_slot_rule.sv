// Formal wrapper of one bank's tag pipe and data bank: a RAM half never takes a D1 read and a D3 write in one cycle.
module bank_slot_rule
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Crossbar grant and scrub slot
    input logic       grant_i,
    input requester_e grant_requester_i,
    input bank_req_t  grant_req_i,
    input logic       scrub_grant_i,
    input logic       rsp_pop_i,

    // Event unit answers
    input logic                    slot_grant_i,
    input logic                    slot_none_free_i,
    input logic [CounterSlotW-1:0] slot_granted_i,
    input logic                    busy_i,
    input logic                    xfer_grant_i,
    input logic                    follow_grant_i,
    input logic                    follow_pending_i,

    // Miss unit view
    input mshr_view_t [MshrsPerBank-1:0] view_i,
    input logic                          wb_free_i,
    input logic       [        TagW-1:0] wb_tag_i,
    input logic       [    BankSetW-1:0] wb_set_i,
    input logic       [        WayW-1:0] wb_way_i,
    input logic       [     NumWays-1:0] blocked_ways_i,

    // Scrub control
    input logic                      scrub_enable_i,
    input logic [ScrubIntervalW-1:0] scrub_interval_i,
    input logic                      scrub_resume_i
);

  scn_bank_port_if port ();
  scn_data_pipe_if data_pipe ();
  scn_event_if event_port ();
  scn_miss_bank_if miss ();
  scn_err_if tag_err ();
  scn_err_if data_err ();
  scn_scrub_if scrub ();
  scn_bank_event_if events ();

  logic data_ready;

  assign port.grant                = grant_i;
  assign port.grant_requester      = grant_requester_i;
  assign port.grant_req            = grant_req_i;
  assign port.scrub_grant          = scrub_grant_i;
  assign port.rsp_pop              = rsp_pop_i;
  assign event_port.slot_grant     = slot_grant_i;
  assign event_port.slot_none_free = slot_none_free_i;
  assign event_port.slot_dropped   = 1'b1;
  assign event_port.slot_granted   = slot_granted_i;
  assign event_port.busy           = busy_i;
  assign event_port.xfer_grant     = xfer_grant_i;
  assign event_port.follow_grant   = follow_grant_i;
  assign event_port.follow_pending = follow_pending_i;
  assign miss.view                 = view_i;
  assign miss.wb_free              = wb_free_i;
  assign miss.wb_tag               = wb_tag_i;
  assign miss.wb_set               = wb_set_i;
  assign miss.wb_way               = wb_way_i;
  assign miss.blocked_ways         = blocked_ways_i;
  assign scrub.enable              = scrub_enable_i;
  assign scrub.interval            = scrub_interval_i;
  assign scrub.resume              = scrub_resume_i;

  scn_tag_pipe #(
      .Spm (1'b0),
      .Bank(0)
  ) u_tag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   ('0),
      .data_ready_i(data_ready),
      .port        (port),
      .data_pipe   (data_pipe),
      .event_port  (event_port),
      .miss        (miss),
      .err         (tag_err),
      .scrub       (scrub)
  );

  scn_data_bank #(
      .Spm (1'b0),
      .Bank(0)
  ) u_data (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tile_id_i('0),
      .pipe     (data_pipe),
      .port     (port),
      .events   (events),
      .err      (data_err),
      .scrub    (scrub),
      .ready_o  (data_ready)
  );

  // ENVIRONMENT
  // The first cycle is in reset. The crossbar grants only when the bank is ready, and a scrub check
  // only when the scrubber asks and no op is granted. Its slot rule holds at the grant: no op
  // reads a half that the grant three cycles before writes, a scrub check counting as a write of
  // its row.
  logic                   started_q = 1'b0;
  logic [RowsPerLine-1:0] rows;
  logic [RowsPerLine-1:0] reads;
  logic [RowsPerLine-1:0] writes;
  logic [RowsPerLine-1:0] scrub_half;
  logic [RowsPerLine-1:0] writes_t1_q;
  logic [RowsPerLine-1:0] writes_t2_q;
  logic [RowsPerLine-1:0] writes_d1_q;
  logic [RowsPerLine-1:0] reads_t1_q;
  logic [RowsPerLine-1:0] reads_t2_q;
  logic [RowsPerLine-1:0] declared_writes_t1_q;
  logic [RowsPerLine-1:0] declared_writes_t2_q;

  assign rows = bop_both_rows(grant_req_i.op) ? '1 : RowsPerLine'(1) << grant_req_i.row;
  assign scrub_half = RowsPerLine'(1) << port.scrub_row;
  assign reads = grant_i && bop_reads_d1(grant_req_i.op) ? rows : (scrub_grant_i ? scrub_half : '0);
  assign writes = grant_i && bop_writes_d3(
      grant_req_i.op
  ) ? rows : (scrub_grant_i ? scrub_half : '0);

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      writes_t1_q <= '0;
      writes_t2_q <= '0;
      writes_d1_q <= '0;
      reads_t1_q  <= '0;
      reads_t2_q  <= '0;
    end else begin
      writes_t1_q <= writes;
      writes_t2_q <= writes_t1_q;
      writes_d1_q <= writes_t2_q;
      reads_t1_q  <= reads;
      reads_t2_q  <= reads_t1_q;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!grant_i || port.ready);
      assume (!scrub_grant_i || (port.scrub_request && port.ready && !grant_i));
      assume ((reads & writes_d1_q) == '0);
    end
  end

  // PROPERTIES
  // The op entering D1 reads and writes only the halves its grant declared, a D3 write is the op
  // that entered D1 three cycles before, and no half is read and written in one cycle.
  logic [RowsPerLine-1:0] op_rows;
  logic [RowsPerLine-1:0] entry_writes;
  logic [RowsPerLine-1:0] entry_writes_d1_q;
  logic [RowsPerLine-1:0] entry_writes_d2_q;
  logic [RowsPerLine-1:0] entry_writes_d3_q;

  assign op_rows = (data_pipe.op.op == DopZero) ? '1 : RowsPerLine'(1) << data_pipe.op.row;
  assign entry_writes = (data_pipe.valid
      && (data_pipe.op.op inside {DopMerge, DopWrite, DopAdd, DopCommand, DopZero})) ? op_rows : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_writes_d1_q <= '0;
      entry_writes_d2_q <= '0;
      entry_writes_d3_q <= '0;
    end else begin
      entry_writes_d1_q <= entry_writes;
      entry_writes_d2_q <= entry_writes_d1_q;
      entry_writes_d3_q <= entry_writes_d2_q;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (data_pipe.valid && (data_pipe.op.op inside {DopRead, DopMerge, DopAdd, DopCommand})) begin
        assert ((op_rows & ~reads_t2_q) == '0);
      end
      if (data_pipe.valid && (data_pipe.op.op inside {DopMerge, DopWrite, DopAdd, DopCommand, DopZero})) begin
        assert ((op_rows & ~writes_t2_q) == '0);
      end
      assert ((u_data.ram_write & ~entry_writes_d3_q) == '0);
      assert ((u_data.ram_read & u_data.ram_write) == '0);
    end
  end

endmodule
