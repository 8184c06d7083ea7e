// Patrol scrubber registers: control, pass progress and the counts of what the scrub checks found.
module scn_scrub_regs
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  logic                control_write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 15:1 of the control word are reserved
    input  logic [ApbDataW-1:0] control_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                corrected_clear_i,
    input  logic                uncorrectable_clear_i,
    output logic [ApbDataW-1:0] control_o,
    output logic [ApbDataW-1:0] progress_o,
    output logic [ApbDataW-1:0] corrected_o,
    output logic [ApbDataW-1:0] uncorrectable_o,

    // BANKS
    scn_scrub_if.control banks[NumBanks]
);

  localparam int unsigned CountW = 16;
  localparam int unsigned RowsW = 16;
  localparam int unsigned IntervalLsb = 16;
  localparam int unsigned FoundW = $clog2(2 * NumBanks + 1);
  localparam int unsigned CheckedW = $clog2(NumBanks + 1);

  // CONTROL
  logic                      enable_q;
  logic [ScrubIntervalW-1:0] interval_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      interval_q <= ScrubIntervalReset;
    end else if (control_write_i) begin
      enable_q   <= control_data_i[0];
      interval_q <= control_data_i[IntervalLsb+:ScrubIntervalW];
    end
  end

  // BANK SIGNALS
  logic [NumBanks-1:0]      parked;
  logic [NumBanks-1:0]      bank_checked;
  logic [NumBanks-1:0][1:0] bank_corrected;  // tag and data reports of one cycle
  logic [NumBanks-1:0][1:0] bank_uncorrectable;
  logic                     resume;
  logic [CheckedW-1:0]      checked;
  logic [  FoundW-1:0]      corrected;
  logic [  FoundW-1:0]      uncorrectable;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign banks[bank].enable = enable_q;
    assign banks[bank].interval = interval_q;
    assign banks[bank].resume = resume;
    assign parked[bank] = banks[bank].parked;
    assign bank_checked[bank] = banks[bank].checked;
    assign bank_corrected[bank] = {banks[bank].tag_corrected, banks[bank].data_corrected};
    assign bank_uncorrectable[bank] = {
      banks[bank].tag_uncorrectable, banks[bank].data_uncorrectable
    };
  end

  always_comb begin
    checked = '0;
    corrected = '0;
    uncorrectable = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      checked += CheckedW'(bank_checked[bank]);
      corrected += FoundW'(bank_corrected[bank][0]) + FoundW'(bank_corrected[bank][1]);
      uncorrectable += FoundW'(bank_uncorrectable[bank][0]) + FoundW'(bank_uncorrectable[bank][1]);
    end
  end

  // PASSES
  // A bank parks after its last row, and every bank starts the next pass together.
  logic [CountW-1:0] passes_q;
  logic [ RowsW-1:0] rows_q;

  assign resume = &parked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      passes_q <= '0;
      rows_q   <= '0;
    end else if (resume) begin
      passes_q <= passes_q + CountW'(passes_q != '1);
      rows_q   <= '0;
    end else begin
      rows_q <= rows_q + RowsW'(checked);
    end
  end

  // COUNTS
  logic [CountW-1:0] corrected_q;
  logic [CountW-1:0] uncorrectable_q;

  function automatic logic [CountW-1:0] saturate(logic [CountW-1:0] count,
                                                 logic [FoundW-1:0] found);
    logic [CountW:0] sum;
    sum = {1'b0, count} + (CountW + 1)'(found);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      corrected_q     <= '0;
      uncorrectable_q <= '0;
    end else begin
      corrected_q     <= saturate(corrected_clear_i ? '0 : corrected_q, corrected);
      uncorrectable_q <= saturate(uncorrectable_clear_i ? '0 : uncorrectable_q, uncorrectable);
    end
  end

  // READ VALUES
  always_comb begin
    control_o                              = '0;
    control_o[0]                           = enable_q;
    control_o[IntervalLsb+:ScrubIntervalW] = interval_q;
    progress_o                             = {passes_q, rows_q};
    corrected_o                            = ApbDataW'(corrected_q);
    uncorrectable_o                        = ApbDataW'(uncorrectable_q);
  end

endmodule
