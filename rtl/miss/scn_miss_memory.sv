// Memory side of the miss unit: address arbiters over the slices, write data in address order, error reports.
module scn_miss_memory
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // SLICES, READS
    input  logic                ar_valid_i[NumBanks],
    output logic                ar_ready_o[NumBanks],
    input  logic [MshrSelW-1:0] ar_mshr_i [NumBanks],
    input  logic [  PaddrW-1:0] ar_addr_i [NumBanks],
    input  logic                ar_line_i [NumBanks],
    output logic                r_valid_o [NumBanks],

    // SLICES, WRITES
    input  logic                aw_valid_i  [NumBanks],
    output logic                aw_ready_o  [NumBanks],
    input  logic                aw_store_i  [NumBanks],
    input  logic                aw_line_i   [NumBanks],
    input  logic [  PaddrW-1:0] aw_addr_i   [NumBanks],
    input  logic [    RowW-1:0] wb_row_i    [NumBanks][RowsPerLine],
    input  logic [RowBytes-1:0] wb_strb_i   [NumBanks][RowsPerLine],
    input  logic [    RowW-1:0] store_data_i[NumBanks][RowsPerLine],
    input  logic [RowBytes-1:0] store_strb_i[NumBanks][RowsPerLine],
    output logic                b_valid_o   [NumBanks],

    // SLICES, ERRORS
    input logic [NumBanks-1:0] read_error_i,
    input logic [  PaddrW-1:0] read_error_addr_i [NumBanks],
    input logic [NumBanks-1:0] write_error_i,
    input logic [  PaddrW-1:0] write_error_addr_i[NumBanks],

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

  localparam int unsigned WriteOrderDepth = NumMshrs;
  localparam int unsigned WriteOrderPtrW = $clog2(WriteOrderDepth);
  localparam int unsigned WriteOrderCountW = $clog2(WriteOrderDepth + 1);
  localparam int unsigned StoreIdBase = NumBanks;  // write IDs: 0-7 write-back lines, 8-15 stores

  // RESPONSE DECODE
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_response
    assign r_valid_o[bank] = miss_r_valid_i && (miss_r_bank_i == BankW'(bank));
    assign b_valid_o[bank] = miss_b_valid_i && (miss_b_bank_i == BankW'(bank));
  end

  // READ ADDRESS ARBITER
  logic [NumBanks-1:0] ar_request;
  logic                ar_grant_valid;
  logic [   BankW-1:0] ar_grant;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      ar_request[bank] = ar_valid_i[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(NumBanks)
  ) u_ar_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ar_request),
      .take_i   (miss_ar_ready_i),
      .valid_o  (ar_grant_valid),
      .index_o  (ar_grant)
  );

  assign miss_ar_valid_o = ar_grant_valid;
  assign miss_ar_id_o = {ar_grant, ar_mshr_i[ar_grant]};
  assign miss_ar_addr_o = ar_addr_i[ar_grant];
  assign miss_ar_len_o = ar_line_i[ar_grant] ? AxiLenW'(RowsPerLine - 1) : '0;
  assign miss_ar_cached_o = ar_line_i[ar_grant];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_ar_ready
    assign ar_ready_o[bank] = miss_ar_ready_i && ar_grant_valid && (ar_grant == BankW'(bank));
  end

  // WRITE ADDRESS ARBITER
  logic [NumBanks-1:0] aw_request;
  logic                aw_grant_valid;
  logic [   BankW-1:0] aw_grant;
  logic                aw_take;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      aw_request[bank] = aw_valid_i[bank];
    end
  end

  scn_miss_arbiter #(
      .Width(NumBanks)
  ) u_aw_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(aw_request),
      .take_i   (aw_take),
      .valid_o  (aw_grant_valid),
      .index_o  (aw_grant)
  );

  assign aw_take = miss_aw_valid_o && miss_aw_ready_i;
  assign miss_aw_valid_o = aw_grant_valid;
  assign miss_aw_id_o = aw_store_i[aw_grant] ? MshrW'(StoreIdBase + aw_grant) : MshrW'(aw_grant);
  assign miss_aw_addr_o = aw_addr_i[aw_grant];
  assign miss_aw_len_o = aw_line_i[aw_grant] ? AxiLenW'(RowsPerLine - 1) : '0;
  assign miss_aw_cached_o = aw_line_i[aw_grant];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_aw_ready
    assign aw_ready_o[bank] = aw_take && (aw_grant == BankW'(bank));
  end

  // WRITE DATA
  // Writes leave in the order their addresses were taken; a line has two beats, a store one.
  logic [           BankW-1:0] worder_bank_q  [WriteOrderDepth];
  logic                        worder_store_q [WriteOrderDepth];
  logic                        worder_line_q  [WriteOrderDepth];
  logic [  WriteOrderPtrW-1:0] worder_head_q;
  logic [  WriteOrderPtrW-1:0] worder_tail_q;
  logic [WriteOrderCountW-1:0] worder_count_q;
  logic                        w_beat_q;
  logic                        w_pop;
  logic [           BankW-1:0] w_bank;
  logic                        w_store;
  logic                        w_line;

  assign w_bank = worder_bank_q[worder_head_q];
  assign w_store = worder_store_q[worder_head_q];
  assign w_line = worder_line_q[worder_head_q];
  assign miss_w_valid_o = (worder_count_q != '0);
  assign miss_w_data_o = w_store ? store_data_i[w_bank][w_beat_q] : wb_row_i[w_bank][w_beat_q];
  assign miss_w_strb_o = w_store ? store_strb_i[w_bank][w_beat_q] : wb_strb_i[w_bank][w_beat_q];
  assign miss_w_last_o = !w_line || w_beat_q;
  assign w_pop = miss_w_valid_o && miss_w_ready_i && miss_w_last_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      worder_head_q  <= '0;
      worder_tail_q  <= '0;
      worder_count_q <= '0;
      w_beat_q       <= 1'b0;
    end else begin
      worder_tail_q  <= worder_tail_q + WriteOrderPtrW'(aw_take);
      worder_head_q  <= worder_head_q + WriteOrderPtrW'(w_pop);
      worder_count_q <= worder_count_q + WriteOrderCountW'(aw_take) - WriteOrderCountW'(w_pop);
      if (miss_w_valid_o && miss_w_ready_i) begin
        w_beat_q <= !miss_w_last_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      worder_bank_q[worder_tail_q]  <= aw_grant;
      worder_store_q[worder_tail_q] <= aw_store_i[aw_grant];
      worder_line_q[worder_tail_q]  <= aw_line_i[aw_grant];
    end
  end

  // ERROR REPORT
  // At most one read and one write response end per cycle, and each kind has its own reporter, so a
  // bank whose refill and write-back fail together loses neither report.
  logic              read_report_valid_q;
  logic [PaddrW-1:0] read_report_addr_q;
  logic              write_report_valid_q;
  logic [PaddrW-1:0] write_report_addr_q;
  logic [PaddrW-1:0] read_report_addr;
  logic [PaddrW-1:0] write_report_addr;

  always_comb begin
    read_report_addr  = '0;
    write_report_addr = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_report_addr |= {PaddrW{read_error_i[bank]}} & read_error_addr_i[bank];
      write_report_addr |= {PaddrW{write_error_i[bank]}} & write_error_addr_i[bank];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_report_valid_q  <= 1'b0;
      write_report_valid_q <= 1'b0;
    end else begin
      read_report_valid_q  <= |read_error_i;
      write_report_valid_q <= |write_error_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_report_addr_q  <= read_report_addr;
    write_report_addr_q <= write_report_addr;
  end

  assign read_err_valid_o = read_report_valid_q;
  assign read_err_report_o = '{
          cls: ErrLocalAccess,
          addr: read_report_addr_q,
          source: report_source(ReqMiss, tile_id_i, DomainW'(0))
      };

  assign write_err_valid_o = write_report_valid_q;
  assign write_err_report_o = '{
          cls: ErrLocalAccess,
          addr: write_report_addr_q,
          source: report_source(ReqMiss, tile_id_i, DomainW'(0))
      };

endmodule
