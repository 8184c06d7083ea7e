// Assertions on the memory tile's registers: APB phases, reset state and the rules that refuse writes.
module scn_home_csr_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Counters = 8
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              init_done_i,
    input logic         [   TileW-1:0]       tile_id_i,
    input logic                              psel,
    input logic                              penable,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              irq_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The incarnation has no rule.
    input home_config_t                      config_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              count_write,
    input logic         [         2:0]       count_index,
    input logic         [Counters-1:0][31:0] count_q
);

  // Checks start at the first reset, as state is random before it. The flag's initial value
  // is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  // CLOSED IN RESET AND DURING THE WALK
  always_comb begin
    if (armed_q && (!rst_ni || !init_done_i)) begin
      a_closed :
      assert (!pready && !irq_o)
      else $error("home_csr: APB ready or interrupt before the walk ended");
    end
  end

  a_slverr_in_transfer :
  assert property (pslverr |-> psel && penable && pready)
  else $error("home_csr: PSLVERR outside a transfer");

  // RESET STATE
  logic reset_seen_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
  end

  a_reset_recovery :
  assert property (reset_seen_q |-> config_o.recovery && !config_o.enable
      && (config_o.first_tile == tile_id_i) && (config_o.count_log2 == '0) && (config_o.index == '0))
  else $error("home_csr: registers left reset with wrong values");

  // RULES
  a_recovery_only_by_reset :
  assert property (!reset_seen_q && !$past(config_o.recovery) |-> !config_o.recovery)
  else $error("home_csr: recovery mode entered without a reset");

  a_normal_timeouts :
  assert property (config_o.enable && !config_o.recovery
      |-> (config_o.probe_timeout != '0) && (config_o.unblock_timeout != '0))
  else $error("home_csr: normal mode with a zero timeout");

  a_geometry :
  assert property ((32'(config_o.index) < (32'd1 << config_o.count_log2))
      && (TileW'(config_o.first_tile + TileW'(config_o.index)) == tile_id_i))
  else $error("home_csr: geometry does not name this tile");

  a_geometry_still :
  assert property (config_o.enable && $past(
      config_o.enable
  ) |-> $stable(
      config_o.first_tile
  ) && $stable(
      config_o.count_log2
  ) && $stable(
      config_o.index
  ))
  else $error("home_csr: geometry changed while ENABLE was set");

  for (genvar entry = 0; entry < CachingTiles; entry++) begin : g_table
    a_valid_entry_still :
    assert property ($past(
        config_o.tile_valid[entry]
    ) && !$past(
        config_o.recovery
    ) && !reset_seen_q |-> config_o.tile_valid[entry] && (config_o.tile_number[entry] == $past(
        config_o.tile_number[entry]
    )))
    else $error("home_csr: valid caching-tile entry %0d changed outside recovery mode", entry);

    for (genvar other = entry + 1; other < CachingTiles; other++) begin : g_other
      a_unique_tiles :
      assert property (config_o.tile_valid[entry] && config_o.tile_valid[other]
          |-> config_o.tile_number[entry] != config_o.tile_number[other])
      else $error("home_csr: caching-tile entries %0d and %0d name one tile", entry, other);
    end
  end

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    a_saturates :
    assert property ($past(
        count_q[counter]
    ) == '1 && !$past(
        count_write && (count_index == 3'(counter))
    ) && !reset_seen_q |-> count_q[counter] == '1)
    else $error("home_csr: counter %0d wrapped", counter);
  end

  // COVER POINTS
  c_refused :
  cover property (pslverr && $past(config_o.enable));
  c_irq :
  cover property (irq_o);

endmodule

bind scn_home_csr scn_home_csr_checker #(
    .Counters(Counters)
) u_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_i(init_done_i),
    .tile_id_i  (tile_id_i),
    .psel       (apb_psel),
    .penable    (apb_penable),
    .pready     (apb_pready),
    .pslverr    (apb_pslverr),
    .irq_o      (irq_o),
    .config_o   (config_o),
    .count_write(count_write),
    .count_index(count_index),
    .count_q    (count_q)
);
