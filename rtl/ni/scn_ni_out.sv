// Network output: RDMA transfers, counter notifications and core remote ops onto the request class.
module scn_ni_out
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic        [TileW-1:0] tile_id_i,
    input csr_config_t             config_i,

    scn_ni_command_if.ni_out  command,
    scn_remote_if.ni          remote,
    scn_core_reply_if.ni_out  core_reply,
    scn_art_lookup_if.client  lookup,
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp,

    // INCARNATION TABLE, answered the next cycle
    output logic [       TileW-1:0] inc_read_tile_o,
    output logic                    inc_read_o,
    input  logic [IncarnationW-1:0] inc_read_data_i,

    scn_flit_if.source  request_out,
    scn_dma_if.dma      dma,
    scn_err_if.reporter err
);

  localparam int unsigned BufferRows = 32;
  localparam int unsigned BufferW = $clog2(BufferRows);
  localparam int unsigned NotifyBit = ReqTagW - 1;  // rtag of a counter line read
  localparam int unsigned DmaBit = ReqTagW - 2;  // rtag of a DRAM counter add
  localparam int unsigned DirectBit = ReqTagW - 3;  // with DmaBit, rtag of a direct row write
  localparam int unsigned LookupClients = 5;
  localparam int unsigned FlitSources = 4;

  logic unused_inputs;
  assign unused_inputs = ^{command.xfer_claimed, bank_rsp.rsp.requester, dma.r_last};

  // PORTS CLOSED IN RESET
  logic                            xfer_available;
  logic                            notify_ready;
  logic                            remote_ready;

  // TRANSFER TABLE
  logic                            check_lookup;
  logic        [       PaddrW-1:0] check_addr;
  logic                            sched_lookup;
  logic        [       PaddrW-1:0] sched_addr;
  logic                            notify_lookup;
  logic                            notify_line_lookup;
  logic        [       PaddrW-1:0] notify_addr;
  logic        [LookupClients-1:0] lookup_grant;
  logic                            packet_valid;
  logic                            packet_ready;
  noc_header_t                     packet_header;
  logic                            packet_local;
  logic        [       PaddrW-1:0] packet_source;
  logic        [         WayW-1:0] packet_way;
  logic                            packet_epoch;
  logic        [              1:0] table_unlanded;
  logic                            table_err_valid;
  logic                            table_err_ready;
  err_report_t                     table_err_report;
  logic                            job_valid;
  logic                            job_ready;
  dma_job_t                        job;
  logic                            dma_release_valid;
  logic                            dma_release_ready;
  logic        [    XferSlotW-1:0] dma_release_slot;

  scn_ni_out_table #(
      .Spm(Spm)
  ) u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .incarnation_i      (config_i.incarnation),
      .memory_tile_i      (config_i.memory_tile),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .dma_release_valid_i(dma_release_valid),
      .dma_release_slot_i (dma_release_slot),
      .dma_release_ready_o(dma_release_ready),
      .command_valid_i    (command.command_valid),
      .command_i          (command.command),
      .xfer_available_o   (xfer_available),
      .xfer_released_o    (command.xfer_released),
      .check_lookup_o     (check_lookup),
      .check_addr_o       (check_addr),
      .check_grant_i      (lookup_grant[0]),
      .sched_lookup_o     (sched_lookup),
      .sched_addr_o       (sched_addr),
      .sched_grant_i      (lookup_grant[1]),
      .lookup_result_i    (lookup.result),
      .lookup_epoch_i     (lookup.epoch),
      .unlanded_o         (table_unlanded),
      .inc_read_o         (inc_read_o),
      .inc_read_tile_o    (inc_read_tile_o),
      .inc_read_data_i    (inc_read_data_i),
      .packet_valid_o     (packet_valid),
      .packet_ready_i     (packet_ready),
      .packet_header_o    (packet_header),
      .packet_local_o     (packet_local),
      .packet_source_o    (packet_source),
      .packet_way_o       (packet_way),
      .packet_epoch_o     (packet_epoch),
      .err_valid_o        (table_err_valid),
      .err_ready_i        (table_err_ready),
      .err_report_o       (table_err_report)
  );

  // SOURCE ROWS
  logic                         source_bank_valid;
  logic                         source_bank_ready;
  logic        [     BankW-1:0] source_bank;
  bank_req_t                    source_bank_req;
  logic                         source_row_valid;
  logic                         head_valid;
  noc_header_t                  head_header;
  logic                         head_local;
  logic        [RowOffsetW-1:0] head_source_lane;
  logic                         head_pop;
  logic                         row_valid;
  logic                         row_poison;
  logic        [      RowW-1:0] row_data;
  logic                         row_pop;
  logic                         row_poison_in;
  logic        [           1:0] source_unlanded;

  scn_ni_out_source #(
      .BufferRows(BufferRows)
  ) u_source (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .packet_valid_i    (packet_valid),
      .packet_ready_o    (packet_ready),
      .packet_header_i   (packet_header),
      .packet_local_i    (packet_local),
      .packet_source_i   (packet_source),
      .packet_way_i      (packet_way),
      .packet_epoch_i    (packet_epoch),
      .bank_valid_o      (source_bank_valid),
      .bank_ready_i      (source_bank_ready),
      .bank_o            (source_bank),
      .bank_req_o        (source_bank_req),
      .row_valid_i       (source_row_valid),
      .row_index_i       (bank_rsp.rsp.rtag[BufferW-1:0]),
      .row_poison_i      (row_poison_in),
      .row_data_i        (bank_rsp.rsp.data),
      .unlanded_o        (source_unlanded),
      .head_valid_o      (head_valid),
      .head_header_o     (head_header),
      .head_local_o      (head_local),
      .head_source_lane_o(head_source_lane),
      .head_pop_i        (head_pop),
      .row_out_valid_o   (row_valid),
      .row_out_poison_o  (row_poison),
      .row_out_data_o    (row_data),
      .row_out_pop_i     (row_pop)
  );

  logic  [FlitSources-1:0] flit_valid;
  logic  [FlitSources-1:0] flit_ready;
  flit_t                   flits      [FlitSources];

  scn_ni_out_packetizer u_packetizer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid),
      .head_header_i     (head_header),
      .head_local_i      (head_local),
      .head_source_lane_i(head_source_lane),
      .head_pop_o        (head_pop),
      .row_valid_i       (row_valid),
      .row_poison_i      (row_poison),
      .row_data_i        (row_data),
      .row_pop_o         (row_pop),
      .flit_valid_o      (flit_valid[0]),
      .flit_ready_i      (flit_ready[0]),
      .flit_o            (flits[0])
  );

  // NOTIFICATIONS
  logic                    notify_bank_valid;
  logic                    notify_bank_ready;
  logic        [BankW-1:0] notify_bank;
  bank_req_t               notify_bank_req;
  logic                    notify_err_valid;
  logic                    notify_err_ready;
  err_report_t             notify_err_report;
  logic        [      1:0] notify_unlanded;
  logic                    notify_row_valid;

  scn_ni_out_notifier u_notifier (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .incarnation_i     (config_i.incarnation),
      .notify_valid_i    (command.notify_valid),
      .notify_ready_o    (notify_ready),
      .notify_i          (command.notify),
      .notify_done_o     (command.notify_done),
      .notify_done_slot_o(command.notify_done_slot),
      .lookup_o          (notify_lookup),
      .lookup_line_o     (notify_line_lookup),
      .lookup_addr_o     (notify_addr),
      .lookup_grant_i    (lookup_grant[2]),
      .lookup_result_i   (lookup.result),
      .lookup_epoch_i    (lookup.epoch),
      .unlanded_o        (notify_unlanded),
      .bank_valid_o      (notify_bank_valid),
      .bank_ready_i      (notify_bank_ready),
      .bank_o            (notify_bank),
      .bank_req_o        (notify_bank_req),
      .row_valid_i       (notify_row_valid),
      .row_index_i       (bank_rsp.rsp.rtag[0]),
      .row_poison_i      (row_poison_in),
      .row_data_i        (bank_rsp.rsp.data),
      .flit_valid_o      (flit_valid[1]),
      .flit_ready_i      (flit_ready[1]),
      .flit_o            (flits[1]),
      .err_valid_o       (notify_err_valid),
      .err_ready_i       (notify_err_ready),
      .err_report_o      (notify_err_report)
  );

  // CORE REMOTE OPS
  logic        core_err_valid;
  logic        core_err_ready;
  err_report_t core_err_report;
  logic        stale_valid;
  err_report_t stale_report;

  scn_ni_out_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .incarnation_i (config_i.incarnation),
      .timeout_i     (config_i.remote_timeout),
      .memory_tile_i (config_i.memory_tile),
      .req_valid_i   (remote.req_valid),
      .req_ready_o   (remote_ready),
      .req_i         (remote.req),
      .rsp_valid_o   (remote.rsp_valid),
      .rsp_o         (remote.rsp),
      .reply_valid_i (core_reply.valid),
      .reply_error_i (core_reply.error),
      .reply_tag_i   (core_reply.tag),
      .reply_data_i  (core_reply.data),
      .flit_valid_o  (flit_valid[2]),
      .flit_ready_i  (flit_ready[2]),
      .flit_o        (flits[2]),
      .err_valid_o   (core_err_valid),
      .err_ready_i   (core_err_ready),
      .err_report_o  (core_err_report),
      .stale_valid_o (stale_valid),
      .stale_report_o(stale_report)
  );

  // DRAM BURSTS
  logic                     dram_flit_valid;
  logic                     dram_flit_ready;
  logic                     add_lookup;
  logic        [PaddrW-1:0] add_addr;
  logic                     add_bank_valid;
  logic                     add_bank_ready;
  logic        [ BankW-1:0] add_bank;
  bank_req_t                add_bank_req;
  logic                     read_err_valid;
  logic                     read_err_ready;
  err_report_t              read_err_report;
  logic                     write_err_valid;
  logic                     write_err_ready;
  err_report_t              write_err_report;
  logic                     direct_lookup;
  logic        [PaddrW-1:0] direct_addr;
  logic                     direct_bank_valid;
  logic                     direct_bank_ready;
  logic        [ BankW-1:0] direct_bank;
  bank_req_t                direct_bank_req;
  logic                     direct_rsp_valid;
  logic                     direct_err_valid;
  logic                     direct_err_ready;
  err_report_t              direct_err_report;

  logic        [       1:0] direct_unlanded;
  logic        [       1:0] add_unlanded;

  if (Spm) begin : g_no_dma
    assign job_ready = 1'b0;
    assign dma_release_valid = 1'b0;
    assign dma_release_slot = '0;
    assign flit_valid[3] = 1'b0;
    assign flits[3] = '0;
    assign read_err_valid = 1'b0;
    assign read_err_report = '0;
    assign dram_flit_ready = 1'b0;
    assign add_lookup = 1'b0;
    assign add_addr = '0;
    assign add_bank_valid = 1'b0;
    assign add_bank = '0;
    assign add_bank_req = '0;
    assign write_err_valid = 1'b0;
    assign write_err_report = '0;
    assign direct_lookup = 1'b0;
    assign direct_addr = '0;
    assign direct_bank_valid = 1'b0;
    assign direct_bank = '0;
    assign direct_bank_req = '0;
    assign direct_err_valid = 1'b0;
    assign direct_err_report = '0;
    assign direct_unlanded = '0;
    assign add_unlanded = '0;

    assign dma.ar_valid = 1'b0;
    assign dma.ar_addr = '0;
    assign dma.ar_len = '0;
    assign dma.ar_tag = '0;
    assign dma.aw_valid = 1'b0;
    assign dma.aw_addr = '0;
    assign dma.aw_len = '0;
    assign dma.aw_tag = '0;
    assign dma.w_valid = 1'b0;
    assign dma.w_data = '0;
    assign dma.w_strb = '0;
    assign dma.w_last = 1'b0;

    logic unused_dma;
    assign unused_dma = ^{job_valid, job, flit_ready[3], dram_flit_valid, dma_release_ready, read_err_ready,
        write_err_ready, add_bank_ready, direct_bank_ready, direct_rsp_valid, direct_err_ready, dma.ar_ready,
        dma.r_valid, dma.r_data, dma.r_tag, dma.r_error, dma.aw_ready, dma.w_ready, dma.b_valid, dma.b_tag,
        dma.b_error, lookup_grant[4:3]};
  end else begin : g_dma
    scn_ni_out_dma_read #(
        .WriteTag((ReqTagW'(1) << DmaBit) | (ReqTagW'(1) << DirectBit)),
        .AddTag  (ReqTagW'(1) << DmaBit)
    ) u_dma_read (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .tile_id_i             (tile_id_i),
        .job_valid_i           (job_valid),
        .job_ready_o           (job_ready),
        .job_i                 (job),
        .ar_valid_o            (dma.ar_valid),
        .ar_ready_i            (dma.ar_ready),
        .ar_addr_o             (dma.ar_addr),
        .ar_len_o              (dma.ar_len),
        .ar_tag_o              (dma.ar_tag),
        .r_valid_i             (dma.r_valid),
        .r_data_i              (dma.r_data),
        .r_tag_i               (dma.r_tag),
        .r_error_i             (dma.r_error),
        .flit_valid_o          (flit_valid[3]),
        .flit_ready_i          (flit_ready[3]),
        .flit_o                (flits[3]),
        .release_valid_o       (dma_release_valid),
        .release_slot_o        (dma_release_slot),
        .release_ready_i       (dma_release_ready),
        .err_valid_o           (read_err_valid),
        .err_ready_i           (read_err_ready),
        .err_report_o          (read_err_report),
        .direct_lookup_o       (direct_lookup),
        .direct_lookup_addr_o  (direct_addr),
        .direct_lookup_grant_i (lookup_grant[4]),
        .direct_lookup_result_i(lookup.result),
        .direct_lookup_epoch_i (lookup.epoch),
        .direct_unlanded_o     (direct_unlanded),
        .direct_bank_valid_o   (direct_bank_valid),
        .direct_bank_ready_i   (direct_bank_ready),
        .direct_bank_o         (direct_bank),
        .direct_bank_req_o     (direct_bank_req),
        .direct_rsp_valid_i    (direct_rsp_valid),
        .direct_rsp_tag_i      (bank_rsp.rsp.rtag[DmaTagW-1:0]),
        .direct_rsp_resp_i     (bank_rsp.rsp.resp),
        .direct_err_valid_o    (direct_err_valid),
        .direct_err_ready_i    (direct_err_ready),
        .direct_err_report_o   (direct_err_report)
    );

    scn_ni_out_dma_write #(
        .AddTag(ReqTagW'(1) << DmaBit)
    ) u_dma_write (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .tile_id_i      (tile_id_i),
        .flit_valid_i   (dram_flit_valid),
        .flit_ready_o   (dram_flit_ready),
        .flit_i         (flits[0]),
        .aw_valid_o     (dma.aw_valid),
        .aw_ready_i     (dma.aw_ready),
        .aw_addr_o      (dma.aw_addr),
        .aw_len_o       (dma.aw_len),
        .aw_tag_o       (dma.aw_tag),
        .w_valid_o      (dma.w_valid),
        .w_ready_i      (dma.w_ready),
        .w_data_o       (dma.w_data),
        .w_strb_o       (dma.w_strb),
        .w_last_o       (dma.w_last),
        .b_valid_i      (dma.b_valid),
        .b_tag_i        (dma.b_tag),
        .b_error_i      (dma.b_error),
        .lookup_o       (add_lookup),
        .lookup_addr_o  (add_addr),
        .lookup_grant_i (lookup_grant[3]),
        .lookup_result_i(lookup.result),
        .lookup_epoch_i (lookup.epoch),
        .unlanded_o     (add_unlanded),
        .bank_valid_o   (add_bank_valid),
        .bank_ready_i   (add_bank_ready),
        .bank_o         (add_bank),
        .bank_req_o     (add_bank_req),
        .err_valid_o    (write_err_valid),
        .err_ready_i    (write_err_ready),
        .err_report_o   (write_err_report)
    );
  end

  // SHARED PORTS
  scn_ni_out_arbiter #(
      .Spm      (Spm),
      .NotifyBit(NotifyBit),
      .DmaBit   (DmaBit),
      .DirectBit(DirectBit)
  ) u_arbiter (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .xfer_available_i      (xfer_available),
      .notify_ready_i        (notify_ready),
      .remote_ready_i        (remote_ready),
      .xfer_available_o      (command.xfer_available),
      .notify_ready_o        (command.notify_ready),
      .remote_ready_o        (remote.req_ready),
      .check_lookup_i        (check_lookup),
      .check_addr_i          (check_addr),
      .sched_lookup_i        (sched_lookup),
      .sched_addr_i          (sched_addr),
      .notify_lookup_i       (notify_lookup),
      .notify_addr_i         (notify_addr),
      .notify_line_i         (notify_line_lookup),
      .add_lookup_i          (add_lookup),
      .add_addr_i            (add_addr),
      .direct_lookup_i       (direct_lookup),
      .direct_addr_i         (direct_addr),
      .lookup_grant_o        (lookup_grant),
      .lookup_addr_o         (lookup.addr),
      .lookup_counter_drain_o(lookup.counter_drain),
      .table_unlanded_i      (table_unlanded),
      .source_unlanded_i     (source_unlanded),
      .notify_unlanded_i     (notify_unlanded),
      .direct_unlanded_i     (direct_unlanded),
      .add_unlanded_i        (add_unlanded),
      .lookup_unlanded_o     (lookup.unlanded),
      .source_bank_valid_i   (source_bank_valid),
      .source_bank_ready_o   (source_bank_ready),
      .source_bank_i         (source_bank),
      .source_bank_req_i     (source_bank_req),
      .notify_bank_valid_i   (notify_bank_valid),
      .notify_bank_ready_o   (notify_bank_ready),
      .notify_bank_i         (notify_bank),
      .notify_bank_req_i     (notify_bank_req),
      .add_bank_valid_i      (add_bank_valid),
      .add_bank_ready_o      (add_bank_ready),
      .add_bank_i            (add_bank),
      .add_bank_req_i        (add_bank_req),
      .direct_bank_valid_i   (direct_bank_valid),
      .direct_bank_ready_o   (direct_bank_ready),
      .direct_bank_i         (direct_bank),
      .direct_bank_req_i     (direct_bank_req),
      .bank_valid_o          (bank_req.valid),
      .bank_ready_i          (bank_req.ready),
      .bank_o                (bank_req.bank),
      .bank_req_o            (bank_req.req),
      .bank_rsp_valid_i      (bank_rsp.valid),
      .bank_rsp_tag_i        (bank_rsp.rsp.rtag),
      .bank_rsp_resp_i       (bank_rsp.rsp.resp),
      .bank_rsp_ready_o      (bank_rsp.ready),
      .source_row_valid_o    (source_row_valid),
      .notify_row_valid_o    (notify_row_valid),
      .direct_rsp_valid_o    (direct_rsp_valid),
      .row_poison_o          (row_poison_in),
      .flit_valid_i          (flit_valid),
      .flit_ready_o          (flit_ready),
      .flits_i               (flits),
      .dram_flit_valid_o     (dram_flit_valid),
      .dram_flit_ready_i     (dram_flit_ready),
      .out_valid_o           (request_out.valid),
      .out_ready_i           (request_out.ready),
      .out_flit_o            (request_out.flit),
      .stale_valid_i         (stale_valid),
      .stale_report_i        (stale_report),
      .core_err_valid_i      (core_err_valid),
      .core_err_ready_o      (core_err_ready),
      .core_err_report_i     (core_err_report),
      .table_err_valid_i     (table_err_valid),
      .table_err_ready_o     (table_err_ready),
      .table_err_report_i    (table_err_report),
      .notify_err_valid_i    (notify_err_valid),
      .notify_err_ready_o    (notify_err_ready),
      .notify_err_report_i   (notify_err_report),
      .read_err_valid_i      (read_err_valid),
      .read_err_ready_o      (read_err_ready),
      .read_err_report_i     (read_err_report),
      .write_err_valid_i     (write_err_valid),
      .write_err_ready_o     (write_err_ready),
      .write_err_report_i    (write_err_report),
      .direct_err_valid_i    (direct_err_valid),
      .direct_err_ready_o    (direct_err_ready),
      .direct_err_report_i   (direct_err_report),
      .err_valid_o           (err.valid),
      .err_report_o          (err.report)
  );

endmodule
