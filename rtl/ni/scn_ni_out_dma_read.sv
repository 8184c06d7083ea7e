// DRAM-source transfers of the cache build: read bursts into a stream buffer, then WRITE packets or own-bank writes.
module scn_ni_out_dma_read
  import scn_pkg::*;
#(
    parameter logic [ReqTagW-1:0] WriteTag = '0,  // rtag of the direct row writes
    parameter logic [ReqTagW-1:0] AddTag   = '0   // rtag of the direct counter adds
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // JOBS FROM THE SCHEDULER
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  dma_job_t job_i,

    // READ BURSTS
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [  PaddrW-1:0] ar_addr_o,
    output logic [ AxiLenW-1:0] ar_len_o,
    output logic [ DmaTagW-1:0] ar_tag_o,
    input  logic                r_valid_i,
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [ DmaTagW-1:0] r_tag_i,
    input  logic                r_error_i,

    // FLITS
    output logic  flit_valid_o,
    input  logic  flit_ready_i,
    output flit_t flit_o,

    // FINISHED TRANSFERS
    output logic                 release_valid_o,
    output logic [XferSlotW-1:0] release_slot_o,
    input  logic                 release_ready_i,

    // FAILED BURSTS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o,

    // DIRECT PATH TO THE OWN BANKS
    output logic                      direct_lookup_o,
    output logic        [ PaddrW-1:0] direct_lookup_addr_o,
    input  logic                      direct_lookup_grant_i,
    input  region_hit_t               direct_lookup_result_i,
    input  logic                      direct_lookup_epoch_i,
    output logic        [        1:0] direct_unlanded_o,
    output logic                      direct_bank_valid_o,
    input  logic                      direct_bank_ready_i,
    output logic        [  BankW-1:0] direct_bank_o,
    output bank_req_t                 direct_bank_req_o,
    input  logic                      direct_rsp_valid_i,
    input  logic        [DmaTagW-1:0] direct_rsp_tag_i,
    input  bank_resp_e                direct_rsp_resp_i,
    output logic                      direct_err_valid_o,
    input  logic                      direct_err_ready_i,
    output err_report_t               direct_err_report_o
);


  localparam int unsigned BurstRows = 16;  // 512 bytes
  localparam int unsigned BurstCountW = $clog2(BurstRows) + 1;
  localparam int unsigned StreamW = $clog2(NumDmaBursts * BurstRows);
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;

  // READ BURSTS
  logic                          direct_start;
  logic        [    DmaTagW-1:0] direct_start_tag;
  logic        [   RowAddrW-1:0] direct_start_row;
  logic        [BurstCountW-1:0] direct_start_rows;
  logic        [ RowOffsetW-1:0] direct_start_first_lane;
  logic        [ RowOffsetW-1:0] direct_start_last_lane;
  logic        [     PaddrW-1:0] direct_start_delta;
  logic        [    DomainW-1:0] direct_start_owner;
  logic        [     PaddrW-1:0] direct_start_ack;
  logic                          direct_beat;
  logic                          direct_read;
  logic        [    StreamW-1:0] direct_row;
  logic                          direct_grant;
  logic        [       RowW-1:0] stream_data;
  logic                          direct_poison;
  logic                          direct_free;
  logic        [    DmaTagW-1:0] direct_free_tag;
  logic                          head_valid;
  noc_header_t                   head_header;
  logic        [ RowOffsetW-1:0] head_source_lane;
  logic                          head_pop;
  logic                          row_valid;
  logic                          row_poison;
  logic        [       RowW-1:0] row_data;
  logic                          row_pop;

  scn_ni_out_dma_burst #(
      .BurstRows(BurstRows)
  ) u_burst (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .tile_id_i                (tile_id_i),
      .job_valid_i              (job_valid_i),
      .job_ready_o              (job_ready_o),
      .job_i                    (job_i),
      .ar_valid_o               (ar_valid_o),
      .ar_ready_i               (ar_ready_i),
      .ar_addr_o                (ar_addr_o),
      .ar_len_o                 (ar_len_o),
      .ar_tag_o                 (ar_tag_o),
      .r_valid_i                (r_valid_i),
      .r_data_i                 (r_data_i),
      .r_tag_i                  (r_tag_i),
      .r_error_i                (r_error_i),
      .release_valid_o          (release_valid_o),
      .release_slot_o           (release_slot_o),
      .release_ready_i          (release_ready_i),
      .err_valid_o              (err_valid_o),
      .err_ready_i              (err_ready_i),
      .err_report_o             (err_report_o),
      .direct_start_o           (direct_start),
      .direct_start_tag_o       (direct_start_tag),
      .direct_start_row_o       (direct_start_row),
      .direct_start_rows_o      (direct_start_rows),
      .direct_start_first_lane_o(direct_start_first_lane),
      .direct_start_last_lane_o (direct_start_last_lane),
      .direct_start_delta_o     (direct_start_delta),
      .direct_start_owner_o     (direct_start_owner),
      .direct_start_ack_o       (direct_start_ack),
      .direct_beat_o            (direct_beat),
      .direct_read_i            (direct_read),
      .direct_row_i             (direct_row),
      .direct_grant_o           (direct_grant),
      .stream_data_o            (stream_data),
      .direct_poison_o          (direct_poison),
      .direct_free_i            (direct_free),
      .direct_free_tag_i        (direct_free_tag),
      .head_valid_o             (head_valid),
      .head_header_o            (head_header),
      .head_source_lane_o       (head_source_lane),
      .head_pop_i               (head_pop),
      .row_valid_o              (row_valid),
      .row_poison_o             (row_poison),
      .row_data_o               (row_data),
      .row_pop_i                (row_pop)
  );

  // DIRECT PATH
  scn_ni_out_dma_direct #(
      .BurstRows(BurstRows),
      .WriteTag (WriteTag),
      .AddTag   (AddTag)
  ) u_direct (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .start_i           (direct_start),
      .start_tag_i       (direct_start_tag),
      .start_row_i       (direct_start_row),
      .start_rows_i      (direct_start_rows),
      .start_first_lane_i(direct_start_first_lane),
      .start_last_lane_i (direct_start_last_lane),
      .start_delta_i     (direct_start_delta),
      .start_owner_i     (direct_start_owner),
      .start_ack_i       (direct_start_ack),
      .r_valid_i         (direct_beat),
      .r_tag_i           (r_tag_i),
      .r_error_i         (r_error_i),
      .read_o            (direct_read),
      .read_row_o        (direct_row),
      .read_grant_i      (direct_grant),
      .read_data_i       (stream_data),
      .read_poison_i     (direct_poison),
      .free_o            (direct_free),
      .free_tag_o        (direct_free_tag),
      .lookup_o          (direct_lookup_o),
      .lookup_addr_o     (direct_lookup_addr_o),
      .lookup_grant_i    (direct_lookup_grant_i),
      .lookup_result_i   (direct_lookup_result_i),
      .lookup_epoch_i    (direct_lookup_epoch_i),
      .unlanded_o        (direct_unlanded_o),
      .bank_valid_o      (direct_bank_valid_o),
      .bank_ready_i      (direct_bank_ready_i),
      .bank_o            (direct_bank_o),
      .bank_req_o        (direct_bank_req_o),
      .rsp_valid_i       (direct_rsp_valid_i),
      .rsp_tag_i         (direct_rsp_tag_i),
      .rsp_resp_i        (direct_rsp_resp_i),
      .err_valid_o       (direct_err_valid_o),
      .err_ready_i       (direct_err_ready_i),
      .err_report_o      (direct_err_report_o)
  );

  // PACKETS
  scn_ni_out_packetizer u_packetizer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid),
      .head_header_i     (head_header),
      .head_local_i      (1'b1),
      .head_source_lane_i(head_source_lane),
      .head_pop_o        (head_pop),
      .row_valid_i       (row_valid),
      .row_poison_i      (row_poison),
      .row_data_i        (row_data),
      .row_pop_o         (row_pop),
      .flit_valid_o      (flit_valid_o),
      .flit_ready_i      (flit_ready_i),
      .flit_o            (flit_o)
  );

endmodule
