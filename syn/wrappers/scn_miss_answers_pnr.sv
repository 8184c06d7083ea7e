// Answers of the miss unit with the per-slice arrays as packed flat ports, a layout top.
module scn_miss_answers_pnr
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CLAIMS
    input logic [NumBanks-1:0]               claim_valid_i,
    input logic [NumBanks-1:0]               claim_write_i,
    input logic [NumBanks-1:0]               claim_maint_i,
    input logic [NumBanks-1:0][MshrSelW-1:0] claim_mshr_i,
    input logic [NumBanks-1:0]               claim_row_i,
    input logic [NumBanks-1:0][ ReqTagW-1:0] claim_rtag_i,

    // SLICES
    input  logic [NumBanks-1:0][MshrsPerBank-1:0]                            answerable_i,
    input  logic [NumBanks-1:0][MshrsPerBank-1:0]                            answer_error_i,
    output logic [NumBanks-1:0][MshrsPerBank-1:0]                            loads_pending_o,
    input  logic [NumBanks-1:0][MshrsPerBank-1:0][RowsPerLine-1:0][RowW-1:0] buffer_row_i,
    input  logic [NumBanks-1:0]                                              store_done_i,
    input  logic [NumBanks-1:0]                                              store_error_i,
    input  logic [NumBanks-1:0][     ReqTagW-1:0]                            store_rtag_i,
    output logic [NumBanks-1:0]                                              store_taken_o,

    // CORE PORT
    output logic        valid_o,
    input  logic        ready_i,
    output remote_rsp_t rsp_o
);

  logic [    MshrSelW-1:0] claim_mshr   [NumBanks];
  logic                    claim_row    [NumBanks];
  logic [     ReqTagW-1:0] claim_rtag   [NumBanks];
  logic [MshrsPerBank-1:0] answerable   [NumBanks];
  logic [MshrsPerBank-1:0] answer_error [NumBanks];
  logic [MshrsPerBank-1:0] loads_pending[NumBanks];
  logic [        RowW-1:0] buffer_row   [NumBanks] [MshrsPerBank][RowsPerLine];
  logic                    store_done   [NumBanks];
  logic                    store_error  [NumBanks];
  logic [     ReqTagW-1:0] store_rtag   [NumBanks];
  logic                    store_taken  [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_slice
    assign claim_mshr[b]      = claim_mshr_i[b];
    assign claim_row[b]       = claim_row_i[b];
    assign claim_rtag[b]      = claim_rtag_i[b];
    assign answerable[b]      = answerable_i[b];
    assign answer_error[b]    = answer_error_i[b];
    assign loads_pending_o[b] = loads_pending[b];
    assign store_done[b]      = store_done_i[b];
    assign store_error[b]     = store_error_i[b];
    assign store_rtag[b]      = store_rtag_i[b];
    assign store_taken_o[b]   = store_taken[b];

    for (genvar m = 0; m < MshrsPerBank; m++) begin : g_mshr
      for (genvar row = 0; row < RowsPerLine; row++) begin : g_row
        assign buffer_row[b][m][row] = buffer_row_i[b][m][row];
      end
    end
  end

  scn_miss_answers u_answers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .claim_valid_i  (claim_valid_i),
      .claim_write_i  (claim_write_i),
      .claim_maint_i  (claim_maint_i),
      .claim_mshr_i   (claim_mshr),
      .claim_row_i    (claim_row),
      .claim_rtag_i   (claim_rtag),
      .answerable_i   (answerable),
      .answer_error_i (answer_error),
      .loads_pending_o(loads_pending),
      .buffer_row_i   (buffer_row),
      .store_done_i   (store_done),
      .store_error_i  (store_error),
      .store_rtag_i   (store_rtag),
      .store_taken_o  (store_taken),
      .valid_o        (valid_o),
      .ready_i        (ready_i),
      .rsp_o          (rsp_o)
  );

endmodule
