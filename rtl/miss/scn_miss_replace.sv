// Tree pseudo-LRU of one set: victim choice among eligible ways and the update on a touch.
module scn_miss_replace
  import scn_pkg::*;
(
    input tag_payload_t [NumWays-1:0] payload_i,
    input logic         [NumWays-1:0] blocked_i,  // reconfiguration
    input logic                       wb_free_i,  // a dirty victim needs the write-back line
    input logic         [  PlruW-1:0] plru_i,

    output logic               found_o,
    output logic [   WayW-1:0] victim_o,
    output logic [NumWays-1:0] victim_onehot_o,

    input  logic [ WayW-1:0] touch_way_i,
    output logic [PlruW-1:0] plru_o
);

  localparam int unsigned Levels = WayW;

  // ELIGIBLE WAYS
  logic [NumWays-1:0] eligible;
  logic [NumWays-1:0] empty;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      eligible[w] = !blocked_i[w] && ((payload_i[w].state inside {StInvalid, StClean})
          || ((payload_i[w].state == StDirty) && wb_free_i));
      empty[w] = !blocked_i[w] && (payload_i[w].state == StInvalid);
    end
  end

  // TREE WALK
  // Node n has children 2n and 2n+1, bit n-1 points at the less recently used half.
  logic [WayW-1:0] tree_way;

  always_comb begin
    int unsigned node;
    int unsigned span;
    int unsigned base;
    logic        left_ok;
    logic        right_ok;
    logic        go_right;
    node = 1;
    base = 0;
    span = NumWays;
    for (int unsigned level = 0; level < Levels; level++) begin
      span = span / 2;
      left_ok = |(eligible & (((NumWays)'(1) << span) - 1'b1) << base);
      right_ok = |(eligible & (((NumWays)'(1) << span) - 1'b1) << (base + span));
      go_right = right_ok && (plru_i[node-1] || !left_ok);
      base = go_right ? base + span : base;
      node = 2 * node + (go_right ? 1 : 0);
    end
    tree_way = WayW'(base);
  end

  // An empty way goes first, then the tree's choice.
  always_comb begin
    victim_o = tree_way;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (empty[w]) begin
        victim_o = WayW'(w);
      end
    end
  end

  // SAME CHOICE, ONE-HOT
  // Every node's direction is found at once, so the one-hot victim takes no serial walk.
  function automatic logic leaf_bit(int unsigned way, int unsigned position);
    return 1'((NumWays + way) >> position);
  endfunction

  logic [2*NumWays-1:1] node_ok;
  logic [  NumWays-1:1] node_right;
  logic [  NumWays-1:0] tree_onehot;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      node_ok[NumWays+w] = eligible[w];
    end
    for (int unsigned node = NumWays - 1; node >= 1; node--) begin
      node_ok[node] = node_ok[2*node] || node_ok[2*node+1];
      node_right[node] = node_ok[2*node+1] && (plru_i[node-1] || !node_ok[2*node]);
    end
    for (int unsigned w = 0; w < NumWays; w++) begin
      tree_onehot[w] = 1'b1;
      for (int unsigned level = 0; level < Levels; level++) begin
        if (node_right[(NumWays+w)>>(Levels-level)] != leaf_bit(w, Levels - 1 - level)) begin
          tree_onehot[w] = 1'b0;
        end
      end
    end
  end

  assign victim_onehot_o = (empty != '0) ? (empty & (~empty + 1'b1)) : tree_onehot;

  assign found_o = |eligible;

  // TOUCH
  always_comb begin
    int unsigned node;
    plru_o = plru_i;
    node   = 1;
    for (int unsigned level = 0; level < Levels; level++) begin
      plru_o[node-1] = !touch_way_i[Levels-1-level];
      node = 2 * node + (touch_way_i[Levels-1-level] ? 1 : 0);
    end
  end

endmodule
