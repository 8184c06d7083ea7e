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

  // TREE CHOICE
  // Node n has children 2n and 2n+1, bit n-1 points at the less recently used half. Every node's
  // direction is found at once, so the victim takes no serial walk. An empty way goes first.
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

  always_comb begin
    victim_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      victim_o |= victim_onehot_o[w] ? WayW'(w) : '0;
    end
  end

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
