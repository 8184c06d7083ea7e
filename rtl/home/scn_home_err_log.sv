// Error log of the memory tile: per-class counts, first-error capture, sticky status and the first class.
module scn_home_err_log
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    scn_home_err_if.log reports[HomeErrReporters],

    input  logic      [HomeErrClasses-1:0] status_clear_i,
    input  logic      [HomeErrClasses-1:0] count_clear_i,
    output logic      [HomeErrClasses-1:0] status_o,
    output logic      [        CountW-1:0] count_o       [HomeErrClasses],
    output logic      [        PaddrW-1:0] addr_o        [HomeErrClasses],
    output logic      [         TileW-1:0] tile_o        [HomeErrClasses],
    output logic      [       DomainW-1:0] domain_o      [HomeErrClasses],
    output logic                           first_valid_o,
    output home_err_e                      first_class_o
);

  localparam int unsigned HitsW = $clog2(HomeErrReporters + 1);

  // CLASS DECODE
  logic             [HomeErrReporters-1:0] report_valid;
  home_err_report_t                        report         [HomeErrReporters];
  logic             [HomeErrReporters-1:0] report_known;
  logic             [HomeErrReporters-1:0] class_hit      [  HomeErrClasses];
  logic             [  HomeErrClasses-1:0] status_cleared;

  for (genvar reporter = 0; reporter < HomeErrReporters; reporter++) begin : g_reporter
    assign report_valid[reporter] = reports[reporter].valid;
    assign report[reporter] = reports[reporter].report;
    assign report_known[reporter] = report_valid[reporter]
        && (32'(report[reporter].cls) < HomeErrClasses);
  end

  always_comb begin
    for (int unsigned cls = 0; cls < HomeErrClasses; cls++) begin
      for (int unsigned reporter = 0; reporter < HomeErrReporters; reporter++) begin
        class_hit[cls][reporter] = report_valid[reporter]
            && (report[reporter].cls == home_err_e'(cls));
      end
    end
  end

  assign status_cleared = status_o & ~status_clear_i;

  // PER CLASS
  for (genvar cls = 0; cls < HomeErrClasses; cls++) begin : g_class
    logic [           HitsW-1:0] hits;
    logic [            CountW:0] count_sum;
    logic                        capture;
    logic [HomeErrReporters-1:0] first;  // lowest reporter of the class, one-hot
    logic [          PaddrW-1:0] first_addr;
    logic [           TileW-1:0] first_tile;
    logic [         DomainW-1:0] first_domain;

    assign hits  = HitsW'($countones(class_hit[cls]));
    assign first = class_hit[cls] & (~class_hit[cls] + 1'b1);

    always_comb begin
      first_addr   = '0;
      first_tile   = '0;
      first_domain = '0;
      for (int unsigned reporter = 0; reporter < HomeErrReporters; reporter++) begin
        first_addr |= first[reporter] ? report[reporter].addr : '0;
        first_tile |= first[reporter] ? report[reporter].tile : '0;
        first_domain |= first[reporter] ? report[reporter].domain : '0;
      end
    end

    // A clear selects the reports of its own cycle after the add, which keeps it off the adder.
    assign count_sum = {1'b0, count_o[cls]} + (CountW + 1)'(hits);
    assign capture   = (hits != '0) && !status_cleared[cls];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_o[cls] <= '0;
      end else if (count_clear_i[cls] || (hits != '0)) begin
        if (count_clear_i[cls]) begin
          count_o[cls] <= CountW'(hits);
        end else begin
          count_o[cls] <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        status_o[cls] <= 1'b0;
        addr_o[cls]   <= '0;
        tile_o[cls]   <= '0;
        domain_o[cls] <= '0;
      end else begin
        status_o[cls] <= status_cleared[cls] || (hits != '0);
        if (capture) begin
          addr_o[cls]   <= first_addr;
          tile_o[cls]   <= first_tile;
          domain_o[cls] <= first_domain;
        end
      end
    end
  end

  // FIRST CLASS
  // Taken again once every status bit is clear, counting a clear and a new error of the same cycle.
  logic      [HomeErrReporters-1:0] known_first;
  home_err_e                        first_class_next;

  assign known_first = report_known & (~report_known + 1'b1);

  always_comb begin
    first_class_next = HomeErrDirCorrected;
    for (int unsigned reporter = 0; reporter < HomeErrReporters; reporter++) begin
      first_class_next = home_err_e'(first_class_next
          | (known_first[reporter] ? report[reporter].cls : HomeErrDirCorrected));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid_o <= 1'b0;
      first_class_o <= HomeErrDirCorrected;
    end else if (status_cleared == '0) begin
      first_valid_o <= |report_known;
      first_class_o <= first_class_next;
    end
  end

endmodule
