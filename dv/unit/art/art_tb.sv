// Flat wrapper around the region table for the cocotb test.
module art_tb
  import scn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [    PaddrW-1:0] core_addr,
    input  logic                         core_counter_drain,
    output region_hit_t                  core_result,
    input  logic        [    PaddrW-1:0] ni_in_addr,
    input  logic                         ni_in_counter_drain,
    output region_hit_t                  ni_in_result,
    input  logic        [    PaddrW-1:0] ni_out_addr,
    input  logic                         ni_out_counter_drain,
    output region_hit_t                  ni_out_result,
    input  logic                         shadow_write,
    input  logic        [RegionIdxW-1:0] shadow_index,
    input  region_t                      shadow_entry,
    input  logic                         commit,
    input  logic        [RegionIdxW-1:0] commit_index,
    input  logic        [RegionIdxW-1:0] read_index,
    output region_t                      read_shadow,
    output region_t                      read_active,

    // WRITE FENCE
    input  logic       fence,
    output logic       fence_busy,
    input  logic [1:0] core_unlanded,
    input  logic [1:0] ni_in_unlanded,
    input  logic [1:0] ni_out_unlanded,
    output logic       core_epoch,
    output logic       ni_in_epoch,
    output logic       ni_out_epoch,

    // REMOVED ENTRY
    input logic                     removed_valid,
    input logic    [RegionIdxW-1:0] removed_index,
    input region_t                  removed_entry
);

  scn_art_lookup_if core_lookup ();
  scn_art_lookup_if ni_in_lookup ();
  scn_art_lookup_if ni_out_lookup ();
  scn_art_config_if art_config ();

  assign core_lookup.addr            = core_addr;
  assign ni_in_lookup.addr           = ni_in_addr;
  assign ni_out_lookup.addr          = ni_out_addr;
  assign core_result                 = core_lookup.result;
  assign ni_in_result                = ni_in_lookup.result;
  assign ni_out_result               = ni_out_lookup.result;

  assign art_config.shadow_write     = shadow_write;
  assign art_config.shadow_index     = shadow_index;
  assign art_config.shadow_entry     = shadow_entry;
  assign art_config.commit           = commit;
  assign art_config.commit_index     = commit_index;
  assign art_config.read_index       = read_index;
  assign read_shadow                 = art_config.read_shadow;
  assign read_active                 = art_config.read_active;
  assign art_config.fence            = fence;
  assign fence_busy                  = art_config.fence_busy;
  assign core_lookup.unlanded        = core_unlanded;
  assign ni_in_lookup.unlanded       = ni_in_unlanded;
  assign ni_out_lookup.unlanded      = ni_out_unlanded;
  assign core_epoch                  = core_lookup.epoch;
  assign ni_in_epoch                 = ni_in_lookup.epoch;
  assign ni_out_epoch                = ni_out_lookup.epoch;

  assign core_lookup.counter_drain   = core_counter_drain;
  assign ni_in_lookup.counter_drain  = ni_in_counter_drain;
  assign ni_out_lookup.counter_drain = ni_out_counter_drain;
  assign art_config.removed_valid    = removed_valid;
  assign art_config.removed_index    = removed_index;
  assign art_config.removed_entry    = removed_entry;

  scn_art u_art (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .core_lookup  (core_lookup.table_port),
      .ni_in_lookup (ni_in_lookup.table_port),
      .ni_out_lookup(ni_out_lookup.table_port),
      .art_config   (art_config.table_port)
  );

endmodule
