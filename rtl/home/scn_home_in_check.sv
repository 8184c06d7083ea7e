// Checks of a request against the registers: homed here, caching tile, recovery mode.
module scn_home_in_check
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The geometry, the mode and the caching-tile table are read here.
    input  home_config_t                    config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  home_kind_e                      kind_i,
    input  logic                            noncoherent_i,
    input  logic         [MaxCountLog2-1:0] page_bits_i,    // target bits 12 and up
    input  logic         [       TileW-1:0] source_tile_i,
    output home_refuse_e                    refuse_o,
    output logic         [    CtIndexW-1:0] tile_index_o
);

  logic                    homed;
  logic                    known;
  logic [MaxCountLog2-1:0] homed_mask;

  always_comb begin
    homed_mask   = MaxCountLog2'((1 << config_i.count_log2) - 1);
    homed        = ((page_bits_i ^ config_i.index) & homed_mask) == '0;
    known        = 1'b0;
    tile_index_o = '0;
    for (int unsigned entry = 0; entry < CachingTiles; entry++) begin
      if (config_i.tile_valid[entry] && (config_i.tile_number[entry] == source_tile_i)) begin
        known        = 1'b1;
        tile_index_o = CtIndexW'(entry);
      end
    end
  end

  // STEPS IN ORDER
  // Non-coherent READ and WRITE touch no directory state, so recovery mode serves them.
  always_comb begin
    refuse_o = RefuseNone;
    if (!homed) begin
      refuse_o = RefuseNotHomed;
    end else if ((kind_i inside {KindGets, KindGetm}) && !known) begin
      refuse_o = RefuseUnknownTile;
    end else if (config_i.recovery && (kind_i != KindPutm)
        && !((kind_i inside {KindRead, KindWrite}) && noncoherent_i)) begin
      refuse_o = RefuseRecovery;
    end else if ((kind_i == KindPutm) && !known && !config_i.recovery) begin
      refuse_o = RefuseUnknownTile;
    end
  end

endmodule
