// Decision of one directory op in D: link, start, wait for a way or end, and the way it writes.
module scn_home_dir_decide
  import scn_pkg::*;
  import scn_home_pkg::*;
  import scn_home_dir_pkg::*;
(
    input logic         [             1:0] count_log2_i,
    input logic         [MaxCountLog2-1:0] index_i,
    input dir_pipe_op_t                    op_i,
    input dir_payload_t [     DirWays-1:0] payload_i,
    input logic         [     DirWays-1:0] repair_i,
    input logic         [     DirWays-1:0] uncorrectable_i,
    input logic         [    DirPlruW-1:0] plru_i,
    input logic         [     DirWays-1:0] hit_i,
    input tail_t                           tail_i,
    input logic         [     DirWays-1:0] held_i,
    input logic                            next_line_valid_i,

    output dir_outcome_t  outcome_o,
    output dir_write_t    write_o,
    output chain_update_t chain_o,
    output dir_error_t    error_o,
    output logic          eviction_o,
    output logic          putm_stale_o
);

  // Line's entry, ways and probes of a start
  dir_view_t                       view;
  logic                            unused_view;
  logic                            is_get;
  logic                            hit;
  logic         [     DirWayW-1:0] hit_way;
  dir_state_e                      found_state;
  logic         [     HolderW-1:0] found_holders;
  logic                            owner_is_requester;
  logic         [CachingTiles-1:0] owner_bit;
  logic         [CachingTiles-1:0] requester_bit;
  logic         [     DirWays-1:0] valid_ways;
  logic         [     DirWays-1:0] empty_free;
  logic         [     DirWays-1:0] victim_candidates;
  logic                            take_empty;
  logic                            take_victim;
  logic         [     DirWayW-1:0] victim_way;
  dir_payload_t                    victim_payload;
  logic         [CachingTiles-1:0] victim_mask;

  assign view = op_i.view;
  assign unused_view = ^{view.line_tail, view.victim, view.victim_tail, view.next_line_valid};
  assign is_get = (view.kind == KindGets) || (view.kind == KindGetm);
  assign hit = hit_i != '0;
  assign hit_way = lowest_way(hit_i);
  assign found_state = hit ? payload_i[hit_way].state : DirInvalid;
  assign found_holders = hit ? payload_i[hit_way].holders : '0;
  assign owner_is_requester = owner_matches(
      found_state, found_holders, view.tile_index, view.incarnation
  );
  assign owner_bit = CachingTiles'(1) << found_holders[CtIndexW-1:0];
  assign requester_bit = CachingTiles'(1) << view.tile_index;

  always_comb begin
    for (int unsigned way = 0; way < DirWays; way++) begin
      valid_ways[way] = payload_i[way].state != DirInvalid;
    end
  end

  assign empty_free = ~valid_ways & ~held_i;
  assign victim_candidates = valid_ways & ~held_i;
  assign take_empty = is_get && !hit && !view.way_valid && (empty_free != '0);
  assign take_victim       = is_get && !hit && !view.way_valid && (empty_free == '0)
      && (victim_candidates != '0);
  assign victim_way = plru_victim(victim_candidates, plru_i);
  assign victim_payload = payload_i[victim_way];

  always_comb begin
    if (victim_payload.state == DirOwned) begin
      victim_mask = CachingTiles'(1) << victim_payload.holders[CtIndexW-1:0];
    end else begin
      victim_mask = victim_payload.holders;
    end
  end

  // Final entry of an end, from what its start kept and the answers
  logic                            end_write;
  dir_payload_t                    enpayload_i;
  logic                            kept_owner_is_requester;
  logic         [CachingTiles-1:0] kept_owner_bit;

  assign kept_owner_is_requester = owner_matches(
      view.found_state, view.found_holders, view.tile_index, view.incarnation
  );
  assign kept_owner_bit = CachingTiles'(1) << view.found_holders[CtIndexW-1:0];

  always_comb begin
    end_write           = 1'b0;
    enpayload_i.tag     = op_i.tag;
    enpayload_i.state   = DirInvalid;
    enpayload_i.holders = '0;
    unique case (view.kind)
      KindGets: begin
        end_write = 1'b1;
        if (view.victim_valid || (view.found_state == DirInvalid) || kept_owner_is_requester) begin
          enpayload_i.state   = DirOwned;
          enpayload_i.holders = owner_holders(view.tile_index, view.incarnation);
        end else if (view.found_state == DirShared) begin
          enpayload_i.state   = DirShared;
          enpayload_i.holders = view.found_holders | requester_bit;
        end else begin
          enpayload_i.state   = DirShared;
          enpayload_i.holders = requester_bit | (view.owner_kept ? kept_owner_bit : '0);
        end
      end
      KindGetm: begin
        end_write           = 1'b1;
        enpayload_i.state   = DirOwned;
        enpayload_i.holders = owner_holders(view.tile_index, view.incarnation);
      end
      KindPutm: begin
        end_write = !view.recovery && kept_owner_is_requester;
      end
      KindRead: begin
        if (view.found_state == DirOwned) begin
          end_write = 1'b1;
          if (view.owner_kept) begin
            enpayload_i.state   = DirShared;
            enpayload_i.holders = kept_owner_bit;
          end
        end
      end
      default: begin
        end_write = view.found_state != DirInvalid;
      end
    endcase
    end_write = end_write && view.way_valid;
  end

  // Outcome and the write of the op
  logic [DirWayW-1:0] repair_way;

  assign repair_way = lowest_way(repair_i);

  always_comb begin
    outcome_o       = '0;
    outcome_o.valid = op_i.valid;
    outcome_o.op    = op_i.op;
    outcome_o.entry = op_i.entry;
    write_o         = '0;
    write_o.set     = op_i.set;
    chain_o         = '0;
    chain_o.valid   = op_i.valid;
    chain_o.entry   = op_i.entry;
    chain_o.set     = op_i.set;
    chain_o.line    = view.line;
    error_o         = '0;
    error_o.set     = op_i.set;
    error_o.tile    = view.tile;
    eviction_o      = 1'b0;
    putm_stale_o    = 1'b0;

    if (op_i.op == DirOpEnd) begin
      outcome_o.result = DirEnded;
      chain_o.ended    = 1'b1;
      chain_o.free_way = view.way_valid && !next_line_valid_i;
      chain_o.way      = view.way;
      write_o.valid    = end_write;
      write_o.way      = view.way;
      write_o.payload  = enpayload_i;
      if (enpayload_i.state != DirInvalid) begin
        write_o.plru      = plru_touch(view.way);
        write_o.plru_mask = plru_mask_of(view.way[DirWayW-1:1]);
      end
    end else begin
      chain_o.line_tail = op_i.op == DirOpLookup;

      // A way read with an error is written back, corrected or dropped, unless a write replaced it.
      if (repair_i != '0) begin
        write_o.valid         = 1'b1;
        write_o.way           = repair_way;
        write_o.payload       = payload_i[repair_way];
        error_o.valid         = 1'b1;
        error_o.uncorrectable = uncorrectable_i[repair_way];
        error_o.way           = repair_way;
      end

      if ((op_i.op == DirOpLookup) && tail_i.valid) begin
        outcome_o.result      = DirLinked;
        outcome_o.pred        = tail_i.entry;
        outcome_o.pred_victim = tail_i.victim;
      end else if (is_get && !hit && !view.way_valid && !take_empty && !take_victim) begin
        outcome_o.result = DirWaitWay;
      end else begin
        outcome_o.result        = DirStarted;
        outcome_o.found_state   = found_state;
        outcome_o.found_holders = found_holders;
        if (hit) begin
          outcome_o.way_valid = 1'b1;
          outcome_o.way       = hit_way;
        end else if (view.way_valid) begin
          outcome_o.way_valid = 1'b1;
          outcome_o.way       = view.way;
        end else if (take_empty) begin
          outcome_o.way_valid = 1'b1;
          outcome_o.way       = lowest_way(empty_free);
        end else if (take_victim) begin
          outcome_o.way_valid = 1'b1;
          outcome_o.way = victim_way;
          outcome_o.victim_valid = 1'b1;
          outcome_o.victim = entry_line(victim_payload.tag, op_i.set, count_log2_i, index_i);
          outcome_o.found_state = victim_payload.state;
          outcome_o.found_holders = victim_payload.holders;
        end

        // Probes
        if (take_victim) begin
          outcome_o.probe_mask       = victim_mask;
          outcome_o.probe_invalidate = 1'b1;
        end else if (!view.recovery) begin
          unique case (view.kind)
            KindGets: begin
              if ((found_state == DirOwned) && !owner_is_requester) begin
                outcome_o.probe_mask = owner_bit;
              end
            end
            KindGetm: begin
              outcome_o.probe_invalidate = 1'b1;
              if (found_state == DirShared) begin
                outcome_o.probe_mask = found_holders & ~requester_bit;
              end else if ((found_state == DirOwned) && !owner_is_requester) begin
                outcome_o.probe_mask = owner_bit;
              end
            end
            KindRead: begin
              if (found_state == DirOwned) begin
                outcome_o.probe_mask = owner_bit;
              end
            end
            KindWrite: begin
              outcome_o.probe_invalidate = 1'b1;
              if (found_state == DirShared) begin
                outcome_o.probe_mask = found_holders;
              end else if (found_state == DirOwned) begin
                outcome_o.probe_mask = owner_bit;
              end
            end
            default: begin
            end
          endcase
        end

        // Grant and PUTM
        if (view.kind == KindGets) begin
          outcome_o.grant = (!hit || owner_is_requester) ? GrantExclusive : GrantShared;
        end else if (view.kind == KindGetm) begin
          outcome_o.grant = GrantModified;
        end
        outcome_o.putm_write = view.recovery || owner_is_requester;

        chain_o.hold         = outcome_o.way_valid;
        chain_o.way          = outcome_o.way;
        chain_o.victim_tail  = outcome_o.victim_valid;
        chain_o.victim       = outcome_o.victim;
        eviction_o           = outcome_o.victim_valid;
        putm_stale_o         = (view.kind == KindPutm) && !outcome_o.putm_write;
      end
    end

    if (!op_i.valid) begin
      write_o.valid = 1'b0;
      error_o.valid = 1'b0;
      eviction_o    = 1'b0;
      putm_stale_o  = 1'b0;
    end
  end

endmodule
