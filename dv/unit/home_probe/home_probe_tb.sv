// Probe sender under test with its interfaces flattened for cocotb.
module home_probe_tb
  import scn_pkg::*;
  import scn_home_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [             TileW-1:0] tile_id_i,
    input logic [      IncarnationW-1:0] incarnation_i,
    input logic [CachingTiles*TileW-1:0] tile_number_i,

    input  logic                              probe_valid,
    output logic                              probe_ready,
    input  logic [$bits(probe_request_t)-1:0] probe_request,
    output logic                              probe_sent,
    output logic [                EntryW-1:0] probe_sent_entry,

    output logic             flit_valid,
    input  logic             flit_ready,
    output logic             flit_head,
    output logic             flit_tail,
    output logic             flit_poison,
    output logic [FlitW-1:0] flit_data,

    output logic count_probe
);

  scn_home_probe_if probe ();
  scn_flit_if flit_out ();
  // The sender counts probes only
  /* verilator lint_off UNUSEDSIGNAL */
  home_counts_t counts;
  /* verilator lint_on UNUSEDSIGNAL */

  assign probe.valid      = probe_valid;
  assign probe.request    = probe_request_t'(probe_request);
  assign probe_ready      = probe.ready;
  assign probe_sent       = probe.sent;
  assign probe_sent_entry = probe.sent_entry;

  assign flit_valid       = flit_out.valid;
  assign flit_out.ready   = flit_ready;
  assign flit_head        = flit_out.flit.head;
  assign flit_tail        = flit_out.flit.tail;
  assign flit_poison      = flit_out.flit.poison;
  assign flit_data        = flit_out.flit.data;

  assign count_probe      = counts.probe;

  scn_home_probe u_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .incarnation_i(incarnation_i),
      .tile_number_i(tile_number_i),
      .probe        (probe),
      .flit_out     (flit_out),
      .counts_o     (counts)
  );

endmodule
