// Tag and line state pipeline of one bank: X address, T1 read and correct, T2 decide, D1 write.
module scn_tag_pipe
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter int unsigned Bank = 0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             data_ready_i, // data bank initialisation done

    scn_bank_port_if.pipe port,
    scn_data_pipe_if.tag  data_pipe,
    scn_event_if.pipe     event_port,
    scn_miss_bank_if.pipe miss,
    scn_err_if.reporter   err,
    scn_scrub_if.pipe     scrub
);

  localparam int unsigned SetIndexW = (SetsPerBank > 1) ? BankSetW : 1;
  localparam line_state_e InitState = Spm ? StScratchpad : StInvalid;

  typedef logic [BankSetW-1:0] bank_set_t;

  // INITIALISATION WALK
  logic      walking;
  bank_set_t walk_set;
  logic      ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walking  <= 1'b1;
      walk_set <= '0;
      ready    <= 1'b0;
    end else begin
      if (walking) begin
        walk_set <= walk_set + 1'b1;
        if (walk_set == bank_set_t'(SetsPerBank - 1)) begin
          walking <= 1'b0;
        end
      end
      ready <= !walking && data_ready_i;
    end
  end

  assign port.ready = ready;

  // PATROL SCRUBBER
  logic                      scrub_grant;
  logic      [HalfAddrW-1:0] scrub_half_addr;
  logic                      scrub_row;
  bank_req_t                 scrub_req;

  scn_scrubber u_scrubber (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (scrub.enable && ready),
      .interval_i (scrub.interval),
      .resume_i   (scrub.resume),
      .grant_i    (scrub_grant),
      .request_o  (port.scrub_request),
      .half_addr_o(scrub_half_addr),
      .row_o      (scrub_row),
      .parked_o   (scrub.parked)
  );

  assign scrub_grant = port.scrub_grant;
  assign port.scrub_row = scrub_row;
  assign scrub.checked = scrub_grant;

  always_comb begin
    scrub_req          = '0;
    scrub_req.op       = BopRead;
    scrub_req.way      = scrub_half_addr[WayW-1:0];
    scrub_req.bank_set = scrub_half_addr[HalfAddrW-1:WayW];
    scrub_req.row      = scrub_row;
  end

  // TAG RAM
  logic                 ram_we;
  logic [SetIndexW-1:0] ram_waddr;
  logic [  TagSetW-1:0] ram_wdata;
  logic [  TagSetW-1:0] ram_rdata;
  logic [  TagSetW-1:0] write_code;

  scn_ram_1r1w #(
      .Depth(SetsPerBank),
      .Width(TagSetW)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .re_i   (port.grant || scrub_grant),
      .raddr_i(SetIndexW'(scrub_grant ? scrub_req.bank_set : port.grant_req.bank_set)),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // X TO T1
  // A scrub check is never nacked, so a core nack does not drop it.
  logic       nack;
  logic       t1_valid;
  logic       t1_scrub;
  requester_e t1_requester;
  bank_req_t  t1_req;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t1_valid <= 1'b0;
      t1_scrub <= 1'b0;
    end else begin
      t1_valid <= (port.grant && !(nack && (port.grant_requester == ReqCore))) || scrub_grant;
      t1_scrub <= scrub_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port.grant || scrub_grant) begin
      t1_requester <= port.grant_requester;
      t1_req       <= scrub_grant ? scrub_req : port.grant_req;
    end
  end

  // The miss unit decodes its reconfiguration block for this set and registers it for T2.
  assign miss.blocked_set = t1_req.bank_set;

  // T1 CORRECTION
  tag_payload_t [NumWays-1:0] read_payload;
  logic         [NumWays-1:0] read_corrected;
  logic         [NumWays-1:0] read_uncorrectable;

  for (genvar w = 0; w < NumWays; w++) begin : g_decode
    logic [TagEntryW-1:0] entry;

    assign entry = ram_rdata[w*TagEntryW+:TagEntryW];

    scn_secded_decode #(
        .DataW (TagPayloadW),
        .CheckW(TagEccW)
    ) u_decode (
        .data_i         (entry[TagPayloadW-1:0]),
        .check_i        (entry[TagPayloadW+:TagEccW]),
        .data_o         (read_payload[w]),
        .corrected_o    (read_corrected[w]),
        .uncorrectable_o(read_uncorrectable[w])
    );
  end

  // T1 BYPASS
  // The op in D1 writes this cycle and the op that wrote last cycle did so while this one read
  // the RAM, so both are newer than the RAM word.
  logic                       d1_write;
  bank_set_t                  d1_set;
  tag_payload_t [NumWays-1:0] d1_payload;
  logic         [NumWays-1:0] d1_poison;
  logic                       last_write;
  bank_set_t                  last_set;
  tag_payload_t [NumWays-1:0] last_payload;
  logic         [NumWays-1:0] last_poison;

  tag_payload_t [NumWays-1:0] t1_payload;
  logic         [NumWays-1:0] t1_poison;
  logic         [NumWays-1:0] t1_corrected_ways;
  logic                       t1_corrected;
  logic                       t1_uncorrectable;

  always_comb begin
    if (d1_write && (d1_set == t1_req.bank_set)) begin
      t1_payload = d1_payload;
      t1_poison = d1_poison;
      t1_corrected_ways = '0;
      t1_uncorrectable = 1'b0;
    end else if (last_write && (last_set == t1_req.bank_set)) begin
      t1_payload = last_payload;
      t1_poison = last_poison;
      t1_corrected_ways = '0;
      t1_uncorrectable = 1'b0;
    end else begin
      t1_payload = read_payload;
      t1_poison = read_uncorrectable;
      t1_corrected_ways = read_corrected;
      t1_uncorrectable = |read_uncorrectable;
    end
  end

  assign t1_corrected = |t1_corrected_ways;

  // T1 TAG COMPARE
  // Compared against the set as T1 sees it. In T2 only the way that the op ahead writes can differ, and
  // that op's set is compared here too.
  logic [NumWays-1:0] t1_match;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      t1_match[w] = (t1_payload[w].state inside {StClean, StDirty, StEvicting})
          && (t1_payload[w].tag == t1_req.tag);
    end
  end

  // T1 BUSY QUERY
  // Asked for the slot of the named way as T1 sees it and registered for T2. Only this bank's adds make
  // a slot busy, and T2 checks those itself, so the answer can only be stale toward idle. A set the op
  // ahead writes may hold another slot by T2, so it counts as busy.
  assign event_port.busy_slot = CounterSlotW'(t1_payload[t1_req.way].tag);

  // T1 TO T2
  logic                       t2_valid;
  logic                       t2_scrub;
  requester_e                 t2_requester;
  bank_req_t                  t2_req;
  tag_payload_t [NumWays-1:0] t2_read_payload;
  logic         [NumWays-1:0] t2_read_poison;
  logic         [NumWays-1:0] t2_corrected_ways;
  logic                       t2_read_corrected;
  logic                       t2_read_uncorrectable;
  logic         [NumWays-1:0] t2_read_match;
  logic                       t2_same_set;
  logic                       t2_read_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t2_valid <= 1'b0;
      t2_scrub <= 1'b0;
    end else begin
      t2_valid <= t1_valid && !(nack && (t1_requester == ReqCore) && !t1_scrub);
      t2_scrub <= t1_valid && t1_scrub;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid) begin
      t2_requester          <= t1_requester;
      t2_req                <= t1_req;
      t2_read_payload       <= t1_payload;
      t2_read_poison        <= t1_poison;
      t2_corrected_ways     <= t1_corrected_ways;
      t2_read_corrected     <= t1_corrected;
      t2_read_uncorrectable <= t1_uncorrectable;
      t2_read_match         <= t1_match;
      t2_same_set           <= t1_req.bank_set == t2_req.bank_set;
      t2_read_busy          <= event_port.busy;
    end
  end

  // T2 BYPASS
  // The op ahead was in T2 while this one was in T1 and writes its set now.
  tag_payload_t [NumWays-1:0] t2_payload;
  logic         [NumWays-1:0] t2_poison;
  logic                       t2_corrected;
  logic                       t2_uncorrectable;
  logic                       t2_bypass;
  logic         [NumWays-1:0] t2_match;
  tag_payload_t               d1_meta;
  logic         [   WayW-1:0] d1_way;

  assign t2_bypass = d1_write && t2_same_set;

  always_comb begin
    t2_match = t2_read_match;
    if (t2_bypass) begin
      t2_match[d1_way] = (d1_meta.state inside {StClean, StDirty, StEvicting})
          && (d1_meta.tag == t2_req.tag);
    end
  end
  assign t2_payload = t2_bypass ? d1_payload : t2_read_payload;
  assign t2_poison = t2_bypass ? d1_poison : t2_read_poison;
  assign t2_corrected = !t2_bypass && t2_read_corrected;
  assign t2_uncorrectable = !t2_bypass && t2_read_uncorrectable;

  // REPLACEMENT STATE
  // Flops, because a touch in T2 must be seen by the next op of the set in T2.
  logic [PlruW-1:0] plru_q       [SetsPerBank];
  logic [PlruW-1:0] t2_plru_next;
  logic             t2_touch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < SetsPerBank; set++) begin
        plru_q[set] <= '0;
      end
    end else if (t2_valid && t2_touch) begin
      plru_q[SetIndexW'(t2_req.bank_set)] <= t2_plru_next;
    end
  end


  // T2 DECODE
  logic                            d1_add;
  logic         [CounterSlotW-1:0] d1_add_slot;
  logic                            d2_add;
  logic         [CounterSlotW-1:0] d2_add_slot;
  data_op_t                        t2_op;
  tag_payload_t                    t2_meta;
  logic                            t2_change;
  logic         [        WayW-1:0] t2_way;
  logic                            t2_heal;
  logic                            t2_slot_free;
  logic         [CounterSlotW-1:0] t2_slot_freed;
  logic                            t2_slot_drop;
  logic                            t2_drop_ready;
  logic                            t2_dropped;
  logic                            t2_drop_waits;
  logic                            t2_slot_denied;
  logic                            t2_refused;
  logic         [      PaddrW-1:0] t2_refused_addr;

  scn_tag_decode #(
      .Spm (Spm),
      .Bank(Bank)
  ) u_decode (
      .valid_i            (t2_valid && !t2_scrub),
      .requester_i        (t2_requester),
      .req_i              (t2_req),
      .tile_id_i          (tile_id_i),
      .payload_i          (t2_payload),
      .match_i            (t2_match),
      .poison_i           (t2_poison),
      .pending_add_valid_i({d2_add, d1_add}),
      .pending_add_slot_i ({d2_add_slot, d1_add_slot}),
      .slot_grant_i       (event_port.slot_grant),
      .slot_none_free_i   (event_port.slot_none_free),
      .slot_granted_i     (event_port.slot_granted),
      .busy_i             (t2_read_busy || t2_bypass),
      .xfer_grant_i       (event_port.xfer_grant),
      .follow_grant_i     (event_port.follow_grant),
      .follow_pending_i   (event_port.follow_pending),
      .drop_ready_i       (t2_drop_ready),
      .dropped_i          (t2_dropped),
      .mshr_i             (miss.view),
      .wb_free_i          (miss.wb_free),
      .wb_tag_i           (miss.wb_tag),
      .wb_set_i           (miss.wb_set),
      .wb_way_i           (miss.wb_way),
      .blocked_i          (miss.blocked_ways),
      .plru_i             (plru_q[SetIndexW'(t2_req.bank_set)]),
      .claim_o            (miss.claim),
      .claim_info_o       (miss.claim_info),
      .touch_o            (t2_touch),
      .plru_o             (t2_plru_next),
      .slot_claim_o       (event_port.slot_claim),
      .slot_line_o        (event_port.slot_line),
      .xfer_claim_o       (event_port.xfer_claim),
      .slot_free_o        (t2_slot_free),
      .slot_freed_o       (t2_slot_freed),
      .slot_drop_o        (t2_slot_drop),
      .drop_waits_o       (t2_drop_waits),
      .slot_denied_o      (t2_slot_denied),
      .follow_claim_o     (event_port.follow_claim),
      .follow_push_o      (event_port.follow_push),
      .follow_record_o    (event_port.follow_record),
      .follow_release_o   (event_port.follow_release),
      .nack_o             (nack),
      .data_op_o          (t2_op),
      .meta_o             (t2_meta),
      .change_o           (t2_change),
      .way_o              (t2_way),
      .heal_o             (t2_heal),
      .refused_o          (t2_refused),
      .refused_addr_o     (t2_refused_addr)
  );

  assign port.nack = nack;

  // DROPPED LINE
  // The line whose slot this bank last asked the event unit to free by set and way. The walk's retry
  // of that line finds it dropped and rewrites the entry. Another bad line of the bank waits until
  // then, because taking the record over would send that retry to ask again, and two lines could
  // take turns for ever. The walk retries its lines in turn, so SetsPerBank refusals with no op of the
  // held line show that no walk will come back to it (an aborted walk), and the record is taken over.
  localparam int unsigned PassedW = $clog2(SetsPerBank + 1);

  logic                    drop_held_q;
  bank_set_t               drop_set_q;
  logic      [   WayW-1:0] drop_way_q;
  logic      [PassedW-1:0] drop_passed_q;
  logic                    drop_stale;
  logic                    t2_drop_line;

  assign t2_drop_line = drop_held_q && (drop_set_q == t2_req.bank_set) && (drop_way_q == t2_req.way);
  assign drop_stale = drop_passed_q == PassedW'(SetsPerBank);
  assign t2_drop_ready = !drop_held_q || (event_port.slot_dropped && drop_stale);
  assign t2_dropped = t2_drop_line && event_port.slot_dropped;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_held_q   <= 1'b0;
      drop_passed_q <= '0;
    end else begin
      if (t2_slot_drop) begin
        drop_held_q <= 1'b1;
      end else if (t2_heal && t2_dropped) begin
        drop_held_q <= 1'b0;
      end

      if (t2_slot_drop || (t2_valid && (t2_req.op == BopMaint) && t2_drop_line)) begin
        drop_passed_q <= '0;
      end else if (t2_drop_waits && !drop_stale) begin
        drop_passed_q <= drop_passed_q + PassedW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_slot_drop) begin
      drop_set_q <= t2_req.bank_set;
      drop_way_q <= t2_req.way;
    end
  end

  assign event_port.slot_drop = t2_slot_drop;

  // Locked lines are named by the way in the op, so the query needs no tag compare.
  assign event_port.follow_query_way = t2_req.way;
  assign event_port.follow_query_set = t2_req.bank_set;

  // T2 SCRUB CHECK
  // Only rows of valid lines are checked, because the cache build keeps stale rows of invalid lines.
  // The check of row 0 also judges the way's tag entry, so each entry is reported once a pass.
  line_state_e scrub_state;
  logic        scrub_refill;
  logic        scrub_live;
  logic        scrub_entry_visit;
  logic        scrub_entry_corrected;
  logic        scrub_entry_poisoned;
  data_op_t    scrub_op;

  assign scrub_state = t2_payload[t2_req.way].state;

  // A way that was empty when a miss took it is EVICTING under the new tag, and its rows hold
  // whatever the RAM held until the refill writes them, so they are left unchecked.
  always_comb begin
    scrub_refill = 1'b0;
    for (int m = 0; m < MshrsPerBank; m++) begin
      if (miss.view[m].valid && !miss.view[m].uncached && (miss.view[m].bank_set == t2_req.bank_set)
          && (miss.view[m].tag == t2_payload[t2_req.way].tag)) begin
        scrub_refill = 1'b1;
      end
    end
  end

  assign scrub_live = (scrub_state != StInvalid) && !((scrub_state == StEvicting) && scrub_refill)
      && !t2_poison[t2_req.way];
  assign scrub_entry_visit = t2_scrub && !t2_req.row;
  assign scrub_entry_corrected = scrub_entry_visit && !t2_bypass && t2_corrected_ways[t2_req.way];
  assign scrub_entry_poisoned = scrub_entry_visit && t2_poison[t2_req.way];

  always_comb begin
    scrub_op           = '0;
    scrub_op.op        = scrub_live ? DopMerge : DopNone;
    scrub_op.resp      = BrspOkay;
    scrub_op.half_addr = {t2_req.bank_set, t2_req.way};
    scrub_op.row       = t2_req.row;
  end

  // Entering D1 now, so the data bank can address its RAM this cycle.
  logic     t2_pass;
  data_op_t t2_data_op;

  assign t2_pass = t2_valid && !nack;
  assign data_pipe.valid = t2_pass;
  assign data_pipe.op = t2_scrub ? scrub_op : t2_data_op;
  assign data_pipe.meta = t2_meta;
  assign data_pipe.scrub = t2_scrub;

  // T2 TO D1
  tag_payload_t [NumWays-1:0] t2_next_payload;

  always_comb begin
    t2_next_payload = t2_payload;
    t2_next_payload[t2_way] = t2_meta;
  end

  // ERROR REPORT
  // One report per op: an uncorrectable tag outranks a corrected one, both outrank slot exhaustion and a
  // refusal. A locked op meets only its own way's entry, a cached op every entry it compares.
  err_class_e              t2_error_class;
  logic       [PaddrW-1:0] t2_error_addr;
  logic       [ TileW-1:0] t2_error_tile;
  logic                    t2_meets_poison;

  assign t2_error_tile   = (t2_requester == ReqNiIn) ? t2_req.tile : tile_id_i;

  assign t2_meets_poison = t2_uncorrectable && (t2_req.cached || t2_poison[t2_way]);

  // Refill and copy-out ops name a DRAM line
  logic t2_line_op;

  assign t2_line_op = (t2_requester == ReqMiss) && (t2_req.op inside {BopFill, BopEvictRead});

  always_comb begin
    if (t2_scrub) begin
      t2_error_class = scrub_entry_poisoned ? ErrEccUncorrected : ErrEccCorrected;
    end else if (t2_meets_poison) begin
      t2_error_class = ErrEccUncorrected;
    end else if (t2_corrected) begin
      t2_error_class = ErrEccCorrected;
    end else if (t2_refused) begin
      t2_error_class = ErrLocalAccess;
    end else begin
      t2_error_class = ErrSlotsExhausted;
    end
  end

  always_comb begin
    if (t2_scrub) begin
      // RAM location of the entry, as data errors are reported
      t2_error_addr = PaddrW'({t2_req.way, t2_req.bank_set, BankW'(Bank), LineOffsetW'(0)});
    end else if (t2_error_class inside {ErrLocalAccess, ErrSlotsExhausted}) begin
      t2_error_addr = t2_refused_addr;
    end else if (t2_req.cached || t2_line_op) begin
      t2_error_addr = {1'b0, t2_req.tag, t2_req.bank_set, BankW'(Bank), LineOffsetW'(0)};
    end else begin
      // A control alias access is reported at its alias address
      t2_error_addr = event_port.slot_line;
      t2_error_addr[AliasBit] = t2_req.op inside {BopCtrlRead, BopCtrlWrite};
    end
  end

  // Core ops carry the access's domain beside the region owner
  logic [DomainW-1:0] t2_domain;

  // A miss unit line op carries fill flags in its owner field and reports with domain 0
  assign t2_domain = (t2_requester == ReqCore) ? t2_req.domain : (t2_line_op ? '0 : t2_req.owner);

  // Data errors are reported with the same domain
  always_comb begin
    t2_data_op        = t2_op;
    t2_data_op.domain = t2_domain;
  end

  logic                           d1_slot_free;
  logic        [CounterSlotW-1:0] d1_slot_freed;
  logic                           d1_report;
  logic                           d1_scrub;
  err_report_t                    d1_report_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d1_write     <= 1'b0;
      d1_slot_free <= 1'b0;
      d1_report    <= 1'b0;
      d1_scrub     <= 1'b0;
      d1_add       <= 1'b0;
      d2_add       <= 1'b0;
      last_write   <= 1'b0;
    end else begin
      d1_write     <= t2_pass && (t2_scrub ? scrub_entry_corrected
          : (t2_change || t2_corrected || t2_heal));
      d1_slot_free <= t2_pass && t2_slot_free;
      d1_report    <= t2_pass && (t2_scrub ? (scrub_entry_corrected || scrub_entry_poisoned)
          : (t2_corrected || t2_meets_poison || t2_slot_denied || t2_refused));
      d1_scrub <= t2_pass && t2_scrub;
      d1_add <= t2_pass && (t2_op.op == DopAdd);
      d2_add <= d1_add;
      last_write <= d1_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid) begin
      d1_set <= t2_req.bank_set;
      d1_payload <= t2_next_payload;
      d1_meta <= t2_meta;
      d1_way <= t2_way;
      d1_poison <= t2_poison & ~(NumWays'(t2_heal) << t2_way);
      d1_slot_freed <= t2_slot_freed;
      d1_add_slot <= t2_op.slot;
      d1_report_data <= '{
          cls: t2_error_class,
          addr: t2_error_addr,
          source: t2_scrub ? ScrubSource : report_source(t2_requester, t2_error_tile, t2_domain)
      };
    end
    d2_add_slot <= d1_add_slot;
    if (d1_write) begin
      last_set     <= d1_set;
      last_payload <= d1_payload;
      last_poison  <= d1_poison;
    end
  end

  // D1 TAG WRITE
  // A poisoned way is written with two check bits inverted so it stays uncorrectable.
  for (genvar w = 0; w < NumWays; w++) begin : g_encode
    logic [TagEccW-1:0] check;

    scn_secded_encode #(
        .DataW (TagPayloadW),
        .CheckW(TagEccW)
    ) u_encode (
        .data_i (d1_payload[w]),
        .check_o(check)
    );

    assign write_code[w*TagEntryW+:TagEntryW] = {
      check ^ {{(TagEccW - 2) {1'b0}}, {2{d1_poison[w]}}}, d1_payload[w]
    };
  end

  assign ram_we = walking || d1_write;
  assign ram_waddr = walking ? SetIndexW'(walk_set) : SetIndexW'(d1_set);

  // WALK WORD
  tag_payload_t               init_payload;
  logic         [TagEccW-1:0] init_check;

  assign init_payload = '{state: InitState, tag: '0};

  scn_secded_encode #(
      .DataW (TagPayloadW),
      .CheckW(TagEccW)
  ) u_init_encode (
      .data_i (init_payload),
      .check_o(init_check)
  );

  assign ram_wdata = walking ? {NumWays{init_check, init_payload}} : write_code;

  // D1 EVENT AND ERROR OUTPUTS
  assign event_port.slot_free = d1_slot_free;
  assign event_port.slot_freed = d1_slot_freed;

  assign err.valid = d1_report;
  assign err.report = d1_report_data;

  assign scrub.tag_corrected = d1_report && d1_scrub && (d1_report_data.cls == ErrEccCorrected);
  assign scrub.tag_uncorrectable = d1_report && d1_scrub
      && (d1_report_data.cls == ErrEccUncorrected);

endmodule
