// Formal wrapper of the tree pseudo-LRU: a victim is never locked, blocked, EVICTING or a dirty line without the write-back line.
module miss_replace_victim
  import scn_pkg::*;
(
    input tag_payload_t [NumWays-1:0] payload_i,
    input logic         [NumWays-1:0] blocked_i,
    input logic                       wb_free_i,
    input logic         [  PlruW-1:0] plru_i,
    input logic         [   WayW-1:0] touch_way_i
);

  logic             found;
  logic [ WayW-1:0] victim;
  logic [PlruW-1:0] plru;

  scn_miss_replace u_replace (
      .payload_i  (payload_i),
      .blocked_i  (blocked_i),
      .wb_free_i  (wb_free_i),
      .plru_i     (plru_i),
      .found_o    (found),
      .victim_o   (victim),
      .touch_way_i(touch_way_i),
      .plru_o     (plru)
  );

  // REFERENCE
  logic [NumWays-1:0] usable;
  logic [NumWays-1:0] empty;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      usable[w] = !blocked_i[w] && !state_locked(payload_i[w].state) &&
          (payload_i[w].state != StEvicting) && ((payload_i[w].state != StDirty) || wb_free_i);
      empty[w] = !blocked_i[w] && (payload_i[w].state == StInvalid);
    end
  end

  // PROPERTIES
  // A victim is found whenever one way is usable, an empty way goes first, and a touch points
  // every node on the touched way's path away from it.
  always_comb begin
    assert (found == (usable != '0));
    if (found) begin
      assert (usable[victim]);
      assert (!state_locked(payload_i[victim].state));
      assert (!blocked_i[victim]);
    end
    if (empty != '0) begin
      assert (empty[victim]);
    end
    for (int level = 0; level < WayW; level++) begin
      assert (plru[(2**level)-1+(int'(touch_way_i)>>(WayW-level))] == !touch_way_i[WayW-1-level]);
    end
  end

endmodule
