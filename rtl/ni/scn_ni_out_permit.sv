// Local check of an address that NI-out sends to or reads from, for an unprivileged domain.
module scn_ni_out_permit
  import scn_pkg::*;
(
    input  logic        [  TileW-1:0] tile_id_i,
    input  logic        [ PaddrW-1:0] addr_i,
    input  logic        [DomainW-1:0] domain_i,
    input  logic                      write_i,
    input  logic                      dram_i,     // DRAM space has a path for this client
    input  region_hit_t               result_i,
    output logic                      allowed_o
);

  logic    own_window;
  logic    kind_ok;
  logic    perm_ok;
  region_t region;

  assign region = result_i.region;
  assign own_window = addr_i[TileBit] && (addr_i[TileBit-1:TileLsb] == tile_id_i);

  always_comb begin
    if (!addr_i[TileBit]) begin
      kind_ok = dram_i && (region.kind inside {KindCacheable, KindNoncacheable});
    end else if (own_window) begin
      kind_ok = (region.kind == KindScratchpad) && !addr_i[AliasBit];
    end else begin
      kind_ok = (region.kind == KindNoncacheable);
    end
  end

  assign perm_ok = write_i ? region.local_perm.write : region.local_perm.read;
  assign allowed_o = result_i.hit && region.valid && kind_ok && perm_ok && (region.owner == domain_i);

  logic unused_result;
  assign unused_result = ^{result_i.index, region.size_log2, region.base, region.way, region.remote_perm};

endmodule
