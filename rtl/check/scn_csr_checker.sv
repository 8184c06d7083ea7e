// Assertions on the register block: APB protocol, reset and init gating, saturating error counts.
module scn_csr_checker
  import scn_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [     ApbAddrW-1:0] paddr,
    input logic [     ApbDataW-1:0] pwdata,
    input logic [   ApbDataW/8-1:0] pstrb,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     init_done_i,
    input logic                     inc_read_i,
    input logic                     inc_apb_issue,
    input logic                     inc_data_read,
    input logic                     inc_data_q,
    input logic [NumErrClasses-1:0] count_clear,
    input logic [       CountW-1:0] err_count       [NumErrClasses],
    input logic [NumErrClasses-1:0] err_status,
    input logic [NumErrClasses-1:0] err_irq_enable_q,
    input logic                     irq_enable_q,
    input logic                     irq_o,

    // Cover points only
    input logic [TileW-1:0] tile_id_i,
    input logic [TileW-1:0] inc_read_tile_i,
    input logic             inc_follow_read_i,
    input logic [TileW-1:0] inc_follow_tile_i,
    input logic             inc_core_read_i,
    input logic [TileW-1:0] inc_core_tile_i
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  // APB PROTOCOL
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel && !penable |=> psel && penable);

  a_hold_until_ready :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      psel && penable && !pready |=> psel && penable);

  a_stable_in_transfer :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!checks_on) pslverr |-> psel && penable && pready);

  // No transfer in reset or before the initialisation walk ends
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni || !init_done_i |-> !pready);

  // INCARNATION TABLE
  a_ni_out_first :
  assert property (@(posedge clk_i) disable iff (!checks_on) inc_read_i |-> !inc_apb_issue);

  a_table_read_waits :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      psel && penable && pready && inc_data_read |-> inc_data_q);

  // ERROR COUNTS
  logic [CountW-1:0] count_q[NumErrClasses];

  always_ff @(posedge clk_i) begin
    count_q <= err_count;
  end

  for (genvar cls = 0; cls < NumErrClasses; cls++) begin : g_class
    a_count_saturates :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        err_count[cls] == '1 && !count_clear[cls] |=> err_count[cls] == '1);

    a_count_grows :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !count_clear[cls] |=> err_count[cls] >= count_q[cls]);
  end

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      irq_o == (irq_enable_q && |(err_status & err_irq_enable_q)));

  // COVER POINTS
  // Table entries read as stamps by NI-out, NI-in and the core port since reset. The own entry is
  // never a stamp, because the own INCARNATION stands for it.
  logic [NumTiles-1:0] stamps_q;
  logic [NumTiles-1:0] stamps_read;
  logic [NumTiles-1:0] own_entry;

  always_comb begin
    stamps_read = '0;
    stamps_read[inc_read_tile_i] = inc_read_i;
    stamps_read[inc_follow_tile_i] = stamps_read[inc_follow_tile_i] || inc_follow_read_i;
    stamps_read[inc_core_tile_i] = stamps_read[inc_core_tile_i] || inc_core_read_i;
    own_entry = '0;
    own_entry[tile_id_i] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamps_q <= '0;
    end else begin
      stamps_q <= stamps_q | (stamps_read & ~own_entry);
    end
  end

  c_all_stamps :
  cover property (@(posedge clk_i) disable iff (!checks_on) (stamps_q | own_entry) == '1);

endmodule

bind scn_csr scn_csr_checker u_csr_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pready           (pready),
    .pslverr          (pslverr),
    .init_done_i      (init_done_i),
    .inc_read_i       (inc_read_i),
    .inc_apb_issue    (inc_apb_issue),
    .inc_data_read    (inc_data_read),
    .inc_data_q       (inc_data_q),
    .count_clear      (count_clear),
    .err_count        (err_count),
    .err_status       (err_status),
    .err_irq_enable_q (err_irq_enable_q),
    .irq_enable_q     (irq_enable_q),
    .irq_o            (irq_o),
    .tile_id_i        (tile_id_i),
    .inc_read_tile_i  (inc_read_tile_i),
    .inc_follow_read_i(inc_follow_read_i),
    .inc_follow_tile_i(inc_follow_tile_i),
    .inc_core_read_i  (inc_core_read_i),
    .inc_core_tile_i  (inc_core_tile_i)
);
