// Region table with shadow entries in a register file, per-entry atomic commit and three same-cycle lookups.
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
  localparam int unsigned NiOutPort = 2;
  localparam int unsigned RegionW = $bits(region_t);

  typedef struct packed {
    logic                 valid;
    region_kind_e         kind;
    logic [SizeLog2W-1:0] size_log2;
    logic [WayW-1:0]      way;
    logic [DomainW-1:0]   owner;
    perm_t                local_perm;
    perm_t                remote_perm;
  } attributes_t;

  // Base bits that take part in a match; sizes under 1 KiB act as 1 KiB
  function automatic logic [RegionBaseW-1:0] compared_bits(logic [SizeLog2W-1:0] size_log2);
    logic [RegionBaseW-1:0] compared;
    for (int unsigned bit_index = 0; bit_index < RegionBaseW; bit_index++) begin
      compared[bit_index] = (bit_index + RegionMinLog2) >= 32'(size_log2);
    end
    return compared;
  endfunction

  // SHADOW ENTRIES
  // Both register files are read every cycle at read_index and answer in the next cycle. They keep
  // no reset, so flops say which entries were written or committed since.
  logic    [   RegionW-1:0] shadow_word;
  logic    [NumRegions-1:0] shadow_written_q;
  logic                     read_written_q;
  logic    [RegionIdxW-1:0] read_index_q;
  logic                     last_write_q;
  logic    [RegionIdxW-1:0] last_write_index_q;
  region_t                  last_write_entry_q;
  region_t                  shadow_current;

  scn_ram_1r1w #(
      .Depth   (NumRegions),
      .Width   (RegionW),
      .UseMacro(1'b1)
  ) u_shadow (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(art_config.read_index),
      .rdata_o(shadow_word),
      .we_i   (art_config.shadow_write),
      .waddr_i(art_config.shadow_index),
      .wdata_i(art_config.shadow_entry)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_written_q   <= '0;
      read_written_q     <= 1'b0;
      read_index_q       <= '0;
      last_write_q       <= 1'b0;
      last_write_index_q <= '0;
      last_write_entry_q <= '0;
    end else begin
      if (art_config.shadow_write) begin
        shadow_written_q[art_config.shadow_index] <= 1'b1;
      end
      read_written_q     <= shadow_written_q[art_config.read_index];
      read_index_q       <= art_config.read_index;
      last_write_q       <= art_config.shadow_write;
      last_write_index_q <= art_config.shadow_index;
      last_write_entry_q <= art_config.shadow_entry;
    end
  end

  // The read port returns the old word on a same-cycle write, so the last write is bypassed.
  assign shadow_current = (last_write_q && (last_write_index_q == read_index_q)) ? last_write_entry_q
      : read_written_q ? region_t'(shadow_word) : '0;

  // COMMIT
  // The entry comes from the last shadow write when it names the entry, else from the read port,
  // so a commit must name the entry written or read in the cycle before.
  region_t                   commit_entry;
  logic    [RegionBaseW-1:0] commit_compared;
  logic    [ NumRegions-1:0] committed_q;

  assign commit_entry = (last_write_q && (last_write_index_q == art_config.commit_index))
      ? last_write_entry_q : shadow_current;
  assign commit_compared = compared_bits(commit_entry.size_log2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (art_config.commit) begin
      committed_q[art_config.commit_index] <= 1'b1;
    end
  end

  // ACTIVE ENTRIES
  // Per base bit the table keeps whether an address bit of 1 or of 0 breaks the match, so lookups
  // need no decode. Fields are not reset; an entry not committed since reset never matches.
  attributes_t                   attributes    [NumRegions];
  logic        [RegionBaseW-1:0] breaks_on_one [NumRegions];
  logic        [RegionBaseW-1:0] breaks_on_zero[NumRegions];

  // One edge writes the whole entry, so a lookup sees the old or the new entry.
  always_ff @(posedge clk_i) begin
    if (art_config.commit) begin
      attributes[art_config.commit_index] <= '{
          valid: commit_entry.valid,
          kind: commit_entry.kind,
          size_log2: commit_entry.size_log2,
          way: commit_entry.way,
          owner: commit_entry.owner,
          local_perm: commit_entry.local_perm,
          remote_perm: commit_entry.remote_perm
      };
      breaks_on_one[art_config.commit_index] <= commit_compared & ~commit_entry.base;
      breaks_on_zero[art_config.commit_index] <= commit_compared & commit_entry.base;
    end
  end

  // ACTIVE READBACK
  // A second register file keeps the active entries as committed, base bits below the size included.
  logic    [   RegionW-1:0] active_word;
  logic                     read_committed_q;
  logic                     last_commit_q;
  logic    [RegionIdxW-1:0] last_commit_index_q;
  region_t                  last_commit_entry_q;

  scn_ram_1r1w #(
      .Depth   (NumRegions),
      .Width   (RegionW),
      .UseMacro(1'b1)
  ) u_active_copy (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(art_config.read_index),
      .rdata_o(active_word),
      .we_i   (art_config.commit),
      .waddr_i(art_config.commit_index),
      .wdata_i(commit_entry)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_committed_q    <= 1'b0;
      last_commit_q       <= 1'b0;
      last_commit_index_q <= '0;
      last_commit_entry_q <= '0;
    end else begin
      read_committed_q    <= committed_q[art_config.read_index];
      last_commit_q       <= art_config.commit;
      last_commit_index_q <= art_config.commit_index;
      last_commit_entry_q <= commit_entry;
    end
  end

  assign art_config.read_shadow = shadow_current;
  assign art_config.read_active = (last_commit_q && (last_commit_index_q == read_index_q))
      ? last_commit_entry_q : read_committed_q ? region_t'(active_word) : '0;

  // WRITE FENCE
  // Every commit and every fence of the walk asks for a flip of the epoch. A flip is made only while
  // no access of the other epoch is unanswered, or that epoch would mix accesses from before two
  // fences with new ones. A request that finds it busy waits as a pending flip, and the lookups made
  // meanwhile stay in the old epoch, so they are waited for too. A flip at the edge that applies a
  // commit gives a lookup the old entry in the old epoch or the new entry in the new one.
  logic epoch_q;
  logic flip_pending_q;
  logic flip_wanted;
  logic earlier_unlanded;
  logic flip;

  assign flip_wanted = art_config.fence || art_config.commit || flip_pending_q;
  assign earlier_unlanded = core_lookup.unlanded[!epoch_q] || ni_in_lookup.unlanded[!epoch_q]
      || ni_out_lookup.unlanded[!epoch_q];
  assign flip = flip_wanted && !earlier_unlanded;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q        <= 1'b0;
      flip_pending_q <= 1'b0;
    end else begin
      epoch_q        <= epoch_q ^ flip;
      flip_pending_q <= flip_wanted && earlier_unlanded;
    end
  end

  assign core_lookup.epoch = epoch_q;
  assign ni_in_lookup.epoch = epoch_q;
  assign ni_out_lookup.epoch = epoch_q;
  assign art_config.fence_busy = flip_pending_q || earlier_unlanded;

  // LOOKUP
  logic        [    PaddrW-1:0] lookup_addr  [NumPorts];
  region_hit_t                  lookup_result[NumPorts];
  logic        [NumRegions-1:0] match        [NumPorts];
  logic        [NumRegions-1:0] winner       [NumPorts];

  assign lookup_addr[0]         = core_lookup.addr;
  assign lookup_addr[1]         = ni_in_lookup.addr;
  assign lookup_addr[NiOutPort] = ni_out_lookup.addr;
  assign core_lookup.result     = lookup_result[0];
  assign ni_in_lookup.result    = lookup_result[1];

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic        [RegionBaseW-1:0] addr_base;
    attributes_t                   selected;
    logic        [ RegionIdxW-1:0] selected_index;

    assign addr_base = lookup_addr[port][PaddrW-1:RegionMinLog2];

    // Parallel compare
    for (genvar entry = 0; entry < NumRegions; entry++) begin : g_entry
      assign match[port][entry] = committed_q[entry] && attributes[entry].valid
          && ((addr_base & breaks_on_one[entry]) | (~addr_base & breaks_on_zero[entry])) == '0;
    end

    // Lowest index wins
    assign winner[port] = match[port] & (~match[port] + NumRegions'(1));

    // One-hot select
    always_comb begin
      selected = '0;
      selected_index = '0;
      for (int unsigned entry = 0; entry < NumRegions; entry++) begin
        selected |= winner[port][entry] ? attributes[entry] : '0;
        selected_index |= winner[port][entry] ? RegionIdxW'(entry) : '0;
      end
    end

    // The base is returned as matched: address bits at and above the size, zero below and on a miss.
    always_comb begin
      lookup_result[port].hit = |match[port];
      lookup_result[port].index = selected_index;
      lookup_result[port].region.valid = selected.valid;
      lookup_result[port].region.kind = selected.kind;
      lookup_result[port].region.size_log2 = selected.size_log2;
      lookup_result[port].region.base = addr_base & compared_bits(selected.size_log2) &
          {RegionBaseW{lookup_result[port].hit}};
      lookup_result[port].region.way = selected.way;
      lookup_result[port].region.owner = selected.owner;
      lookup_result[port].region.local_perm = selected.local_perm;
      lookup_result[port].region.remote_perm = selected.remote_perm;
    end

  end

  // REMOVED ENTRY
  // A counter drain that finds no active entry is matched against the entry of the last unlock, so
  // fires of its counter lines that are still pending read their line and notify. Drains come
  // only from NI-out, and no other lookup matches the removed entry.
  region_t                       removed;
  logic        [RegionBaseW-1:0] removed_compared;
  logic        [RegionBaseW-1:0] drain_base;
  logic                          removed_match;
  logic                          removed_hit;
  region_hit_t                   removed_result;

  assign removed = art_config.removed_entry;
  assign removed_compared = compared_bits(removed.size_log2);
  assign drain_base = lookup_addr[NiOutPort][PaddrW-1:RegionMinLog2];
  assign removed_match = art_config.removed_valid && ni_out_lookup.counter_drain
      && (((drain_base ^ removed.base) & removed_compared) == '0);
  assign removed_hit = removed_match && (match[NiOutPort] == '0);

  always_comb begin
    removed_result.hit = 1'b1;
    removed_result.index = art_config.removed_index;
    removed_result.region = removed;
    removed_result.region.base = drain_base & removed_compared;
  end

  assign ni_out_lookup.result = removed_hit ? removed_result : lookup_result[NiOutPort];

  logic unused_drain;
  assign unused_drain = core_lookup.counter_drain ^ ni_in_lookup.counter_drain;

endmodule
