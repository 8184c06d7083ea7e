// Probe sender: one probe flit per cycle to each caching tile of an entry's probe mask.
module scn_home_probe
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [       TileW-1:0]            tile_id_i,
    input logic [IncarnationW-1:0]            incarnation_i,
    input logic [CachingTiles-1:0][TileW-1:0] tile_number_i,

    scn_home_probe_if.sink probe,
    scn_flit_if.source     flit_out,

    output home_counts_t counts_o
);

  // REQUESTS
  // The one in front sends its probes; a second one waits behind it, so ready never depends on the link.
  logic           head_valid_q;
  probe_request_t head_q;
  logic           wait_valid_q;
  probe_request_t wait_q;
  logic           take;
  logic           head_free;
  logic           head_done;

  // Nothing is taken while in reset
  assign probe.ready = rst_ni && !wait_valid_q;
  assign take = probe.valid && probe.ready;

  // LOWEST TILE LEFT
  logic [CachingTiles-1:0] lowest;
  logic [CachingTiles-1:0] remaining;
  logic [    CtIndexW-1:0] index;
  logic                    fire;
  logic                    last;

  assign lowest    = head_q.mask & (~head_q.mask + 1'b1);
  assign remaining = head_q.mask & ~lowest;

  always_comb begin
    index = '0;
    for (int unsigned i = 0; i < CachingTiles; i++) begin
      if (lowest[i]) begin
        index = CtIndexW'(i);
      end
    end
  end

  assign fire = flit_out.valid && flit_out.ready;
  assign last = (remaining == '0);

  // An empty mask sends nothing and counts as sent at once.
  assign head_done = head_valid_q && ((head_q.mask == '0) || (fire && last));
  assign head_free = !head_valid_q || head_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      wait_valid_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= wait_valid_q || take;
        wait_valid_q <= 1'b0;
      end else if (take) begin
        wait_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      head_q <= wait_valid_q ? wait_q : probe.request;
    end else if (fire) begin
      head_q.mask <= remaining;
    end
    if (take && !head_free) begin
      wait_q <= probe.request;
    end
  end

  // PROBE FLIT
  coh_header_t header;

  always_comb begin
    header             = '0;
    header.dest_tile   = tile_number_i[index];
    header.source_tile = tile_id_i;
    header.opcode      = OpCohProbe;
    header.sub_op      = head_q.invalidate ? SubProbeInv : SubProbeShare;
    header.target      = {1'b0, head_q.line, LineOffsetW'(0)};
    header.home_tag    = head_q.entry;
    header.home_gen    = head_q.gen;
    header.home_inc    = incarnation_i;
  end

  // The link sends this port's flits in the probe class, which the one-bit cls field cannot name.
  assign flit_out.valid       = head_valid_q && (head_q.mask != '0);
  assign flit_out.flit.cls    = ClassRequest;
  assign flit_out.flit.head   = 1'b1;
  assign flit_out.flit.tail   = 1'b1;
  assign flit_out.flit.poison = 1'b0;
  assign flit_out.flit.data   = FlitW'(header);

  // SENT
  assign probe.sent           = head_done;
  assign probe.sent_entry     = head_q.entry;

  always_comb begin
    counts_o       = '0;
    counts_o.probe = fire;
  end

endmodule
