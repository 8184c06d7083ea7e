// T2 of the tag pipe: line state decode or tag compare, event rule and nack decision.
module scn_tag_decode
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter int unsigned Bank = 0
) (
    input logic                   valid_i,
    input requester_e             requester_i,
    input bank_req_t              req_i,
    input logic       [TileW-1:0] tile_id_i,

    // Tag set as seen by this op
    input tag_payload_t [NumWays-1:0] payload_i,
    input logic         [NumWays-1:0] poison_i,
    input logic         [NumWays-1:0] match_i,    // tag compare, taken in T1

    // Counter adds of this bank in D1 and D2
    input logic [1:0]                   pending_add_valid_i,
    input logic [1:0][CounterSlotW-1:0] pending_add_slot_i,

    // Event unit answers, same cycle
    input logic                    slot_grant_i,
    input logic                    slot_none_free_i,
    input logic [CounterSlotW-1:0] slot_granted_i,
    input logic                    busy_i,            // asked in T1
    input logic                    xfer_grant_i,
    input logic                    follow_grant_i,
    input logic                    follow_pending_i,  // a follow-on record of this line waits
    input logic                    drop_ready_i,      // the bank's last drop is done
    input logic                    dropped_i,         // this line's slot, if any, is freed

    // Miss unit view and replacement state of the set
    input mshr_view_t [MshrsPerBank-1:0] mshr_i,
    input logic                          wb_free_i,
    input logic       [        TagW-1:0] wb_tag_i,
    input logic       [    BankSetW-1:0] wb_set_i,
    input logic       [        WayW-1:0] wb_way_i,
    input logic       [     NumWays-1:0] blocked_i,
    input logic       [       PlruW-1:0] plru_i,

    // Event unit claims
    output logic                             slot_claim_o,
    output logic          [      PaddrW-1:0] slot_line_o,
    output logic                             xfer_claim_o,
    output logic                             slot_free_o,
    output logic          [CounterSlotW-1:0] slot_freed_o,
    output logic                             slot_drop_o,      // free by set and way
    output logic                             drop_waits_o,     // last drop not yet used
    output logic                             slot_denied_o,
    output logic                             follow_claim_o,   // core queue op
    output logic                             follow_push_o,
    output queue_follow_t                    follow_record_o,
    output logic                             follow_release_o, // NI-in entry left unused

    // Miss unit claim and replacement update
    output logic                    claim_o,
    output miss_claim_t             claim_info_o,
    output logic                    touch_o,
    output logic        [PlruW-1:0] plru_o,

    // Outcome
    output logic                    nack_o,
    output data_op_t                data_op_o,
    output tag_payload_t            meta_o,
    output logic                    change_o,   // way_o takes meta_o
    output logic                    heal_o,     // a walk rewrites an uncorrectable entry
    output logic         [WayW-1:0] way_o,

    // Core op refused here, logged as a local access
    output logic              refused_o,
    output logic [PaddrW-1:0] refused_addr_o
);

  localparam int unsigned WordBytes = WordW / 8;
  localparam int unsigned WindowLowW = TagW - TileW - 1;

  // WAY SELECTION
  logic         [NumWays-1:0] match;
  logic                       hit;
  logic                       any_poison;
  logic         [   WayW-1:0] hit_way;
  logic         [   WayW-1:0] way;
  tag_payload_t               current;
  logic                       current_poison;

  if (Spm) begin : g_no_compare
    assign match   = '0;
    assign hit_way = '0;
    logic unused_match;
    assign unused_match = ^match_i;
  end else begin : g_compare
    assign match = match_i;

    always_comb begin
      hit_way = '0;
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (match[w]) begin
          hit_way |= WayW'(w);
        end
      end
    end
  end

  assign hit = |match;
  assign any_poison = |poison_i;

  // MISS DECISION
  // A cached core op that misses, or finds the EVICTING way of a line with an open MSHR, goes to the
  // bank's MSHRs. Locked and EVICTING ways are never victims.
  logic                    victim_found;
  logic [        WayW-1:0] victim_way;
  logic [     NumWays-1:0] victim_onehot;
  logic [        WayW-1:0] touch_way;
  logic [MshrsPerBank-1:0] mshr_match;
  logic [MshrsPerBank-1:0] mshr_free;
  logic [    MshrSelW-1:0] match_sel;
  logic [    MshrSelW-1:0] free_sel;
  logic                    uncached_store_busy;
  logic                    allocate;

  always_comb begin
    match_sel = '0;
    free_sel = '0;
    uncached_store_busy = 1'b0;
    for (int m = MshrsPerBank - 1; m >= 0; m--) begin
      mshr_match[m] = mshr_i[m].valid && (mshr_i[m].tag == req_i.tag)
          && (mshr_i[m].bank_set == req_i.bank_set);
      mshr_free[m] = !mshr_i[m].valid;
      if (mshr_match[m]) begin
        match_sel = MshrSelW'(m);
      end
      if (mshr_free[m]) begin
        free_sel = MshrSelW'(m);
      end
      if (mshr_i[m].valid && mshr_i[m].uncached && mshr_i[m].write) begin
        uncached_store_busy = 1'b1;
      end
    end
  end

  if (Spm) begin : g_no_replace
    assign victim_found = 1'b0;
    assign victim_way = '0;
    assign victim_onehot = '0;
    assign plru_o = plru_i;
    logic unused_replace;
    assign unused_replace = ^{wb_free_i, blocked_i, touch_way};
  end else begin : g_replace
    scn_miss_replace u_replace (
        .payload_i      (payload_i),
        .blocked_i      (blocked_i),
        .wb_free_i      (wb_free_i),
        .plru_i         (plru_i),
        .found_o        (victim_found),
        .victim_o       (victim_way),
        .victim_onehot_o(victim_onehot),
        .touch_way_i    (touch_way),
        .plru_o         (plru_o)
    );
  end

  assign allocate = !hit && !(|mshr_match) && (|mshr_free) && victim_found;

  // Line still in the bank's write-back line
  logic wb_match;

  assign wb_match = !wb_free_i && (wb_tag_i == req_i.tag) && (wb_set_i == req_i.bank_set);

  // Named way held by a refill or a copy-out
  logic way_held;

  if (Spm) begin : g_no_hold
    assign way_held = 1'b0;
    logic unused_hold;
    assign unused_hold = ^wb_way_i;
  end else begin : g_hold
    always_comb begin
      way_held = !wb_free_i && (wb_set_i == req_i.bank_set) && (wb_way_i == req_i.way);
      for (int m = 0; m < MshrsPerBank; m++) begin
        if (mshr_i[m].valid && !mshr_i[m].uncached && (mshr_i[m].bank_set == req_i.bank_set)
            && (mshr_i[m].way == req_i.way)) begin
          way_held = 1'b1;
        end
      end
    end
  end

  assign way = req_i.uncached ? '0 : req_i.cached ? (allocate ? victim_way : hit_way) : req_i.way;
  assign touch_way = way;

  // The way of a cached op one-hot, so its entry is picked by an and-or behind the miss decision
  logic         [NumWays-1:0] way_onehot;
  tag_payload_t               chosen;

  always_comb begin
    if (req_i.uncached) begin
      way_onehot = NumWays'(1);
    end else if (allocate) begin
      way_onehot = victim_onehot;
    end else begin
      way_onehot = hit ? match : NumWays'(1);
    end
    chosen = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      chosen |= way_onehot[w] ? payload_i[w] : '0;
    end
  end

  // Every other op names its way, and the rules of locked lines read that entry directly, so they
  // do not wait for the miss decision.
  tag_payload_t named;
  logic         named_poison;
  logic         by_address;

  assign named = payload_i[req_i.way];
  assign named_poison = poison_i[req_i.way];
  assign by_address = req_i.cached || req_i.uncached;
  assign current = by_address ? chosen : named;
  assign current_poison = by_address ? |(poison_i & way_onehot) : named_poison;

  // STORE SHAPE
  logic          [   CommandArgs-1:0] args_full;
  logic          [   CommandArgs-1:0] args_after;
  logic                               row_full;
  logic                               value_touched;
  logic                               value_full;
  logic                               set_touched;
  logic                               alias_word_ok;
  line_state_e                        alias_state;
  logic          [QueueSizeCodeW-1:0] alias_size_code;
  logic                               alias_size_bad;
  // Only the slot field is read here
  /* verilator lint_off UNUSEDSIGNAL */
  counter_meta_t                      counter_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned arg = 0; arg < CommandArgs; arg++) begin
      args_full[arg] = &req_i.strb[arg*WordBytes+:WordBytes];
    end
  end

  assign args_after = named.tag[CommandArgs-1:0] | args_full;
  assign row_full = &req_i.strb;
  assign value_touched = |req_i.strb[CounterValueWord*WordBytes+:WordBytes];
  assign value_full = &req_i.strb[CounterValueWord*WordBytes+:WordBytes];
  assign set_touched = |req_i.strb[CounterSetWord*WordBytes+:WordBytes];
  // Control alias store: exactly one whole word
  logic [WordsPerRow-1:0] alias_word;
  logic [      WordW-1:0] alias_value;

  always_comb begin
    alias_value = '0;
    for (int unsigned word = 0; word < WordsPerRow; word++) begin
      alias_word[word] = (req_i.strb == (RowBytes'({WordBytes{1'b1}}) << (word * WordBytes)));
      if (alias_word[word]) begin
        alias_value |= req_i.data[word*WordW+:WordW];
      end
    end
  end

  assign alias_word_ok = |alias_word;
  assign alias_state = line_state_e'(alias_value[StateW-1:0]);
  assign alias_size_code = alias_value[StateW+:QueueSizeCodeW];
  assign alias_size_bad = (alias_state == StQueue) && (alias_size_code > QueueSizeCodeW'(QueueSizeCodeMax));
  assign counter_meta = counter_meta_t'(named.tag);

  // QUEUE RULE
  queue_meta_t queue_meta;
  data_op_e    queue_op;
  bank_resp_e  queue_resp;
  queue_meta_t queue_next;
  logic        queue_follow;
  logic        queue_full;
  logic        queue_parked;
  logic        queue_follows;  // a follow-on record of the line waits
  logic        queue_reserved;

  assign queue_meta = queue_meta_t'(named.tag);
  assign queue_parked = (named.state == StQueue) && (queue_meta.count < 0);
  assign queue_follows = (named.state == StQueue) && follow_pending_i;
  assign queue_reserved = (requester_i == ReqNiIn) && !req_i.rtag[NiInReplyTagBit]
      && req_i.rtag[NiInQueueTagBit];

  scn_queue_rule u_queue (
      .requester_i(requester_i),
      .req_i      (req_i),
      .meta_i     (queue_meta),
      .line_i     (slot_line_o),
      .op_o       (queue_op),
      .resp_o     (queue_resp),
      .meta_o     (queue_next),
      .follow_o   (queue_follow),
      .full_o     (queue_full),
      .record_o   (follow_record_o)
  );

  // LINE ADDRESS, own window
  assign slot_line_o = {
    1'b1, tile_id_i, 1'b0, req_i.tag[WindowLowW-1:0], req_i.bank_set, BankW'(Bank), LineOffsetW'(0)
  };

  // BUSY SLOT
  logic slot_busy;

  assign slot_busy = busy_i
      || (pending_add_valid_i[0] && (pending_add_slot_i[0] == counter_meta.slot))
      || (pending_add_valid_i[1] && (pending_add_slot_i[1] == counter_meta.slot));

  // RULES
  data_op_e    op;
  bank_resp_e  resp;
  logic [RowBytes-1:0] strb;
  logic [RowW-1:0] data;
  tag_payload_t next;
  logic nack;
  logic core;
  logic follow;
  logic claim;
  logic claim_alloc;
  logic divert;     // the answer comes from the miss unit later
  logic touch;
  logic claim_maint;
  maint_op_e maint_code;

  assign maint_code = maint_op_e'(req_i.data[StateW-1:0]);

  assign core = (requester_i == ReqCore);

  always_comb begin
    op = DopNone;
    resp = BrspOkay;
    strb = req_i.strb;
    data = req_i.data;
    next = current;
    nack = 1'b0;
    slot_claim_o = 1'b0;
    xfer_claim_o = 1'b0;
    slot_free_o = 1'b0;
    slot_drop_o = 1'b0;
    drop_waits_o = 1'b0;
    slot_denied_o = 1'b0;
    follow_claim_o = 1'b0;
    follow = 1'b0;
    claim = 1'b0;
    claim_alloc = 1'b0;
    divert = 1'b0;
    touch = 1'b0;
    claim_maint = 1'b0;

    if (req_i.uncached) begin
      // Non-cacheable DRAM beat: one MSHR, one per line, one store per bank
      if (Spm || !(req_i.op inside {BopRead, BopWrite})) begin
        resp = BrspError;
      end else if ((|mshr_match) || !(|mshr_free)
                   || ((req_i.op == BopWrite) && uncached_store_busy)) begin
        nack = 1'b1;
      end else begin
        claim = 1'b1;
        claim_alloc = 1'b1;
        divert = 1'b1;
      end

    end else if ((requester_i == ReqMiss) && (req_i.op == BopEvictRead)) begin
      op = DopRead;

    end else if ((requester_i == ReqMiss) && (req_i.op == BopMaint)
                 && (maint_code inside {MaintClean, MaintInvalidate, MaintCleanInvalidate})) begin
      // Clean and invalidate: absent, locked and unreadable lines are left alone. A line on its way
      // between memory and the set, in an MSHR or in the write-back line, is retried until it lands.
      if (req_i.cached && ((|mshr_match) || wb_match)) begin
        resp = BrspError;
      end else if ((req_i.cached && !hit) || current_poison
          || !(current.state inside {StClean, StDirty, StEvicting})) begin
        op = DopNone;
      end else if (current.state == StEvicting) begin
        resp = BrspError;
      end else if ((current.state == StDirty) && (maint_code != MaintInvalidate)) begin
        if (wb_free_i) begin
          claim = 1'b1;
          claim_maint = 1'b1;
          next.state = StEvicting;
        end else begin
          resp = BrspError;
        end
      end else if (maint_code != MaintClean) begin
        next.state = StInvalid;
        next.tag   = '0;
      end

    end else if ((requester_i == ReqMiss) && (req_i.op == BopFill) && req_i.owner[FillStateBit]) begin
      // End of a clean
      if (req_i.owner[FillDropBit]) begin
        next.state = StInvalid;
        next.tag   = '0;
      end else begin
        next.state = StClean;
      end

    end else if ((requester_i == ReqMiss) && (req_i.op == BopFill)) begin
      if (req_i.owner[FillDropBit]) begin
        next.state = StInvalid;
        next.tag   = '0;
      end else begin
        op = DopWrite;
        if (req_i.row) begin
          next.state = req_i.owner[FillDirtyBit] ? StDirty : StClean;
          next.tag = req_i.tag;
          touch = 1'b1;
        end
      end

    end else if ((req_i.op == BopMaint) && named_poison && way_held) begin
      // A walk must not rewrite an unreadable entry that a refill or copy-out will still write, or the
      // way would have two owners. The retry finds it once the miss unit lets the way go.
      resp = BrspError;

    end else if ((req_i.op == BopMaint) && named_poison && !dropped_i
                 && (maint_code inside {MaintLock, MaintUnlock})) begin
      // The entry may have been a COUNTER line, so its slot is freed by set and way first. The
      // walk's retry rewrites the entry once the event unit has done so.
      resp = BrspError;
      slot_drop_o = drop_ready_i;
      drop_waits_o = !drop_ready_i;

    end else if (req_i.op == BopMaint) begin
      // Region walk by set and way: never nacked, a refused line is retried by the walk
      unique case (maint_op_e'(req_i.data[StateW-1:0]))
        MaintLock: begin
          if (named_poison) begin
            next.state = StScratchpad;
            next.tag = '0;
            op = DopZero;
          end else if ((named.state == StDirty) && !Spm) begin
            // Written back and dropped, so a core store cannot make the line DIRTY again before the
            // walk's retry. Allocation into the way is blocked, so the retry finds it INVALID.
            resp = BrspError;
            if (wb_free_i) begin
              claim = 1'b1;
              claim_maint = 1'b1;
              next.state = StEvicting;
            end
          end else if (named.state inside {StDirty, StEvicting}) begin
            resp = BrspError;
          end else if (queue_parked || queue_follows) begin
            resp = BrspError;
          end else if ((named.state == StCounter) && slot_busy) begin
            resp = BrspError;
          end else begin
            slot_free_o = (named.state == StCounter);
            next.state = StScratchpad;
            next.tag = '0;
            op = DopZero;
          end
        end

        MaintUnlock: begin
          if (named_poison) begin
            next.state = StInvalid;
            next.tag   = '0;
          end else if (((named.state == StCounter) && slot_busy) || queue_parked || queue_follows) begin
            resp = BrspError;
          end else if (state_locked(named.state)) begin
            slot_free_o = (named.state == StCounter);
            next.state = StInvalid;
            next.tag = '0;
          end
        end

        default: begin
          resp = BrspError;
        end
      endcase

    end else if (req_i.cached) begin
      // Cached op
      if (Spm || !(req_i.op inside {BopRead, BopWrite})) begin
        resp = BrspError;
      end else if (any_poison) begin
        resp = BrspEcc;
      end else if (!core) begin
        if (!hit || (current.state == StEvicting)) begin
          resp = BrspMiss;
        end else if (req_i.op == BopRead) begin
          op = DopRead;
        end else begin
          op = row_full ? DopWrite : DopMerge;
          next.state = StDirty;
        end
      end else if (hit && (current.state inside {StClean, StDirty})) begin
        if (req_i.op == BopRead) begin
          op = DopRead;
        end else begin
          op = row_full ? DopWrite : DopMerge;
          next.state = StDirty;
        end
        touch = 1'b1;
      end else if (|mshr_match) begin
        // Secondary miss: a store merges unless a load waits, a load waits for the refill
        if (!mshr_i[match_sel].open || mshr_i[match_sel].uncached
            || ((req_i.op == BopWrite) && mshr_i[match_sel].loads)) begin
          nack = 1'b1;
        end else begin
          claim  = 1'b1;
          divert = (req_i.op == BopRead);
        end
      end else if (hit && (current.state == StEvicting)) begin
        nack = 1'b1;
      end else if (!hit) begin
        if (allocate) begin
          claim = 1'b1;
          claim_alloc = 1'b1;
          divert = (req_i.op == BopRead);
          touch = 1'b1;
          // The victim is reserved under EVICTING until its fill; an empty way takes the new tag
          // so that no stale tag can match.
          next.state = StEvicting;
          if (current.state == StInvalid) begin
            next.tag = req_i.tag;
          end
        end else begin
          nack = 1'b1;
        end
      end

    end else if (named_poison) begin
      resp = BrspEcc;

    end else if (!state_locked(named.state)) begin
      resp = BrspError;

    end else begin
      // Locked op
      unique case (req_i.op)
        BopRead: begin
          op = DopRead;
        end

        BopWrite: begin
          unique case (named.state)
            StScratchpad: begin
              op = row_full ? DopWrite : DopMerge;
            end

            StCommand: begin
              if (!core) begin
                resp = BrspError;
              end else if (req_i.row) begin
                op = row_full ? DopWrite : DopMerge;
              end else if (&args_after) begin
                // The fourth argument fires, so it needs a transfer slot now.
                xfer_claim_o = 1'b1;
                if (xfer_grant_i) begin
                  op = DopCommand;
                  next.tag[CommandArgs-1:0] = '0;
                end else begin
                  nack = 1'b1;
                end
              end else begin
                op = DopMerge;
                next.tag[CommandArgs-1:0] = args_after;
              end
            end

            StQueue: begin
              op   = queue_op;
              resp = queue_resp;
              if (queue_follow && core) begin
                // A core queue op needs its follow-on entry now, or it retries.
                follow_claim_o = 1'b1;
                if (follow_grant_i) begin
                  follow   = 1'b1;
                  next.tag = TagW'(queue_next);
                end else begin
                  nack = 1'b1;
                end
              end else if (queue_follow) begin
                follow   = 1'b1;
                next.tag = TagW'(queue_next);
              end
            end

            StCounter: begin
              if (req_i.row) begin
                op = row_full ? DopWrite : DopMerge;
              end else if (value_touched && (!value_full || set_touched)) begin
                resp = BrspError;
              end else if (value_touched) begin
                op = DopAdd;
              end else if (set_touched) begin
                // The set word also overwrites the value, so its bytes are copied to word 0.
                op = DopMerge;
                strb[CounterValueWord*WordBytes+:WordBytes] =
                    req_i.strb[CounterSetWord*WordBytes+:WordBytes];
                data[CounterValueWord*WordW+:WordW] = req_i.data[CounterSetWord*WordW+:WordW];
              end else begin
                op = DopMerge;
              end
            end

            default: begin
              resp = BrspError;
            end
          endcase
        end

        BopAckAdd: begin
          if ((named.state == StCounter) && !req_i.row) begin
            op   = DopAdd;
            strb = RowBytes'({WordBytes{1'b1}}) << (CounterValueWord * WordBytes);
            // A failure acknowledgment adds zero and marks the counter
            if (req_i.data[CounterSetWord*WordW]) begin
              next.tag = TagW'(counter_meta_t
'{unused: counter_meta.unused, sticky_error: 1'b1, slot: counter_meta.slot}
              );
            end
          end else begin
            resp = BrspError;
          end
        end

        BopCtrlRead: begin
          if (core) begin
            op = DopMeta;
          end else begin
            resp = BrspError;
          end
        end

        BopCtrlWrite: begin
          if (!core || !alias_word_ok || !state_locked(alias_state) || alias_size_bad) begin
            resp = BrspError;
          end else if ((named.state == StCounter) && (alias_state == StCounter)) begin
            op = DopNone;
          end else if ((named.state == StCounter) && slot_busy) begin
            nack = 1'b1;
          end else if (queue_parked && (alias_state != StQueue)) begin
            // Parked reads are finished requests that only the queue can answer.
            resp = BrspError;
          end else if (queue_follows) begin
            nack = 1'b1;
          end else if (alias_state == StCounter) begin
            slot_claim_o = 1'b1;
            if (slot_grant_i) begin
              next.state = StCounter;
              next.tag   = TagW'(slot_granted_i);
            end else if (slot_none_free_i) begin
              resp = BrspError;
              slot_denied_o = 1'b1;
            end else begin
              // Another bank won the allocator this cycle.
              nack = 1'b1;
            end
          end else begin
            slot_free_o = (named.state == StCounter);
            next.state = alias_state;
            next.tag = '0;
            if (alias_state == StQueue) begin
              next.tag = TagW'(queue_meta_t
'{unused: '0, size_code: alias_size_code, count: '0, head: '0}
              );
            end
            if (alias_state == StScratchpad) begin
              op = DopZero;
            end
          end
        end

        default: begin
          resp = BrspError;
        end
      endcase
    end

    if (!valid_i || nack) begin
      claim = 1'b0;
      touch = 1'b0;
    end

    if (!valid_i) begin
      nack = 1'b0;
      slot_claim_o = 1'b0;
      xfer_claim_o = 1'b0;
      slot_free_o = 1'b0;
      slot_drop_o = 1'b0;
      drop_waits_o = 1'b0;
      slot_denied_o = 1'b0;
      follow_claim_o = 1'b0;
      follow = 1'b0;
    end
  end

  // A queue write from NI-in holds a follow-on entry, which it gives back unless it used it.
  assign follow_push_o = follow && !nack;
  assign follow_release_o = valid_i && queue_reserved && !follow_push_o;


  assign nack_o = nack;
  assign claim_o = claim;
  assign touch_o = touch;

  // A lock's write-back ends INVALID like a clean and invalidate
  logic maint_drop;

  assign maint_drop = (req_i.op == BopMaint) && (maint_code inside {MaintCleanInvalidate, MaintLock});

  always_comb begin
    claim_info_o            = '0;
    claim_info_o.maint      = claim_maint;
    claim_info_o.drop       = maint_drop;
    claim_info_o.alloc      = claim_alloc;
    claim_info_o.uncached   = req_i.uncached;
    claim_info_o.write      = (req_i.op == BopWrite);
    claim_info_o.mshr       = claim_alloc ? free_sel : match_sel;
    claim_info_o.victim_way = claim_maint ? way : victim_way;
    claim_info_o.victim     = current;
    claim_info_o.tag        = req_i.tag;
    claim_info_o.bank_set   = req_i.bank_set;
    claim_info_o.row        = req_i.row;
    claim_info_o.strb       = req_i.strb;
    claim_info_o.data       = req_i.data;
    claim_info_o.rtag       = req_i.rtag;
  end
  assign slot_freed_o = counter_meta.slot;
  assign meta_o = next;
  assign way_o = way;
  // The row 1 fill of a refill writes its way's entry from the MSHR's tag, so an entry that turned bad
  // under the refill is written good. Only the refill may change a way it holds.
  logic fill_heal;

  assign fill_heal = (requester_i == ReqMiss) && (req_i.op == BopFill) && !req_i.owner[FillStateBit]
      && req_i.row && named_poison;
  assign heal_o = valid_i && (fill_heal || ((req_i.op == BopMaint)
      && (maint_code inside {MaintLock, MaintUnlock}) && current_poison && (resp == BrspOkay)));
  assign change_o = valid_i && !nack && (next != current);

  // REFUSAL
  // A full queue and a denied counter slot answer SLVERR without a local access entry.
  assign refused_o = valid_i && core && !nack && (req_i.op != BopMaint) && (resp == BrspError)
      && !slot_denied_o && !(queue_full && (req_i.op == BopWrite) && (named.state == StQueue) && !by_address);
  assign refused_addr_o = {
    !req_i.cached, req_i.tag, req_i.bank_set, BankW'(Bank), req_i.row, req_i.offset
  };

  assign data_op_o = '{
          op: op,
          requester: divert ? ReqMiss : requester_i,
          rtag: req_i.rtag,
          resp: divert ? BrspMiss : resp,
          half_addr: {req_i.bank_set, way},
          row: req_i.row,
          strb: strb,
          data: data,
          slot: counter_meta.slot,
          owner: req_i.owner,
          domain: '0,  // the tag pipe's error source domain
          tile: req_i.tile
      };

endmodule
