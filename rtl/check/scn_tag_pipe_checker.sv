// Assertions of the tag pipe: grant, nack, tag write and bypass invariants.
module scn_tag_pipe_checker
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ready_i,
    input logic grant_i,
    input requester_e grant_requester_i,
    input logic nack_i,
    input logic slot_claim_i,
    input logic slot_grant_i,
    input logic xfer_claim_i,
    input logic slot_free_i,

    input logic                       t1_valid_i,
    input logic                       t1_scrub_i,
    input requester_e                 t1_requester_i,
    input logic                       t2_valid_i,
    input requester_e                 t2_requester_i,
    // Only the fields under check are read from the records
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t                  t2_req_i,
    input tag_payload_t [NumWays-1:0] t2_payload_i,
    input logic         [NumWays-1:0] t2_poison_i,
    input logic         [NumWays-1:0] t2_match_i,

    input logic     data_valid_i,
    input data_op_t data_op_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                walking_i,
    input logic                ram_we_i,
    input logic [BankSetW-1:0] ram_waddr_i,
    input logic [ TagSetW-1:0] ram_wdata_i,

    // Cover points only
    input logic                           xfer_grant_i,
    input logic                           follow_claim_i,
    input logic                           follow_grant_i,
    input line_state_e                    current_state_i,
    input logic                           hit_i,
    input logic        [MshrsPerBank-1:0] mshr_match_i,
    input logic        [MshrsPerBank-1:0] mshr_free_i,
    input logic        [     NumWays-1:0] blocked_ways_i,
    input logic                           t1_bypass_d1_i,
    input logic                           t1_bypass_written_i,
    input logic                           t2_bypass_i,
    // Also proved in dv/formal; only the op and row of the grant are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t                      grant_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           scrub_grant_i,
    input logic                           scrub_row_i,
    input logic                           t2_scrub_i,
    input logic                           wb_free_i,
    input mshr_view_t  [MshrsPerBank-1:0] view_i,
    input logic        [        TagW-1:0] wb_tag_i,
    input logic        [    BankSetW-1:0] wb_set_i,
    input logic                           victim_found_i,
    input logic        [        WayW-1:0] victim_way_i
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign active = rst_ni && reset_seen;

  default disable iff (!active);

  // GRANT AND NACK
  a_grant_ready :
  assert property (@(posedge clk_i) grant_i |-> ready_i);

  a_ready_after_walk :
  assert property (@(posedge clk_i) ready_i |-> !walking_i);

  a_nack_core :
  assert property (@(posedge clk_i) nack_i |-> t2_valid_i && (t2_requester_i == ReqCore));

  a_nack_drops :
  assert property (@(posedge clk_i) nack_i |-> !data_valid_i);

  // Core ops behind a nack die in T1 and X
  a_nack_kills_t1 :
  assert property (@(posedge clk_i)
      nack_i && t1_valid_i && !t1_scrub_i && (t1_requester_i == ReqCore) |=> !t2_valid_i);

  a_nack_kills_x :
  assert property (@(posedge clk_i)
      nack_i && grant_i && (grant_requester_i == ReqCore) |=> !t1_valid_i);

  a_data_op_from_t2 :
  assert property (@(posedge clk_i) data_valid_i |-> t2_valid_i);

  a_claims_from_t2 :
  assert property (@(posedge clk_i) (slot_claim_i || xfer_claim_i) |-> t2_valid_i);

  a_claim_one_kind :
  assert property (@(posedge clk_i) !(slot_claim_i && xfer_claim_i));

  a_xfer_claim_core :
  assert property (@(posedge clk_i) xfer_claim_i |-> (t2_requester_i == ReqCore));

  a_slot_claim_passes :
  assert property (@(posedge clk_i) slot_claim_i && slot_grant_i |-> !nack_i);

  // TAG WRITE
  // Outside the walk only the op that left T2 last cycle writes, and only its own set.
  a_tag_write_own_set :
  assert property (@(posedge clk_i) (ram_we_i && !walking_i) |-> $past(
      data_valid_i
  ) && (ram_waddr_i == $past(
      t2_req_i.bank_set
  )));

  a_walk_no_ops :
  assert property (@(posedge clk_i) walking_i |-> !t1_valid_i && !t2_valid_i);

  a_slot_free_after_pass :
  assert property (@(posedge clk_i) slot_free_i |-> $past(data_valid_i));

  // CACHED COMPARE
  logic [WayW-1:0] data_way;
  logic            cached_access;

  assign data_way = data_op_i.half_addr[WayW-1:0];
  assign cached_access = data_valid_i && t2_req_i.cached
      && (data_op_i.op inside {DopRead, DopMerge, DopWrite});

  a_cached_hit_unlocked :
  assert property (@(posedge clk_i) cached_access |-> !state_locked(t2_payload_i[data_way].state));

  a_cached_hit_tag :
  assert property (@(posedge clk_i) cached_access |-> (t2_payload_i[data_way].tag == t2_req_i.tag));

  // The compare taken in T1 must hold for the set as T2 sees it
  for (genvar w = 0; w < NumWays; w++) begin : g_match
    a_match_from_t1 :
    assert property (@(posedge clk_i) t2_valid_i |-> t2_match_i[w]
        == ((t2_payload_i[w].tag == t2_req_i.tag)
        && (t2_payload_i[w].state inside {StClean, StDirty, StEvicting})));
  end

  // Tags are unique within a set, so the one-hot way pick of a cached op names one entry
  a_one_match :
  assert property (@(posedge clk_i) t2_valid_i |-> $onehot0(t2_match_i));

  // Walk ops and other ops by set and way are never cached, so their rules read the named way
  a_maint_named :
  assert property (@(posedge clk_i) t2_valid_i && (t2_req_i.op == BopMaint)
      && !((t2_requester_i == ReqMiss) && (maint_op_e'(t2_req_i.data[StateW-1:0])
      inside {MaintClean, MaintInvalidate, MaintCleanInvalidate})) |-> !t2_req_i.cached);

  // BYPASS
  // The RAM returns the old word for writes of this cycle and of the two before, so the T2 view of
  // a set must equal the newest of those writes to it.
  localparam int unsigned Window = 3;

  logic [ Window-1:0]               history_valid;
  logic [ Window-1:0][BankSetW-1:0] history_set;
  logic [ Window-1:0][ TagSetW-1:0] history_word;
  logic                             newest_found;
  logic [TagSetW-1:0]               newest_word;

  assign history_valid[0] = ram_we_i;
  assign history_set[0]   = ram_waddr_i;
  assign history_word[0]  = ram_wdata_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      history_valid[Window-1:1] <= '0;
    end else begin
      history_valid[Window-1:1] <= history_valid[Window-2:0];
    end
    history_set[Window-1:1]  <= history_set[Window-2:0];
    history_word[Window-1:1] <= history_word[Window-2:0];
  end

  always_comb begin
    newest_found = 1'b0;
    newest_word  = '0;
    for (int index = Window - 1; index >= 0; index--) begin
      if (history_valid[index] && (history_set[index] == t2_req_i.bank_set)) begin
        newest_found = 1'b1;
        newest_word  = history_word[index];
      end
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    logic [  TagEntryW-1:0] entry;
    logic [TagPayloadW-1:0] payload;
    logic                   corrected;
    logic                   uncorrectable;

    assign entry = newest_word[w*TagEntryW+:TagEntryW];

    scn_secded_decode #(
        .DataW (TagPayloadW),
        .CheckW(TagEccW)
    ) u_decode (
        .data_i         (entry[TagPayloadW-1:0]),
        .check_i        (entry[TagPayloadW+:TagEccW]),
        .data_o         (payload),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    a_bypass_poison :
    assert property (@(posedge clk_i)
        (t2_valid_i && newest_found) |-> (t2_poison_i[w] == uncorrectable) && !corrected);

    a_bypass_payload :
    assert property (@(posedge clk_i)
        (t2_valid_i && newest_found && !uncorrectable) |-> (t2_payload_i[w] == payload));
  end

  // COVER POINTS
  // Nack causes
  logic nack_cached;
  logic nack_uncached;
  logic nack_alias;

  assign nack_cached = nack_i && t2_req_i.cached && !t2_req_i.uncached;
  assign nack_uncached = nack_i && t2_req_i.uncached;
  assign nack_alias = nack_i && (t2_req_i.op == BopCtrlWrite) && !t2_req_i.cached && !t2_req_i.uncached;

  c_nack_no_transfer_slot :
  cover property (@(posedge clk_i) nack_i && xfer_claim_i && !xfer_grant_i);
  c_nack_no_follow_entry :
  cover property (@(posedge clk_i) nack_i && follow_claim_i && !follow_grant_i);
  c_nack_counter_allocator :
  cover property (@(posedge clk_i) nack_i && slot_claim_i && !slot_grant_i);
  c_nack_counter_busy :
  cover property (@(posedge clk_i) nack_alias && (current_state_i == StCounter));
  c_nack_queue_records :
  cover property (@(posedge clk_i) nack_alias && !slot_claim_i && (current_state_i == StQueue));
  c_nack_evicting :
  cover property (@(posedge clk_i) nack_cached && hit_i && (mshr_match_i == '0));
  c_nack_secondary_miss :
  cover property (@(posedge clk_i) nack_cached && (mshr_match_i != '0));
  c_nack_no_mshr :
  cover property (@(posedge clk_i)
      (nack_cached || nack_uncached) && !hit_i && (mshr_match_i == '0) && (mshr_free_i == '0));
  c_nack_allocation_blocked :
  cover property (@(posedge clk_i)
      nack_cached && !hit_i && (mshr_match_i == '0) && (mshr_free_i != '0) && (blocked_ways_i != '0));
  c_nack_no_victim :
  cover property (@(posedge clk_i)
      nack_cached && !hit_i && (mshr_match_i == '0) && (mshr_free_i != '0) && (blocked_ways_i == '0));
  c_nack_uncached_line :
  cover property (@(posedge clk_i) nack_uncached && (mshr_match_i != '0));
  c_nack_uncached_store :
  cover property (@(posedge clk_i) nack_uncached && (mshr_match_i == '0) && (mshr_free_i != '0));

  // Tag bypass
  c_tag_bypass_d1 :
  cover property (@(posedge clk_i) t1_valid_i && t1_bypass_d1_i);
  c_tag_bypass_written :
  cover property (@(posedge clk_i) t1_valid_i && !t1_bypass_d1_i && t1_bypass_written_i);
  c_tag_bypass_t2 :
  cover property (@(posedge clk_i) t2_valid_i && t2_bypass_i);

  // FORMAL PROPERTIES
  // Each is also an assertion of a proof in dv/formal.

  // Replacement: a victim is found whenever a way may be replaced, an empty way goes first, and the
  // victim is never locked, EVICTING, blocked or a dirty line without the write-back line.
  if (!Spm) begin : g_replace
    logic [NumWays-1:0] usable;
    logic [NumWays-1:0] empty;

    always_comb begin
      for (int w = 0; w < NumWays; w++) begin
        usable[w] = !blocked_ways_i[w] && ((t2_payload_i[w].state inside {StInvalid, StClean})
            || ((t2_payload_i[w].state == StDirty) && wb_free_i));
        empty[w] = !blocked_ways_i[w] && (t2_payload_i[w].state == StInvalid);
      end
    end

    a_victim_found :
    assert property (@(posedge clk_i)
        t2_valid_i && !t2_scrub_i |-> victim_found_i == (usable != '0));

    a_victim_usable :
    assert property (@(posedge clk_i)
        t2_valid_i && !t2_scrub_i && victim_found_i |-> usable[victim_way_i]);

    a_victim_empty_first :
    assert property (@(posedge clk_i)
        t2_valid_i && !t2_scrub_i && (empty != '0) |-> empty[victim_way_i]);
  end else begin : g_no_replace
    logic unused_replace;
    assign unused_replace = ^{blocked_ways_i, wb_free_i, victim_found_i, victim_way_i};
  end

  // Ownership: a refill of an MSHR and a copy-out of the write-back line meet the way reserved for
  // them, still EVICTING. Each is checked only when the op names a line that the MSHR or the
  // write-back line holds, as a unit bench may issue miss ops of its own.
  logic       [MshrSelW-1:0] fill_mshr;
  // Only the line and its kind are read from the view
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_view_t                fill_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      refill_owned;
  logic                      copy_owned;

  assign fill_mshr = t2_req_i.rtag[2+:MshrSelW];
  assign fill_view = view_i[fill_mshr];
  assign refill_owned = (t2_req_i.op == BopFill) && !t2_req_i.owner[FillStateBit] && fill_view.valid
      && !fill_view.uncached && (fill_view.tag == t2_req_i.tag)
      && (fill_view.bank_set == t2_req_i.bank_set);
  assign copy_owned = (t2_req_i.op == BopEvictRead) && !wb_free_i && (wb_tag_i == t2_req_i.tag)
      && (wb_set_i == t2_req_i.bank_set);

  a_refill_way_reserved :
  assert property (@(posedge clk_i)
      t2_valid_i && !t2_scrub_i && (t2_requester_i == ReqMiss) && (refill_owned || copy_owned)
      && !t2_poison_i[t2_req_i.way] |-> (t2_payload_i[t2_req_i.way].state == StEvicting));

  // A refill's row 1 fill writes its way's entry good, with the fill's state and tag, also over an entry
  // that turned uncorrectable under the refill. Checked for owned refills, like the rule above.
  logic                           fill_row_q;
  logic         [       WayW-1:0] fill_way_q;
  tag_payload_t                   fill_entry_q;
  logic         [  TagEntryW-1:0] written_entry;
  logic         [TagPayloadW-1:0] written_payload;
  logic                           written_corrected;
  logic                           written_uncorrectable;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_row_q <= 1'b0;
    end else begin
      fill_row_q <= data_valid_i && !t2_scrub_i && (t2_requester_i == ReqMiss) && refill_owned
          && t2_req_i.row;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_way_q <= t2_req_i.way;
    if (t2_req_i.owner[FillDropBit]) begin
      fill_entry_q <= '{state: StInvalid, tag: '0};
    end else begin
      fill_entry_q <= '{
          state: t2_req_i.owner[FillDirtyBit] ? StDirty : StClean,
          tag: t2_req_i.tag
      };
    end
  end

  assign written_entry = ram_wdata_i[fill_way_q*TagEntryW+:TagEntryW];

  scn_secded_decode #(
      .DataW (TagPayloadW),
      .CheckW(TagEccW)
  ) u_fill_decode (
      .data_i         (written_entry[TagPayloadW-1:0]),
      .check_i        (written_entry[TagPayloadW+:TagEccW]),
      .data_o         (written_payload),
      .corrected_o    (written_corrected),
      .uncorrectable_o(written_uncorrectable)
  );

  a_fill_entry_good :
  assert property (@(posedge clk_i)
      fill_row_q |-> ram_we_i && !written_corrected && !written_uncorrectable
      && (tag_payload_t'(written_payload) == fill_entry_q));

  // Slot rule: the op entering D1 reads and writes only the halves its grant declared.
  logic [RowsPerLine-1:0] grant_rows;
  logic [RowsPerLine-1:0] grant_reads;
  logic [RowsPerLine-1:0] grant_writes;
  logic [RowsPerLine-1:0] reads_t1_q;
  logic [RowsPerLine-1:0] reads_t2_q;
  logic [RowsPerLine-1:0] writes_t1_q;
  logic [RowsPerLine-1:0] writes_t2_q;
  logic [RowsPerLine-1:0] op_rows;

  assign grant_rows = bop_both_rows(grant_req_i.op) ? '1 : RowsPerLine'(1) << grant_req_i.row;
  assign grant_reads = scrub_grant_i ? RowsPerLine'(1) << scrub_row_i : ((grant_i && bop_reads_d1(
      grant_req_i.op
  )) ? grant_rows : '0);
  assign grant_writes = scrub_grant_i ? RowsPerLine'(1) << scrub_row_i : ((grant_i && bop_writes_d3(
      grant_req_i.op
  )) ? grant_rows : '0);
  assign op_rows = (data_op_i.op == DopZero) ? '1 : RowsPerLine'(1) << data_op_i.row;

  always_ff @(posedge clk_i) begin
    reads_t1_q  <= grant_reads;
    reads_t2_q  <= reads_t1_q;
    writes_t1_q <= grant_writes;
    writes_t2_q <= writes_t1_q;
  end

  a_reads_declared :
  assert property (@(posedge clk_i)
      data_valid_i && (data_op_i.op inside {DopRead, DopMerge, DopAdd, DopCommand})
      |-> ((op_rows & ~reads_t2_q) == '0));

  a_writes_declared :
  assert property (@(posedge clk_i)
      data_valid_i && (data_op_i.op inside {DopMerge, DopWrite, DopAdd, DopCommand, DopZero})
      |-> ((op_rows & ~writes_t2_q) == '0));

endmodule

bind scn_tag_pipe scn_tag_pipe_checker #(
    .Spm(Spm)
) u_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ready_i            (port.ready),
    .grant_i            (port.grant),
    .grant_requester_i  (port.grant_requester),
    .nack_i             (port.nack),
    .slot_claim_i       (event_port.slot_claim),
    .slot_grant_i       (event_port.slot_grant),
    .xfer_claim_i       (event_port.xfer_claim),
    .slot_free_i        (event_port.slot_free),
    .t1_valid_i         (t1_valid),
    .t1_scrub_i         (t1_scrub),
    .t1_requester_i     (t1_requester),
    .t2_valid_i         (t2_valid),
    .t2_requester_i     (t2_requester),
    .t2_req_i           (t2_req),
    .t2_payload_i       (t2_payload),
    .t2_poison_i        (t2_poison),
    .t2_match_i         (t2_match),
    .data_valid_i       (data_pipe.valid),
    .data_op_i          (data_pipe.op),
    .walking_i          (walking),
    .ram_we_i           (ram_we),
    .ram_waddr_i        (BankSetW'(ram_waddr)),
    .ram_wdata_i        (ram_wdata),
    .xfer_grant_i       (event_port.xfer_grant),
    .follow_claim_i     (event_port.follow_claim),
    .follow_grant_i     (event_port.follow_grant),
    .current_state_i    (u_decode.current.state),
    .hit_i              (u_decode.hit),
    .mshr_match_i       (u_decode.mshr_match),
    .mshr_free_i        (u_decode.mshr_free),
    .blocked_ways_i     (miss.blocked_ways),
    .t1_bypass_d1_i     (d1_write && (d1_set == t1_req.bank_set)),
    .t1_bypass_written_i(last_write && (last_set == t1_req.bank_set)),
    .t2_bypass_i        (t2_bypass),
    .grant_req_i        (port.grant_req),
    .scrub_grant_i      (port.scrub_grant),
    .scrub_row_i        (port.scrub_row),
    .t2_scrub_i         (t2_scrub),
    .wb_free_i          (miss.wb_free),
    .view_i             (miss.view),
    .wb_tag_i           (miss.wb_tag),
    .wb_set_i           (miss.wb_set),
    .victim_found_i     (u_decode.victim_found),
    .victim_way_i       (u_decode.victim_way)
);
