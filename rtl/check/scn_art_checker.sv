// Assertions on the region table: one winner per lookup and atomic commits.
module scn_art_checker
  import scn_pkg::*;
#(
    parameter int unsigned NumPorts = 3
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input region_t                      shadow       [NumRegions],
    input region_t                      active       [NumRegions],
    input logic                         commit,
    input logic        [RegionIdxW-1:0] commit_index,
    input logic        [NumRegions-1:0] match        [  NumPorts],
    input logic        [NumRegions-1:0] winner       [  NumPorts],
    input region_hit_t                  lookup_result[  NumPorts]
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

  // PREVIOUS CYCLE
  logic                     checking_q;
  logic                     commit_q;
  logic    [RegionIdxW-1:0] commit_index_q;
  region_t                  committed_q;
  region_t                  active_q       [NumRegions];

  always_ff @(posedge clk_i) begin
    checking_q     <= rst_ni;
    commit_q       <= commit;
    commit_index_q <= commit_index;
    committed_q    <= shadow[commit_index];
    active_q       <= active;
  end

  // LOOKUPS
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    a_one_winner :
    assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(winner[port]));

    a_winner_matches :
    assert property (@(posedge clk_i) disable iff (!checks_on) (winner[port] & ~match[port]) == '0);

    a_winner_lowest :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (match[port] & (winner[port] - NumRegions'(1))) == '0);

    a_hit_any_match :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        lookup_result[port].hit == (match[port] != '0));

    a_miss_empty :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        !lookup_result[port].hit |-> lookup_result[port] == '0);
  end

  // COMMITS
  a_commit_whole_entry :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      checking_q && commit_q |-> active[commit_index_q] == committed_q);

  for (genvar entry = 0; entry < NumRegions; entry++) begin : g_entry
    a_only_commit_changes :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        checking_q && !(commit_q && commit_index_q == RegionIdxW'(entry))
        |-> active[entry] == active_q[entry]);
  end

endmodule

bind scn_art scn_art_checker u_art_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .shadow       (shadow),
    .active       (active),
    .commit       (art_config.commit),
    .commit_index (art_config.commit_index),
    .match        (match),
    .winner       (winner),
    .lookup_result(lookup_result)
);
