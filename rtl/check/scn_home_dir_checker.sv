// Assertions on the directory pipeline: legal entries written, free ways taken, no op during the walk.
module scn_home_dir_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
  import scn_home_dir_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       init_done_o,
    input logic                       grant_valid,
    // Only the fields checked are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_outcome_t               outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       own_way_valid,  // the op's entry held a way when granted
    input logic         [DirWays-1:0] held,           // ways other entries hold, as the op decides
    input logic         [DirWays-1:0] hit,
    input logic                       write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_payload_t               write_payload,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       walking
);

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

  // WALK
  a_no_op_in_walk :
  assert property (grant_valid |-> init_done_o && !walking)
  else $error("home_dir: op granted before the walk ended");

  a_walk_then_done :
  assert property (!walking |-> init_done_o)
  else $error("home_dir: walk over without init_done");

  // ENTRIES WRITTEN: one owner, or sharers only
  a_legal_state :
  assert property (write_valid |-> write_payload.state inside {DirInvalid, DirShared, DirOwned})
  else $error("home_dir: directory entry written with state 3");

  a_owner_field :
  assert property (write_valid && (write_payload.state == DirOwned)
      |-> write_payload.holders[HolderW-1:OwnerIncLsb+IncarnationW] == '0)
  else $error("home_dir: owner entry with bits above its incarnation");

  a_sharers :
  assert property (write_valid && (write_payload.state == DirShared) |-> write_payload.holders != '0)
  else $error("home_dir: shared entry without a sharer");

  // WAYS TAKEN
  a_way_free :
  assert property (outcome.valid && (outcome.result == DirStarted) && outcome.way_valid
      && (hit == '0) && !own_way_valid |-> !held[outcome.way])
  else $error("home_dir: a start took a way that another entry holds");

  a_victim_way :
  assert property (outcome.valid && outcome.victim_valid
      |-> (outcome.result == DirStarted) && outcome.way_valid && (outcome.probe_mask != '0))
  else $error("home_dir: an eviction without its way or probes");

  a_one_hit :
  assert property (outcome.valid && (outcome.op != DirOpEnd) |-> $onehot0(hit))
  else $error("home_dir: a line in two ways");

endmodule

bind scn_home_dir scn_home_dir_checker u_home_dir_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_o  (init_done_o),
    .grant_valid  (dir.grant_valid),
    .outcome      (dir.outcome),
    .own_way_valid(d_q.view.way_valid),
    .held         (d_held),
    .hit          (d_hit),
    .write_valid  (w_write_q.valid),
    .write_payload(w_write_q.payload),
    .walking      (walking_q)
);
