// Two-port RAM wrapper with a bit write mask: flops up to 4096 bits, fakeregfile tiles above.
module scn_ram_1r1w_mask #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned MacroDepth = 64,  // 64 or 128: the register file tile
    parameter bit UseMacro = 1'b0  // register-file tiles whatever the size
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic [        Width-1:0] wmask_i
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned MacroW = 64;

  if (!UseMacro && (Depth * Width <= FlopLimit)) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    // A read of the address written in the same cycle returns the old word.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macros

    // TILING
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroW - 1) / MacroW;
    localparam int unsigned PaddedW = Cols * MacroW;
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [   PaddedW-1:0] wdata_padded;
    logic [   PaddedW-1:0] wmask_padded;
    logic [   PaddedW-1:0] rdata_rows  [Rows];
    logic [   RowSelW-1:0] read_row;
    logic [   RowSelW-1:0] read_row_q;
    logic [   RowSelW-1:0] write_row;
    logic [MacroAddrW-1:0] read_addr;
    logic [MacroAddrW-1:0] write_addr;

    assign wdata_padded = PaddedW'(wdata_i);
    assign wmask_padded = PaddedW'(wmask_i);

    if (Rows > 1) begin : g_row_sel
      assign read_row   = RowSelW'(raddr_i >> MacroAddrW);
      assign write_row  = RowSelW'(waddr_i >> MacroAddrW);
      assign read_addr  = raddr_i[MacroAddrW-1:0];
      assign write_addr = waddr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_addr  = MacroAddrW'(raddr_i);
      assign write_addr = MacroAddrW'(waddr_i);
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (MacroDepth == 128) begin : g_tall
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_i && (read_row == RowSelW'(row))),
              .raddr_in (read_addr),
              .rdata_out(rdata_rows[row][col*MacroW+:MacroW]),
              .wclk     (clk_i),
              .wen_in   (we_i && (write_row == RowSelW'(row))),
              .waddr_in (write_addr),
              .wdata_in (wdata_padded[col*MacroW+:MacroW]),
              .wmask_in (wmask_padded[col*MacroW+:MacroW])
          );
        end else begin : g_short
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_i && (read_row == RowSelW'(row))),
              .raddr_in (read_addr),
              .rdata_out(rdata_rows[row][col*MacroW+:MacroW]),
              .wclk     (clk_i),
              .wen_in   (we_i && (write_row == RowSelW'(row))),
              .waddr_in (write_addr),
              .wdata_in (wdata_padded[col*MacroW+:MacroW]),
              .wmask_in (wmask_padded[col*MacroW+:MacroW])
          );
        end
      end
    end

    assign rdata_o = rdata_rows[read_row_q][Width-1:0];

  end

endmodule
