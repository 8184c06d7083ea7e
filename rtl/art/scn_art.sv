// Region table with shadow entries, per-entry atomic commit and three same-cycle lookups.
module scn_art
  import scn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
          scn_art_lookup_if.table_port core_lookup,
          scn_art_lookup_if.table_port ni_in_lookup,
          scn_art_lookup_if.table_port ni_out_lookup,
          scn_art_config_if.table_port art_config
);

  localparam int unsigned NumPorts = 3;

  // ENTRIES
  region_t                   shadow      [NumRegions];
  region_t                   active      [NumRegions];
  logic    [RegionBaseW-1:0] active_mask [NumRegions];  // base bits that take part in the match
  logic    [RegionBaseW-1:0] commit_mask;

  // Address bits below the region size are ignored; sizes under 1 KiB act as 1 KiB.
  always_comb begin
    commit_mask = '0;
    for (int unsigned bit_index = 0; bit_index < RegionBaseW; bit_index++) begin
      commit_mask[bit_index] =
          (bit_index + RegionMinLog2) >= 32'(shadow[art_config.commit_index].size_log2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < NumRegions; entry++) begin
        shadow[entry] <= '0;
      end
    end else if (art_config.shadow_write) begin
      shadow[art_config.shadow_index] <= art_config.shadow_entry;
    end
  end

  // A commit copies the whole entry in one edge, so a lookup sees the old or the new entry.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < NumRegions; entry++) begin
        active[entry]      <= '0;
        active_mask[entry] <= '0;
      end
    end else if (art_config.commit) begin
      active[art_config.commit_index]      <= shadow[art_config.commit_index];
      active_mask[art_config.commit_index] <= commit_mask;
    end
  end

  // READBACK
  assign art_config.read_shadow = shadow[art_config.read_index];
  assign art_config.read_active = active[art_config.read_index];

  // LOOKUP
  logic        [    PaddrW-1:0] lookup_addr  [NumPorts];
  region_hit_t                  lookup_result[NumPorts];
  logic        [NumRegions-1:0] match        [NumPorts];
  logic        [NumRegions-1:0] winner       [NumPorts];

  assign lookup_addr[0]       = core_lookup.addr;
  assign lookup_addr[1]       = ni_in_lookup.addr;
  assign lookup_addr[2]       = ni_out_lookup.addr;
  assign core_lookup.result   = lookup_result[0];
  assign ni_in_lookup.result  = lookup_result[1];
  assign ni_out_lookup.result = lookup_result[2];

  for (genvar port = 0; port < NumPorts; port++) begin : g_port

    // Parallel compare
    for (genvar entry = 0; entry < NumRegions; entry++) begin : g_entry
      assign match[port][entry] = active[entry].valid
          && ((lookup_addr[port][PaddrW-1:RegionMinLog2] ^ active[entry].base)
              & active_mask[entry]) == '0;
    end

    // Lowest index wins
    assign winner[port] = match[port] & (~match[port] + NumRegions'(1));

    // One-hot select
    always_comb begin
      lookup_result[port] = '0;
      lookup_result[port].hit = |match[port];
      for (int unsigned entry = 0; entry < NumRegions; entry++) begin
        lookup_result[port].index |= winner[port][entry] ? RegionIdxW'(entry) : '0;
        lookup_result[port].region |= winner[port][entry] ? active[entry] : '0;
      end
    end

  end

endmodule
