// Memory tile registers with flat error reporters for cocotb.
module home_csr_tb
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    apb_psel,
    input  logic                                    apb_penable,
    input  logic                                    apb_pwrite,
    input  logic             [        ApbAddrW-1:0] apb_paddr,
    input  logic             [        ApbDataW-1:0] apb_pwdata,
    input  logic             [      ApbDataW/8-1:0] apb_pstrb,
    input  logic             [                 2:0] apb_pprot,
    output logic             [        ApbDataW-1:0] apb_prdata,
    output logic                                    apb_pready,
    output logic                                    apb_pslverr,
    input  logic             [           TileW-1:0] tile_id_i,
    input  logic                                    init_done_i,
    input  logic                                    idle_i,
    input  home_counts_t                            counts_i,
    input  logic             [HomeErrReporters-1:0] err_valid,
    input  home_err_report_t [HomeErrReporters-1:0] err_report,
    output logic                                    irq_o,
    output home_config_t                            config_o
);

  scn_home_err_if err_reports[HomeErrReporters] ();

  for (genvar reporter = 0; reporter < HomeErrReporters; reporter++) begin : g_reporter
    assign err_reports[reporter].valid  = err_valid[reporter];
    assign err_reports[reporter].report = err_report[reporter];
  end

  scn_home_csr u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .tile_id_i  (tile_id_i),
      .init_done_i(init_done_i),
      .idle_i     (idle_i),
      .counts_i   (counts_i),
      .err_reports(err_reports),
      .irq_o      (irq_o),
      .config_o   (config_o)
  );

endmodule
