// Memory side of the miss unit with the per-slice arrays as packed flat ports, a layout top.
module scn_miss_memory_pnr
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // SLICES, READS
    input  logic [NumBanks-1:0]               ar_valid_i,
    output logic [NumBanks-1:0]               ar_ready_o,
    input  logic [NumBanks-1:0][MshrSelW-1:0] ar_mshr_i,
    input  logic [NumBanks-1:0][  PaddrW-1:0] ar_addr_i,
    input  logic [NumBanks-1:0]               ar_line_i,
    output logic [NumBanks-1:0]               r_valid_o,

    // SLICES, WRITES
    input  logic [NumBanks-1:0]                                aw_valid_i,
    output logic [NumBanks-1:0]                                aw_ready_o,
    input  logic [NumBanks-1:0]                                aw_store_i,
    input  logic [NumBanks-1:0]                                aw_line_i,
    input  logic [NumBanks-1:0][     PaddrW-1:0]               aw_addr_i,
    input  logic [NumBanks-1:0][RowsPerLine-1:0][    RowW-1:0] wb_row_i,
    input  logic [NumBanks-1:0][RowsPerLine-1:0][RowBytes-1:0] wb_strb_i,
    input  logic [NumBanks-1:0][RowsPerLine-1:0][    RowW-1:0] store_data_i,
    input  logic [NumBanks-1:0][RowsPerLine-1:0][RowBytes-1:0] store_strb_i,
    output logic [NumBanks-1:0]                                b_valid_o,

    // SLICES, ERRORS
    input logic [NumBanks-1:0]             read_error_i,
    input logic [NumBanks-1:0][PaddrW-1:0] read_error_addr_i,
    input logic [NumBanks-1:0]             write_error_i,
    input logic [NumBanks-1:0][PaddrW-1:0] write_error_addr_i,

    // AXI MASTER
    output logic                miss_ar_valid_o,
    input  logic                miss_ar_ready_i,
    output logic [   MshrW-1:0] miss_ar_id_o,
    output logic [  PaddrW-1:0] miss_ar_addr_o,
    output logic [ AxiLenW-1:0] miss_ar_len_o,
    output logic                miss_ar_cached_o,
    output logic                miss_aw_valid_o,
    input  logic                miss_aw_ready_i,
    output logic [   MshrW-1:0] miss_aw_id_o,
    output logic [  PaddrW-1:0] miss_aw_addr_o,
    output logic [ AxiLenW-1:0] miss_aw_len_o,
    output logic                miss_aw_cached_o,
    output logic                miss_w_valid_o,
    input  logic                miss_w_ready_i,
    output logic [AxiDataW-1:0] miss_w_data_o,
    output logic [AxiStrbW-1:0] miss_w_strb_o,
    output logic                miss_w_last_o,
    input  logic                miss_r_valid_i,
    input  logic [   BankW-1:0] miss_r_bank_i,
    input  logic                miss_b_valid_i,
    input  logic [   BankW-1:0] miss_b_bank_i,

    // ERROR LOG
    output logic        read_err_valid_o,
    output err_report_t read_err_report_o,
    output logic        write_err_valid_o,
    output err_report_t write_err_report_o
);

  logic                ar_valid        [NumBanks];
  logic                ar_ready        [NumBanks];
  logic [MshrSelW-1:0] ar_mshr         [NumBanks];
  logic [  PaddrW-1:0] ar_addr         [NumBanks];
  logic                ar_line         [NumBanks];
  logic                r_valid         [NumBanks];
  logic                aw_valid        [NumBanks];
  logic                aw_ready        [NumBanks];
  logic                aw_store        [NumBanks];
  logic                aw_line         [NumBanks];
  logic [  PaddrW-1:0] aw_addr         [NumBanks];
  logic [    RowW-1:0] wb_row          [NumBanks] [RowsPerLine];
  logic [RowBytes-1:0] wb_strb         [NumBanks] [RowsPerLine];
  logic [    RowW-1:0] store_data      [NumBanks] [RowsPerLine];
  logic [RowBytes-1:0] store_strb      [NumBanks] [RowsPerLine];
  logic                b_valid         [NumBanks];
  logic [  PaddrW-1:0] read_error_addr [NumBanks];
  logic [  PaddrW-1:0] write_error_addr[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_slice
    assign ar_valid[b]         = ar_valid_i[b];
    assign ar_ready_o[b]       = ar_ready[b];
    assign ar_mshr[b]          = ar_mshr_i[b];
    assign ar_addr[b]          = ar_addr_i[b];
    assign ar_line[b]          = ar_line_i[b];
    assign r_valid_o[b]        = r_valid[b];
    assign aw_valid[b]         = aw_valid_i[b];
    assign aw_ready_o[b]       = aw_ready[b];
    assign aw_store[b]         = aw_store_i[b];
    assign aw_line[b]          = aw_line_i[b];
    assign aw_addr[b]          = aw_addr_i[b];
    assign b_valid_o[b]        = b_valid[b];
    assign read_error_addr[b]  = read_error_addr_i[b];
    assign write_error_addr[b] = write_error_addr_i[b];

    for (genvar row = 0; row < RowsPerLine; row++) begin : g_row
      assign wb_row[b][row]     = wb_row_i[b][row];
      assign wb_strb[b][row]    = wb_strb_i[b][row];
      assign store_data[b][row] = store_data_i[b][row];
      assign store_strb[b][row] = store_strb_i[b][row];
    end
  end

  scn_miss_memory u_memory (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .ar_valid_i        (ar_valid),
      .ar_ready_o        (ar_ready),
      .ar_mshr_i         (ar_mshr),
      .ar_addr_i         (ar_addr),
      .ar_line_i         (ar_line),
      .r_valid_o         (r_valid),
      .aw_valid_i        (aw_valid),
      .aw_ready_o        (aw_ready),
      .aw_store_i        (aw_store),
      .aw_line_i         (aw_line),
      .aw_addr_i         (aw_addr),
      .wb_row_i          (wb_row),
      .wb_strb_i         (wb_strb),
      .store_data_i      (store_data),
      .store_strb_i      (store_strb),
      .b_valid_o         (b_valid),
      .read_error_i      (read_error_i),
      .read_error_addr_i (read_error_addr),
      .write_error_i     (write_error_i),
      .write_error_addr_i(write_error_addr),
      .miss_ar_valid_o   (miss_ar_valid_o),
      .miss_ar_ready_i   (miss_ar_ready_i),
      .miss_ar_id_o      (miss_ar_id_o),
      .miss_ar_addr_o    (miss_ar_addr_o),
      .miss_ar_len_o     (miss_ar_len_o),
      .miss_ar_cached_o  (miss_ar_cached_o),
      .miss_aw_valid_o   (miss_aw_valid_o),
      .miss_aw_ready_i   (miss_aw_ready_i),
      .miss_aw_id_o      (miss_aw_id_o),
      .miss_aw_addr_o    (miss_aw_addr_o),
      .miss_aw_len_o     (miss_aw_len_o),
      .miss_aw_cached_o  (miss_aw_cached_o),
      .miss_w_valid_o    (miss_w_valid_o),
      .miss_w_ready_i    (miss_w_ready_i),
      .miss_w_data_o     (miss_w_data_o),
      .miss_w_strb_o     (miss_w_strb_o),
      .miss_w_last_o     (miss_w_last_o),
      .miss_r_valid_i    (miss_r_valid_i),
      .miss_r_bank_i     (miss_r_bank_i),
      .miss_b_valid_i    (miss_b_valid_i),
      .miss_b_bank_i     (miss_b_bank_i),
      .read_err_valid_o  (read_err_valid_o),
      .read_err_report_o (read_err_report_o),
      .write_err_valid_o (write_err_valid_o),
      .write_err_report_o(write_err_report_o)
  );

endmodule
