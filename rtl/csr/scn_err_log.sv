// Error log: per-class counts, first-error capture, sticky status and the first class.
module scn_err_log
  import scn_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic        [NumErrReporters-1:0] report_valid_i,
    input  err_report_t                       report_i      [NumErrReporters],
    input  logic        [  NumErrClasses-1:0] status_clear_i,
    input  logic        [  NumErrClasses-1:0] count_clear_i,
    output logic        [  NumErrClasses-1:0] status_o,
    output logic        [         CountW-1:0] count_o       [  NumErrClasses],
    output logic        [         PaddrW-1:0] addr_o        [  NumErrClasses],
    output logic        [     ErrSourceW-1:0] source_o      [  NumErrClasses],
    output logic                              first_valid_o,
    output err_class_e                        first_class_o
);

  localparam int unsigned HitsW = $clog2(NumErrReporters + 1);

  // CLASS DECODE
  logic [NumErrReporters-1:0] report_known;
  logic [NumErrReporters-1:0] class_hit    [NumErrClasses];

  always_comb begin
    for (int unsigned reporter = 0; reporter < NumErrReporters; reporter++) begin
      report_known[reporter] = report_valid_i[reporter]
          && (32'(report_i[reporter].cls) < NumErrClasses);
    end
    for (int unsigned cls = 0; cls < NumErrClasses; cls++) begin
      for (int unsigned reporter = 0; reporter < NumErrReporters; reporter++) begin
        class_hit[cls][reporter] = report_valid_i[reporter]
            && (report_i[reporter].cls == err_class_e'(cls));
      end
    end
  end

  // CAPTURE SOURCES
  // Each class captures only from the reporters that raise it, which keeps the capture muxes to a
  // few inputs. A report outside this table is counted but not captured, and the checker flags it.
  function automatic logic [NumErrReporters-1:0] class_sources(err_class_e cls);
    logic [NumErrReporters-1:0] sources;
    sources = '0;
    unique case (cls)
      ErrEccCorrected, ErrEccUncorrected: begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          sources[ErrTagBase+bank]  = 1'b1;
          sources[ErrDataBase+bank] = 1'b1;
        end
      end
      ErrSlotsExhausted: begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          sources[ErrTagBase+bank] = 1'b1;
        end
      end
      ErrLocalAccess: begin
        sources[ErrCore] = 1'b1;
        sources[ErrNiOut] = 1'b1;
        sources[ErrMissRead] = 1'b1;
        sources[ErrMissWrite] = 1'b1;
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          sources[ErrTagBase+bank] = 1'b1;
        end
      end
      ErrStaleReply: begin
        sources[ErrNiIn]  = 1'b1;
        sources[ErrNiOut] = 1'b1;
      end
      ErrRemoteAccess, ErrReplyDropped: begin
        sources[ErrNiIn]  = 1'b1;
        sources[ErrNiOut] = 1'b1;
      end
      ErrPoison, ErrMalformed: sources[ErrNiIn] = 1'b1;
      ErrTimeout, ErrCommandRefused: sources[ErrNiOut] = 1'b1;
      ErrFireOverflow: sources[ErrEvent] = 1'b1;
      default: sources = '0;
    endcase
    return sources;
  endfunction

  // PER CLASS
  logic [  NumErrClasses-1:0] status_cleared;
  logic [NumErrReporters-1:0] class_capture  [NumErrClasses];  // reports this class may capture

  assign status_cleared = status_o & ~status_clear_i;

  for (genvar cls = 0; cls < NumErrClasses; cls++) begin : g_class

    localparam logic [NumErrReporters-1:0] Sources = class_sources(err_class_e'(cls));

    assign class_capture[cls] = class_hit[cls] & Sources;

    logic [          HitsW-1:0] hits;
    logic [         CountW-1:0] count_base;
    logic [           CountW:0] count_sum;
    logic                       capture;
    logic [         PaddrW-1:0] first_addr;
    logic [     ErrSourceW-1:0] first_source;

    // Reporters of one cycle all count; the lowest-numbered source is captured, picked one-hot so
    // that no mux chain runs across the reporters.
    logic [NumErrReporters-1:0] first;

    assign hits  = HitsW'($countones(class_hit[cls]));
    assign first = class_capture[cls] & (~class_capture[cls] + 1'b1);

    always_comb begin
      first_addr   = '0;
      first_source = '0;
      for (int unsigned reporter = 0; reporter < NumErrReporters; reporter++) begin
        first_addr |= first[reporter] ? report_i[reporter].addr : '0;
        first_source |= first[reporter] ? report_i[reporter].source : '0;
      end
    end

    assign count_base = count_clear_i[cls] ? '0 : count_o[cls];
    assign count_sum = {1'b0, count_base} + (CountW + 1)'(hits);
    assign capture = (class_capture[cls] != '0) && !status_cleared[cls];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_o[cls] <= '0;
      end else if (count_clear_i[cls] || (hits != '0)) begin
        count_o[cls] <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        status_o[cls] <= 1'b0;
        addr_o[cls]   <= '0;
        source_o[cls] <= '0;
      end else begin
        status_o[cls] <= status_cleared[cls] || (hits != '0);
        if (capture) begin
          addr_o[cls]   <= first_addr;
          source_o[cls] <= first_source;
        end
      end
    end

  end

  // FIRST CLASS
  // Restarts once every status bit is clear, counting a clear and a new error of the same cycle.
  // ErrEccCorrected is zero, so no report leaves it.
  logic       [NumErrReporters-1:0] known_first;
  err_class_e                       first_class_next;

  assign known_first = report_known & (~report_known + 1'b1);

  always_comb begin
    first_class_next = ErrEccCorrected;
    for (int unsigned reporter = 0; reporter < NumErrReporters; reporter++) begin
      first_class_next = err_class_e'(first_class_next
          | (known_first[reporter] ? report_i[reporter].cls : ErrEccCorrected));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid_o <= 1'b0;
      first_class_o <= ErrEccCorrected;
    end else if (status_cleared == '0) begin
      first_valid_o <= |report_known;
      first_class_o <= first_class_next;
    end
  end

endmodule
