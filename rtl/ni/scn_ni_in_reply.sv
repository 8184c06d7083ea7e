// Network input, reply class: ACK and RDATA landing, counter adds and core completions.
module scn_ni_in_reply
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,

    // Flits in
    input  logic  flit_valid_i,
    input  flit_t flit_i,
    output logic  flit_ready_o,

    // Region lookups: the target as a head is taken, the ack address of an RDATA in C
    output logic lookup_request_o,
    output logic [PaddrW-1:0] lookup_addr_o,
    input logic lookup_grant_i,
    output logic ack_lookup_request_o,
    output logic [PaddrW-1:0] ack_lookup_addr_o,
    input logic ack_lookup_grant_i,
    input region_hit_t lookup_result_i,
    input logic lookup_epoch_i,
    output logic [1:0] unlanded_o,  // writes and adds not answered, per epoch

    // Bank ops
    output logic                  op_valid_o,
    output logic      [BankW-1:0] op_bank_o,
    output bank_req_t             op_req_o,
    input  logic                  op_taken_i,

    // Bank responses of this class
    input logic      rsp_valid_i,
    // Replies read only the return tag and response of a row
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_rsp_t rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Core completions
    output logic                core_valid_o,
    output logic                core_error_o,
    output logic [CoreTagW-1:0] core_tag_o,
    output logic [    RowW-1:0] core_data_o,

    // Error reports
    output logic        head_err_valid_o,
    output err_report_t head_err_o,
    input  logic        head_err_ready_i,
    output logic        land_err_valid_o,
    output err_report_t land_err_o,
    input  logic        land_err_ready_i,
    output logic        add_err_valid_o,
    output err_report_t add_err_o,
    input  logic        add_err_ready_i
);

  localparam int unsigned NumLandings = 4;
  localparam int unsigned LandW = $clog2(NumLandings);
  localparam int unsigned NumAdds = 8;
  localparam int unsigned AddW = $clog2(NumAdds);
  localparam int unsigned FlitIndexW = 4;
  localparam int unsigned RowAddrW = PaddrW - RowOffsetW;
  localparam int unsigned AddTagBit = ReqTagW - 2;  // return tag of a counter add

  // INPUT AND REGION LOOKUP
  // The target is looked up as the head is taken, so a head acts in the next cycle.
  logic        in_packet_q;  // a packet's head was taken and its tail not yet
  logic        in_lookup;
  logic        c_free;
  // Only the target and the core flag are read at the input
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_header = noc_header_t'(flit_i.data);
  assign in_lookup = flit_valid_i && !in_packet_q && flit_i.head && !in_header.flags.core;
  assign lookup_request_o = in_lookup && c_free;
  assign lookup_addr_o = in_header.target;

  // Nothing is taken while in reset
  assign flit_ready_o = rst_ni && c_free && (!in_lookup || lookup_grant_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (flit_valid_i && flit_ready_o) begin
      in_packet_q <= !flit_i.tail;
    end
  end

  // C REGISTERS
  logic        c_valid_q;
  // Class bit is the input's own
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t       c_flit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        c_start_q;
  logic        c_epoch_q;  // epoch of the target lookup, also taken for the ack lookup after it
  region_hit_t c_target_q;
  region_hit_t c_ack_q;
  logic        c_ack_done_q;  // ack address looked up
  logic        c_done;
  logic        c_take;

  assign c_free = !c_valid_q || c_done;
  assign c_take = flit_valid_i && flit_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (c_free) begin
      c_valid_q <= c_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_take) begin
      c_flit_q   <= flit_i;
      c_start_q  <= !in_packet_q;
      c_target_q <= lookup_result_i;
      c_epoch_q  <= lookup_epoch_i;
    end
    if (ack_lookup_request_o && ack_lookup_grant_i) begin
      c_ack_q <= lookup_result_i;
    end
  end

  // C: DECODE
  logic                         c_malformed;
  logic                         c_failure;
  logic        [FlitIndexW-1:0] c_flits;
  logic                         c_stale;
  logic                         c_drop;
  err_class_e                   c_drop_class;
  logic                         c_need_ack;
  // Incarnation, core flag, opcode and ack address are read here
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t                  c_decoded;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_ni_in_decode #(
      .Reply(1'b1)
  ) u_decode (
      .tile_id_i  (tile_id_i),
      .flit_i     (c_flit_q),
      .header_o   (c_decoded),
      .malformed_o(c_malformed),
      .failure_o  (c_failure),
      .flits_o    (c_flits)
  );

  assign c_stale = (c_decoded.incarnation != incarnation_i);
  assign c_drop  = !c_flit_q.head || c_flit_q.poison || c_malformed || c_stale;

  always_comb begin
    if (c_flit_q.head && c_flit_q.poison) begin
      c_drop_class = ErrPoison;
    end else if (!c_flit_q.head || c_malformed) begin
      c_drop_class = ErrMalformed;
    end else begin
      c_drop_class = ErrStaleReply;
    end
  end

  // An RDATA with an ack address waits in C for its second lookup.
  assign c_need_ack = c_valid_q && c_start_q && !c_drop && !c_decoded.flags.core
      && (c_decoded.opcode == OpRdata)
      && (c_decoded.ack_addr != '0);
  assign ack_lookup_request_o = c_need_ack && !c_ack_done_q;
  assign ack_lookup_addr_o = c_decoded.ack_addr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_ack_done_q <= 1'b0;
    end else if (c_free) begin
      c_ack_done_q <= 1'b0;
    end else if (ack_lookup_request_o && ack_lookup_grant_i) begin
      c_ack_done_q <= 1'b1;
    end
  end

  // C: HEAD
  noc_header_t c_header;
  logic        c_rdata;
  logic        c_land;
  logic        c_ack_ok;

  assign c_header = noc_header_t'(c_flit_q.data);
  assign c_rdata  = (c_header.opcode == OpRdata);

  // Replies land only under a scratchpad region the reply's domain may write. Only kind, owner
  // and remote write of the entry matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic region_writable(region_hit_t hit, logic [PaddrW-1:0] addr,
                                           logic [DomainW-1:0] domain, logic [TileW-1:0] tile);
    return hit.hit && (hit.region.kind == KindScratchpad) && (hit.region.owner == domain)
        && hit.region.remote_perm.write && addr[TileBit] && (addr[TileBit-1:TileLsb] == tile)
        && !addr[AliasBit];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign c_land   = region_writable(c_target_q, c_header.target, c_header.domain, tile_id_i);
  assign c_ack_ok = region_writable(c_ack_q, c_header.ack_addr, c_header.domain, tile_id_i);

  // Packet context
  logic                  ctx_drain_q;
  logic                  ctx_core_q;
  logic                  ctx_land_q;
  logic [     LandW-1:0] ctx_entry_q;
  logic [FlitIndexW-1:0] ctx_index_q;
  logic [FlitIndexW-1:0] ctx_flits_q;
  logic                  ctx_bad_q;
  logic                  ctx_poison_q;
  logic [  RowAddrW-1:0] ctx_row_q;
  logic [  RowBytes-1:0] ctx_first_strb_q;
  logic [  RowBytes-1:0] ctx_last_strb_q;
  logic [      WayW-1:0] ctx_way_q;
  logic [   DomainW-1:0] ctx_domain_q;
  logic [      RowW-1:0] ctx_core_data_q;
  logic                  ctx_failure_q;
  logic [  CoreTagW-1:0] ctx_core_tag_q;
  logic [     TileW-1:0] core_tile_q;
  logic [    PaddrW-1:0] core_addr_q;

  logic [  RowBytes-1:0] first_strb;
  logic [  RowBytes-1:0] last_strb;
  logic [RowOffsetW-1:0] last_lane;

  assign last_lane = c_header.target[RowOffsetW-1:0] + c_header.length[RowOffsetW-1:0];

  always_comb begin
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      first_strb[lane] = RowOffsetW'(lane) >= c_header.target[RowOffsetW-1:0];
      last_strb[lane]  = RowOffsetW'(lane) <= last_lane;
    end
  end

  // Landing table: RDATAs whose writes are in flight, in arrival order
  logic             land_full;
  logic [LandW-1:0] land_push_index;
  logic             land_push;
  logic             land_push_closed;
  logic             land_issue;
  logic             land_close;
  logic             land_head_valid;
  logic [LandW-1:0] land_head;
  logic             land_head_ready;
  logic             land_head_error;
  logic             land_head_ecc;
  logic             land_head_refused;  // never set: replies meet no queue rule
  logic             land_pop;
  logic             land_rsp;
  logic             land_head_epoch;
  logic [      1:0] land_unlanded;
  logic [      1:0] add_unlanded;

  assign land_rsp = rsp_valid_i && !rsp_i.rtag[AddTagBit];

  // A landing stays unlanded until its counter add is taken, as the add uses its ack lookup.
  scn_ni_in_tracker #(
      .Depth   (NumLandings),
      .UntilPop(1'b1)
  ) u_landings (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (land_push),
      .push_closed_i (land_push_closed),
      .full_o        (land_full),
      .push_index_o  (land_push_index),
      .issue_i       (land_issue),
      .issue_index_i (ctx_entry_q),
      .close_i       (land_close),
      .close_index_i (ctx_entry_q),
      .done_i        (land_rsp),
      .done_index_i  (rsp_i.rtag[LandW-1:0]),
      .done_resp_i   (rsp_i.resp),
      .head_valid_o  (land_head_valid),
      .head_index_o  (land_head),
      .head_ready_o  (land_head_ready),
      .head_error_o  (land_head_error),
      .head_ecc_o    (land_head_ecc),
      .head_refused_o(land_head_refused),
      .head_epoch_o  (land_head_epoch),
      .pop_i         (land_pop),
      .push_epoch_i  (c_epoch_q),
      .push_watch_i  (1'b1),
      .unlanded_o    (land_unlanded)
  );

  noc_header_t                land_header   [NumLandings];
  logic                       land_land     [NumLandings];
  logic                       land_ack_ok   [NumLandings];
  logic                       land_failure  [NumLandings];
  logic                       land_poison   [NumLandings];
  logic                       land_malformed[NumLandings];
  logic        [    WayW-1:0] land_ack_way  [NumLandings];

  // Counter adds in flight
  logic                       add_free;
  logic        [    AddW-1:0] add_pick;

  // C: DATA FLIT
  logic                       data_last;
  logic                       data_mismatch;
  logic                       data_write;
  logic        [RowBytes-1:0] data_strb;

  assign data_last = (ctx_index_q == ctx_flits_q - FlitIndexW'(1));
  assign data_mismatch = ctx_bad_q || (c_flit_q.tail != data_last) || (ctx_index_q >= ctx_flits_q);
  assign data_write = !ctx_core_q && ctx_land_q && !c_flit_q.poison && !data_mismatch;

  always_comb begin
    data_strb = '1;
    if (ctx_index_q == '0) begin
      data_strb = data_strb & ctx_first_strb_q;
    end
    if (data_last) begin
      data_strb = data_strb & ctx_last_strb_q;
    end
  end

  // LANDING COMPLETION
  // Writes have all answered: credit the counter, or set its sticky error.
  // A finished landing needs its ack address, length and source
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t              done_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     done_credit;
  logic                     done_add;
  logic                     done_report;
  err_class_e               done_class;
  logic        [PaddrW-1:0] done_addr;

  assign done_header = land_header[land_head];
  assign done_credit = land_land[land_head] && !land_failure[land_head]
      && !land_poison[land_head] && !land_head_error && !land_head_ecc;
  assign done_add = !land_malformed[land_head] && (done_header.ack_addr != '0)
      && land_ack_ok[land_head];

  always_comb begin
    done_report = 1'b1;
    done_class  = ErrReplyDropped;
    done_addr   = done_header.target;
    if (land_malformed[land_head]) begin
      done_class = ErrMalformed;
    end else if (land_poison[land_head]) begin
      done_class = ErrPoison;
    end else if (!land_land[land_head] || land_head_error) begin
      done_class = ErrReplyDropped;
    end else if ((done_header.ack_addr != '0) && !land_ack_ok[land_head]) begin
      done_class = ErrReplyDropped;
      done_addr  = done_header.ack_addr;
    end else begin
      done_report = 1'b0;
    end
  end

  assign land_err_o = '{
          cls: done_class,
          addr: done_addr,
          source: report_source(ReqNiIn, done_header.source_tile, done_header.domain)
      };

  // C: ACTION
  logic c_head_drop;
  logic c_head;
  logic c_data;
  logic c_core_head;
  logic c_ack_add;
  logic land_op;
  logic c_op;
  logic add_take;
  logic [PaddrW-1:0] add_addr;
  logic [WayW-1:0] add_way;
  logic [DomainW-1:0] add_domain;
  logic [TileW-1:0] add_tile;
  logic add_failure;
  logic [PacketLenW-1:0] add_length;
  logic core_fire;
  logic core_error;
  logic [RowW-1:0] core_data;

  assign c_head_drop = c_valid_q && c_start_q && c_drop;
  assign c_head = c_valid_q && c_start_q && !c_drop;
  assign c_data = c_valid_q && !c_start_q && !ctx_drain_q;
  assign c_core_head = c_head && c_header.flags.core;
  assign c_ack_add = c_head && !c_header.flags.core && !c_rdata && c_land;

  // Core RDATA reports its own poison or count error at its tail.
  logic       core_report;
  err_class_e core_class;

  assign core_report = c_data && ctx_core_q && c_flit_q.tail
      && (ctx_poison_q || c_flit_q.poison || data_mismatch);
  assign core_class = (ctx_poison_q || c_flit_q.poison) ? ErrPoison : ErrMalformed;

  assign head_err_valid_o = c_head_drop
      || (c_head && !c_header.flags.core && !c_rdata && !c_land) || core_report;

  always_comb begin
    head_err_o.source = report_source(ReqNiIn, c_header.source_tile, c_header.domain);
    head_err_o.addr   = c_header.target;
    if (c_head_drop) begin
      head_err_o.cls = c_drop_class;
    end else if (core_report) begin
      head_err_o.cls = core_class;
      head_err_o.source = report_source(ReqNiIn, core_tile_q, ctx_domain_q);
      head_err_o.addr = core_addr_q;
    end else begin
      head_err_o.cls = ErrReplyDropped;
    end
  end

  // One bank op per cycle: a finished landing's add goes first.
  logic land_go;

  assign land_go = land_head_ready && (!done_report || land_err_ready_i);
  assign land_op = land_go && done_add;

  always_comb begin
    c_done = 1'b0;
    land_push = 1'b0;
    land_push_closed = 1'b0;
    land_close = 1'b0;
    c_op = 1'b0;
    core_fire = 1'b0;
    core_error = c_failure;
    core_data = '0;

    if (c_head_drop) begin
      c_done = head_err_ready_i;
    end else if (c_core_head) begin
      // Core ACK, or a core RDATA that carries no data
      core_fire = c_flit_q.tail;
      c_done = 1'b1;
    end else if (c_head && !c_rdata) begin
      if (c_land) begin
        c_op   = !land_op;
        c_done = c_op && op_taken_i;
      end else begin
        c_done = head_err_ready_i;
      end
    end else if (c_head) begin
      if (!land_full && (!c_need_ack || c_ack_done_q)) begin
        land_push = 1'b1;
        land_push_closed = c_flit_q.tail;
        c_done = 1'b1;
      end
    end else if (c_data && ctx_core_q) begin
      c_done = !core_report || head_err_ready_i;
      if (c_flit_q.tail && c_done) begin
        // A malformed core RDATA completes nothing and waits for its timeout.
        core_fire  = ctx_poison_q || c_flit_q.poison || !data_mismatch;
        core_error = ctx_failure_q || ctx_poison_q || c_flit_q.poison;
        core_data  = (ctx_index_q == '0) ? c_flit_q.data : ctx_core_data_q;
      end
    end else if (c_data) begin
      if (data_write) begin
        c_op   = !land_op;
        c_done = c_op && op_taken_i;
      end else begin
        c_done = 1'b1;
      end
      land_close = c_done && c_flit_q.tail;
    end else if (c_valid_q) begin
      c_done = 1'b1;
    end
  end

  // BANK OP
  // Bit 39 is never part of a bank op
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RowAddrW-1:0] op_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic op_add;

  assign op_add = land_op || c_ack_add;
  assign add_take = op_valid_o && op_taken_i && op_add;
  assign add_failure = land_op ? !done_credit : c_failure;
  assign add_length = land_op ? done_header.length : c_header.length;
  assign add_addr = land_op ? done_header.ack_addr : c_header.target;
  assign add_way = land_op ? land_ack_way[land_head] : c_target_q.region.way;
  assign add_domain = land_op ? done_header.domain : c_header.domain;
  assign add_tile = land_op ? done_header.source_tile : c_header.source_tile;

  assign op_valid_o = (land_op || c_op) && (!op_add || add_free);
  assign op_row = op_add ? {add_addr[PaddrW-1:LineOffsetW], 1'b0} : ctx_row_q
      + RowAddrW'(ctx_index_q);
  assign op_bank_o = op_row[BankLsb-RowOffsetW+:BankW];

  // A failed acknowledgment adds nothing and raises the counter's sticky error (word 1 bit 0).
  logic [RowW-1:0] add_data;
  always_comb begin
    add_data = '0;
    if (add_failure) begin
      add_data[CounterSetWord*WordW] = 1'b1;
    end else begin
      add_data[CounterValueWord*WordW+:WordW] = WordW'(add_length) + WordW'(1);
    end
  end

  assign op_req_o = '{
          tile: op_add ? add_tile : core_tile_q,
          domain: op_add ? add_domain : ctx_domain_q,
          offset: '0,
          uncached: 1'b0,
          op: op_add ? BopAckAdd : BopWrite,
          cached: 1'b0,
          way: op_add ? add_way : ctx_way_q,
          tag: op_row[TagLsb-RowOffsetW+:TagW],
          bank_set: op_row[SetLsb+BankW-RowOffsetW+:BankSetW],
          row: op_row[0],
          owner: op_add ? add_domain : ctx_domain_q,
          strb: op_add ? RowBytes'({(WordW / 8) {1'b1}}) : data_strb,
          data: op_add ? add_data : c_flit_q.data,
          rtag:
          op_add
          ?
          {1'b1, 1'b1, (ReqTagW - 2 - AddW)'(0), add_pick}
          : {
          1'b1
          ,
          1'b0
          ,
          (ReqTagW - 2 - LandW)'(0)
          ,
          ctx_entry_q
          }
      };

  assign land_issue = op_valid_o && op_taken_i && !op_add;

  // A finished landing leaves once its add is taken, with its report.
  assign land_pop = land_go && (!done_add || add_take);
  assign land_err_valid_o = land_pop && done_report;

  // CONTEXT UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_drain_q <= 1'b0;
      ctx_core_q  <= 1'b0;
    end else if (c_head && c_done) begin
      ctx_drain_q <= 1'b0;
      ctx_core_q  <= c_header.flags.core;
    end else if (c_head_drop && c_done) begin
      ctx_drain_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_head && c_done) begin
      ctx_land_q       <= c_land;
      ctx_entry_q      <= land_push_index;
      ctx_index_q      <= '0;
      ctx_flits_q      <= c_flits;
      ctx_bad_q        <= 1'b0;
      ctx_poison_q     <= 1'b0;
      ctx_row_q        <= c_header.target[PaddrW-1:RowOffsetW];
      ctx_first_strb_q <= first_strb;
      ctx_last_strb_q  <= last_strb;
      ctx_way_q        <= c_target_q.region.way;
      ctx_domain_q     <= c_header.domain;
      ctx_failure_q    <= c_failure;
      ctx_core_tag_q   <= c_header.core_tag;
      core_tile_q      <= c_header.source_tile;
      core_addr_q      <= c_header.target;
    end else if (c_data && c_done) begin
      ctx_index_q  <= ctx_index_q + FlitIndexW'(1);
      ctx_bad_q    <= data_mismatch;
      ctx_poison_q <= ctx_poison_q || c_flit_q.poison;
      if (ctx_index_q == '0) begin
        ctx_core_data_q <= c_flit_q.data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_push) begin
      land_header[land_push_index]    <= c_header;
      land_land[land_push_index]      <= c_land;
      land_ack_ok[land_push_index]    <= c_ack_ok;
      land_ack_way[land_push_index]   <= c_ack_q.region.way;
      land_failure[land_push_index]   <= c_failure;
      land_poison[land_push_index]    <= 1'b0;
      land_malformed[land_push_index] <= 1'b0;
    end else if (c_data && !ctx_core_q && c_done && c_flit_q.tail) begin
      land_poison[ctx_entry_q] <= ctx_poison_q || c_flit_q.poison;
      land_malformed[ctx_entry_q] <= data_mismatch && !(ctx_poison_q || c_flit_q.poison);
    end
  end

  // ADD TABLE
  scn_ni_in_adds #(
      .NumAdds(NumAdds)
  ) u_adds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_o     (add_free),
      .pick_o     (add_pick),
      .take_i     (add_take),
      .addr_i     (add_addr),
      .tile_i     (add_tile),
      .domain_i   (add_domain),
      .epoch_i    (land_op ? land_head_epoch : c_epoch_q),
      .rsp_valid_i(rsp_valid_i && rsp_i.rtag[AddTagBit]),
      .rsp_index_i(rsp_i.rtag[AddW-1:0]),
      .rsp_resp_i (rsp_i.resp),
      .err_valid_o(add_err_valid_o),
      .err_o      (add_err_o),
      .err_ready_i(add_err_ready_i),
      .unlanded_o (add_unlanded)
  );

  // UNLANDED WRITES
  // A head that will write or add counts from its lookup until a landing or an add holds it.
  logic c_head_write;

  assign c_head_write  = c_head && !c_header.flags.core && (c_rdata || c_land);
  assign unlanded_o[0] = land_unlanded[0] || add_unlanded[0] || (c_head_write && !c_epoch_q);
  assign unlanded_o[1] = land_unlanded[1] || add_unlanded[1] || (c_head_write && c_epoch_q);

  // CORE COMPLETION
  logic                core_valid_q;
  logic                core_error_q;
  logic [CoreTagW-1:0] core_tag_q;
  logic [    RowW-1:0] core_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_valid_q <= 1'b0;
    end else begin
      core_valid_q <= core_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_fire) begin
      core_error_q <= core_error;
      core_tag_q   <= c_start_q ? c_header.core_tag : ctx_core_tag_q;
      core_data_q  <= core_data;
    end
  end

  assign core_valid_o = core_valid_q;
  assign core_error_o = core_error_q;
  assign core_tag_o   = core_tag_q;
  assign core_data_o  = core_data_q;

  logic unused;
  assign unused = ^{land_head_valid, land_head_refused, rsp_i.requester};

endmodule
