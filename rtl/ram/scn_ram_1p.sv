// One-port RAM wrapper without write mask: flops up to 4096 bits, fakeram7 tiles above.
module scn_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned WideW = 256;
  localparam int unsigned NarrowW = 32;

  if (Depth * Width <= FlopLimit) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end else if (req_i) begin
        rdata_o <= mem[addr_i];
      end
    end

  end else begin : g_macros

    // TILING
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumWide = Width / WideW;
    localparam int unsigned NarrowBits = Width - NumWide * WideW;
    localparam int unsigned NumNarrow = (NarrowBits + NarrowW - 1) / NarrowW;
    localparam int unsigned PaddedW = NumWide * WideW + NumNarrow * NarrowW;
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [PaddedW-1:0] wdata_padded;
    logic [PaddedW-1:0] rdata_rows[Rows];
    logic [RowSelW-1:0] row_sel;
    logic [RowSelW-1:0] row_sel_q;
    logic [MacroAddrW-1:0] macro_addr;

    assign wdata_padded = PaddedW'(wdata_i);

    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowSelW'(addr_i >> MacroAddrW);
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row_sel = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_enable;

      assign row_enable = req_i && (row_sel == RowSelW'(row));

      for (genvar col = 0; col < NumWide; col++) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk   (clk_i),
            .ce_in (row_enable),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_padded[col*WideW+:WideW]),
            .rd_out(rdata_rows[row][col*WideW+:WideW])
        );
      end

      for (genvar col = 0; col < NumNarrow; col++) begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk   (clk_i),
            .ce_in (row_enable),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata_padded[NumWide*WideW+col*NarrowW+:NarrowW]),
            .rd_out(rdata_rows[row][NumWide*WideW+col*NarrowW+:NarrowW])
        );
      end
    end

    assign rdata_o = rdata_rows[row_sel_q][Width-1:0];

  end

endmodule
