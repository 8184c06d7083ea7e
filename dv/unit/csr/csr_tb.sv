// Register block with a region table behind it and flat error reporters for the cocotb test.
module csr_tb
  import scn_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic        [       ApbAddrW-1:0] paddr,
    input  logic        [       ApbDataW-1:0] pwdata,
    input  logic        [     ApbDataW/8-1:0] pstrb,
    input  logic        [                2:0] pprot,
    output logic        [       ApbDataW-1:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    input  logic        [          TileW-1:0] tile_id_i,
    input  logic                              init_done_i,
    output logic                              reconf_start_o,
    output logic                              reconf_unlock_o,
    output logic        [     RegionIdxW-1:0] reconf_index_o,
    input  logic                              reconf_busy_i,
    input  logic                              reconf_done_i,
    output logic                              maint_start_o,
    output logic                              maint_clean_o,
    output logic                              maint_invalidate_o,
    output logic                              maint_set_way_o,
    output logic        [           WayW-1:0] maint_way_o,
    output logic        [         PaddrW-1:0] maint_addr_o,
    input  logic                              maint_busy_i,
    input  logic                              maint_done_i,
    input  logic        [NumErrReporters-1:0] err_valid,
    input  err_report_t [NumErrReporters-1:0] err_report,
    output logic                              irq_o,
    input  logic                              inc_read_i,
    input  logic        [          TileW-1:0] inc_read_tile_i,
    output logic        [   IncarnationW-1:0] inc_read_data_o,
    input  logic                              inc_follow_read_i,
    input  logic        [          TileW-1:0] inc_follow_tile_i,
    output logic        [   IncarnationW-1:0] inc_follow_data_o,
    input  logic                              inc_core_read_i,
    input  logic        [          TileW-1:0] inc_core_tile_i,
    output logic        [   IncarnationW-1:0] inc_core_data_o,
    output csr_config_t                       config_o,
    output logic                              scrub_enable_o,
    output logic        [ ScrubIntervalW-1:0] scrub_interval_o,
    output logic                              scrub_resume_o,
    input  logic        [       NumBanks-1:0] scrub_parked_i,
    input  logic        [       NumBanks-1:0] scrub_checked_i,
    input  logic        [       NumBanks-1:0] scrub_tag_corrected_i,
    input  logic        [       NumBanks-1:0] scrub_tag_uncorrectable_i,
    input  logic        [       NumBanks-1:0] scrub_data_corrected_i,
    input  logic        [       NumBanks-1:0] scrub_data_uncorrectable_i,
    input  logic        [         PaddrW-1:0] lookup_addr,
    output region_hit_t                       lookup_result,
    input  logic        [                1:0] lookup_unlanded,
    output logic                              lookup_epoch
);

  scn_art_config_if art_config ();
  scn_art_lookup_if core_lookup ();
  scn_art_lookup_if ni_in_lookup ();
  scn_art_lookup_if ni_out_lookup ();
  scn_err_if err_reports[NumErrReporters] ();
  scn_scrub_if scrub[NumBanks] ();

  // Banks of the scrubber driven by the testbench
  assign scrub_enable_o   = scrub[0].enable;
  assign scrub_interval_o = scrub[0].interval;
  assign scrub_resume_o   = scrub[0].resume;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_scrub
    assign scrub[bank].parked             = scrub_parked_i[bank];
    assign scrub[bank].checked            = scrub_checked_i[bank];
    assign scrub[bank].tag_corrected      = scrub_tag_corrected_i[bank];
    assign scrub[bank].tag_uncorrectable  = scrub_tag_uncorrectable_i[bank];
    assign scrub[bank].data_corrected     = scrub_data_corrected_i[bank];
    assign scrub[bank].data_uncorrectable = scrub_data_uncorrectable_i[bank];
  end

  for (genvar reporter = 0; reporter < NumErrReporters; reporter++) begin : g_reporter
    assign err_reports[reporter].valid  = err_valid[reporter];
    assign err_reports[reporter].report = err_report[reporter];
  end

  assign core_lookup.addr       = lookup_addr;
  assign ni_in_lookup.addr      = '0;
  assign ni_out_lookup.addr     = '0;
  assign lookup_result          = core_lookup.result;
  assign core_lookup.unlanded   = lookup_unlanded;
  assign lookup_epoch           = core_lookup.epoch;
  assign ni_in_lookup.unlanded  = '0;
  assign ni_out_lookup.unlanded = '0;

  // As at the top: the later units are absent, so every start is refused.
  scn_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .tile_id_i         (tile_id_i),
      .init_done_i       (init_done_i),
      .art_config        (art_config.csr),
      .reconf_start_o    (reconf_start_o),
      .reconf_abort_o    (),
      .reconf_aborted_i  (1'b0),
      .reconf_unlock_o   (reconf_unlock_o),
      .reconf_index_o    (reconf_index_o),
      .reconf_busy_i     (reconf_busy_i),
      .reconf_done_i     (reconf_done_i),
      .reconf_refused_i  (reconf_start_o),
      .maint_start_o     (maint_start_o),
      .maint_clean_o     (maint_clean_o),
      .maint_invalidate_o(maint_invalidate_o),
      .maint_set_way_o   (maint_set_way_o),
      .maint_way_o       (maint_way_o),
      .maint_addr_o      (maint_addr_o),
      .maint_busy_i      (maint_busy_i),
      .maint_done_i      (maint_done_i),
      .maint_refused_i   (maint_start_o),
      .scrub             (scrub),
      .err_reports       (err_reports),
      .irq_o             (irq_o),
      .inc_read_i        (inc_read_i),
      .inc_read_tile_i   (inc_read_tile_i),
      .inc_read_data_o   (inc_read_data_o),
      .inc_follow_read_i (inc_follow_read_i),
      .inc_follow_tile_i (inc_follow_tile_i),
      .inc_follow_data_o (inc_follow_data_o),
      .inc_core_read_i   (inc_core_read_i),
      .inc_core_tile_i   (inc_core_tile_i),
      .inc_core_data_o   (inc_core_data_o),
      .config_o          (config_o)
  );

  scn_art u_art (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .core_lookup  (core_lookup.table_port),
      .ni_in_lookup (ni_in_lookup.table_port),
      .ni_out_lookup(ni_out_lookup.table_port),
      .art_config   (art_config.table_port)
  );

endmodule
