// Registers to region table: shadow writes, atomic commit and readback.
interface scn_art_config_if;
  import scn_pkg::*;

  logic                     shadow_write;
  logic    [RegionIdxW-1:0] shadow_index;
  region_t                  shadow_entry;

  logic                     commit;
  logic    [RegionIdxW-1:0] commit_index;

  logic    [RegionIdxW-1:0] read_index;
  region_t                  read_shadow;
  region_t                  read_active;

  // WRITE FENCE
  logic                     fence;  // flip the epoch, as every commit does
  logic                     fence_busy;  // a flip waits, or an earlier epoch's access is unanswered

  // REMOVED ENTRY
  // The entry removed by the last unlock walk, matched by counter drains while valid
  logic                     removed_valid;
  logic    [RegionIdxW-1:0] removed_index;
  region_t                  removed_entry;

  modport csr(
      output shadow_write,
      output shadow_index,
      output shadow_entry,
      output commit,
      output commit_index,
      output read_index,
      input read_shadow,
      input read_active,
      output fence,
      input fence_busy,
      output removed_valid,
      output removed_index,
      output removed_entry
  );
  modport table_port(
      input shadow_write,
      input shadow_index,
      input shadow_entry,
      input commit,
      input commit_index,
      input read_index,
      output read_shadow,
      output read_active,
      input fence,
      output fence_busy,
      input removed_valid,
      input removed_index,
      input removed_entry
  );
endinterface
