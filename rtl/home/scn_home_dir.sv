// Directory pipeline of the home agent: grant, read, correct, decide and write, one op per cycle.
module scn_home_dir
  import scn_pkg::*;
  import scn_home_pkg::*;
  import scn_home_dir_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input home_config_t config_i,

    scn_home_dir_if.pipeline dir,
    scn_home_err_if.reporter err,

    output home_counts_t counts_o,
    output logic         init_done_o
);

  // WALK AFTER RESET
  logic               walking_q;
  logic [DirSetW-1:0] walk_set_q;
  logic               init_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walking_q   <= 1'b1;
      walk_set_q  <= '0;
      init_done_q <= 1'b0;
    end else if (walking_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == DirSetW'(DirSets - 1)) begin
        walking_q   <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // X: GRANT
  logic         [EntryW-1:0] end_entry;
  logic         [EntryW-1:0] start_entry;
  dir_pipe_op_t              x_op;

  assign end_entry   = lowest_entry(dir.end_pending);
  assign start_entry = lowest_entry(dir.start_pending);

  always_comb begin
    dir.grant_valid = init_done_q && ((dir.end_pending != '0) || (dir.start_pending != '0)
        || dir.lookup_valid);
    if (dir.end_pending != '0) begin
      dir.grant_op    = DirOpEnd;
      dir.grant_entry = end_entry;
    end else if (dir.start_pending != '0) begin
      dir.grant_op    = DirOpStart;
      dir.grant_entry = start_entry;
    end else begin
      dir.grant_op    = DirOpLookup;
      dir.grant_entry = dir.lookup_entry;
    end
  end

  always_comb begin
    x_op.valid = dir.grant_valid;
    x_op.op    = dir.grant_op;
    x_op.entry = dir.grant_entry;
    x_op.view  = dir.view[dir.grant_entry];
    x_op.set   = line_set(x_op.view.line, config_i.count_log2);
    x_op.tag   = line_tag(x_op.view.line, config_i.count_log2);
  end

  // DIRECTORY RAM
  logic               ram_we;
  logic [DirSetW-1:0] ram_waddr;
  logic [DirRowW-1:0] ram_wdata;
  logic [DirRowW-1:0] ram_wmask;
  logic [DirRowW-1:0] ram_rdata;

  scn_ram_1r1w_mask #(
      .Depth     (DirSets),
      .Width     (DirRowW),
      .MacroDepth(128),
      .UseMacro  (1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (x_op.valid),
      .raddr_i(x_op.set),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  // R: READ, CHAIN LOOKUP AND HELD WAYS
  dir_pipe_op_t               r_q;
  tail_t                      r_tail;
  logic         [DirWays-1:0] r_held;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_q.valid <= 1'b0;
    end else begin
      r_q.valid <= x_op.valid;
    end
    r_q.op    <= x_op.op;
    r_q.entry <= x_op.entry;
    r_q.set   <= x_op.set;
    r_q.tag   <= x_op.tag;
    r_q.view  <= x_op.view;
  end

  always_comb begin
    r_tail = '0;
    r_held = '0;
    for (int unsigned entry = 0; entry < HomeEntries; entry++) begin
      if (EntryW'(entry) != r_q.entry) begin
        if (dir.view[entry].line_tail && (dir.view[entry].line == r_q.view.line)) begin
          r_tail = '{valid: 1'b1, entry: EntryW'(entry), victim: 1'b0};
        end
        if (dir.view[entry].victim_tail && (dir.view[entry].victim == r_q.view.line)) begin
          r_tail = '{valid: 1'b1, entry: EntryW'(entry), victim: 1'b1};
        end
        if (dir.view[entry].way_valid && (line_set(
                dir.view[entry].line, config_i.count_log2
            ) == r_q.set)) begin
          r_held[dir.view[entry].way] = 1'b1;
        end
      end
    end
  end

  // C: CORRECTION AND MERGE OF THE WRITES AHEAD
  dir_pipe_op_t                c_q;
  logic          [DirRowW-1:0] c_row_q;
  tail_t                       c_tail_q;
  logic          [DirWays-1:0] c_held_q;
  dir_write_t                  w_write_q;
  dir_write_t                  older_write_q;  // written one cycle ago
  dir_write_t                  oldest_write_q;  // written two cycles ago
  chain_update_t               w_chain_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_q.valid <= 1'b0;
    end else begin
      c_q.valid <= r_q.valid;
    end
    c_q.op    <= r_q.op;
    c_q.entry <= r_q.entry;
    c_q.set   <= r_q.set;
    c_q.tag   <= r_q.tag;
    c_q.view  <= r_q.view;
    c_row_q   <= ram_rdata;
    c_tail_q  <= r_tail;
    c_held_q  <= r_held;
  end

  dir_way_t     [DirWays-1:0] c_ways;
  dir_payload_t [DirWays-1:0] c_decoded;
  logic         [DirWays-1:0] c_corrected_raw;
  logic         [DirWays-1:0] c_uncorrectable_raw;

  for (genvar way = 0; way < DirWays; way++) begin : g_decode
    assign c_ways[way] = c_row_q[way*DirEntryW+:DirEntryW];

    scn_secded_decode #(
        .DataW (DirPayloadW),
        .CheckW(DirEccW)
    ) u_decode (
        .data_i         (c_ways[way].payload),
        .check_i        (c_ways[way].check),
        .data_o         (c_decoded[way]),
        .corrected_o    (c_corrected_raw[way]),
        .uncorrectable_o(c_uncorrectable_raw[way])
    );
  end

  dir_payload_t [ DirWays-1:0] c_payload;
  logic         [ DirWays-1:0] c_corrected;
  logic         [ DirWays-1:0] c_uncorrectable;
  logic         [DirPlruW-1:0] c_plru;
  logic         [ DirWays-1:0] c_hit;
  tail_t                       c_tail;
  logic         [ DirWays-1:0] c_held;

  always_comb begin
    dir_write_t merges[3];
    merges[0] = oldest_write_q;
    merges[1] = older_write_q;
    merges[2] = w_write_q;
    c_plru = c_row_q[DirWays*DirEntryW+:DirPlruW];
    for (int unsigned way = 0; way < DirWays; way++) begin
      // An uncorrectable way is dropped: it reads as invalid and is written back so.
      c_payload[way]       = c_uncorrectable_raw[way] ? '0 : c_decoded[way];
      c_corrected[way]     = c_corrected_raw[way];
      c_uncorrectable[way] = c_uncorrectable_raw[way];
    end
    for (int unsigned index = 0; index < 3; index++) begin
      if (merges[index].valid && (merges[index].set == c_q.set)) begin
        c_payload[merges[index].way] = merges[index].payload;
        c_corrected[merges[index].way] = 1'b0;
        c_uncorrectable[merges[index].way] = 1'b0;
        c_plru = (c_plru & ~merges[index].plru_mask)
            | (merges[index].plru & merges[index].plru_mask);
      end
    end
    for (int unsigned way = 0; way < DirWays; way++) begin
      c_hit[way] = (c_payload[way].state != DirInvalid) && (c_payload[way].tag == c_q.tag);
    end
    c_tail = tail_after(c_tail_q, w_chain_q, c_q.entry, c_q.view.line);
    c_held = held_after(c_held_q, w_chain_q, c_q.entry, c_q.set);
  end

  // D: DECISION
  dir_pipe_op_t                d_q;
  dir_payload_t [ DirWays-1:0] d_payload_q;
  logic         [ DirWays-1:0] d_corrected_q;
  logic         [ DirWays-1:0] d_uncorrectable_q;
  logic         [DirPlruW-1:0] d_plru_q;
  logic         [ DirWays-1:0] d_hit_q;
  tail_t                       d_tail_q;
  logic         [ DirWays-1:0] d_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_q.valid <= 1'b0;
    end else begin
      d_q.valid <= c_q.valid;
    end
    d_q.op            <= c_q.op;
    d_q.entry         <= c_q.entry;
    d_q.set           <= c_q.set;
    d_q.tag           <= c_q.tag;
    d_q.view          <= c_q.view;
    d_payload_q       <= c_payload;
    d_corrected_q     <= c_corrected;
    d_uncorrectable_q <= c_uncorrectable;
    d_plru_q          <= c_plru;
    d_hit_q           <= c_hit;
    d_tail_q          <= c_tail;
    d_held_q          <= c_held;
  end

  dir_payload_t [ DirWays-1:0] d_payload;
  logic         [ DirWays-1:0] d_repair;
  logic         [ DirWays-1:0] d_uncorrectable;
  logic         [DirPlruW-1:0] d_plru;
  logic         [ DirWays-1:0] d_hit;
  tail_t                       d_tail;
  logic         [ DirWays-1:0] d_held;

  // The op in W, one cycle younger than the writes C merged
  always_comb begin
    d_payload       = d_payload_q;
    d_repair        = d_corrected_q | d_uncorrectable_q;
    d_uncorrectable = d_uncorrectable_q;
    d_plru          = d_plru_q;
    d_hit           = d_hit_q;
    if (w_write_q.valid && (w_write_q.set == d_q.set)) begin
      d_payload[w_write_q.way] = w_write_q.payload;
      d_repair[w_write_q.way] = 1'b0;
      d_uncorrectable[w_write_q.way] = 1'b0;
      d_plru = (d_plru & ~w_write_q.plru_mask) | (w_write_q.plru & w_write_q.plru_mask);
      d_hit[w_write_q.way] = (w_write_q.payload.state != DirInvalid)
          && (w_write_q.payload.tag == d_q.tag);
    end
    d_tail = tail_after(d_tail_q, w_chain_q, d_q.entry, d_q.view.line);
    d_held = held_after(d_held_q, w_chain_q, d_q.entry, d_q.set);
  end

  dir_outcome_t  outcome;
  dir_write_t    d_write;
  chain_update_t d_chain;
  dir_error_t    d_error;
  logic          d_eviction;
  logic          d_putm_stale;

  scn_home_dir_decide u_decide (
      .count_log2_i     (config_i.count_log2),
      .index_i          (config_i.index),
      .op_i             (d_q),
      .payload_i        (d_payload),
      .repair_i         (d_repair),
      .uncorrectable_i  (d_uncorrectable),
      .plru_i           (d_plru),
      .hit_i            (d_hit),
      .tail_i           (d_tail),
      .held_i           (d_held),
      .next_line_valid_i(dir.view[d_q.entry].next_line_valid),
      .outcome_o        (outcome),
      .write_o          (d_write),
      .chain_o          (d_chain),
      .error_o          (d_error),
      .eviction_o       (d_eviction),
      .putm_stale_o     (d_putm_stale)
  );

  assign dir.outcome = outcome;

  // W: ENCODE AND WRITE
  dir_error_t w_error_q;
  logic       w_eviction_q;
  logic       w_putm_stale_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_write_q.valid      <= 1'b0;
      older_write_q.valid  <= 1'b0;
      oldest_write_q.valid <= 1'b0;
      w_chain_q.valid      <= 1'b0;
      w_error_q.valid      <= 1'b0;
      w_eviction_q         <= 1'b0;
      w_putm_stale_q       <= 1'b0;
    end else begin
      w_write_q.valid      <= d_write.valid;
      older_write_q.valid  <= w_write_q.valid;
      oldest_write_q.valid <= older_write_q.valid;
      w_chain_q.valid      <= d_chain.valid;
      w_error_q.valid      <= d_error.valid;
      w_eviction_q         <= d_eviction;
      w_putm_stale_q       <= d_putm_stale;
    end
    w_write_q.set            <= d_write.set;
    w_write_q.way            <= d_write.way;
    w_write_q.payload        <= d_write.payload;
    w_write_q.plru           <= d_write.plru;
    w_write_q.plru_mask      <= d_write.plru_mask;
    older_write_q.set        <= w_write_q.set;
    older_write_q.way        <= w_write_q.way;
    older_write_q.payload    <= w_write_q.payload;
    older_write_q.plru       <= w_write_q.plru;
    older_write_q.plru_mask  <= w_write_q.plru_mask;
    oldest_write_q.set       <= older_write_q.set;
    oldest_write_q.way       <= older_write_q.way;
    oldest_write_q.payload   <= older_write_q.payload;
    oldest_write_q.plru      <= older_write_q.plru;
    oldest_write_q.plru_mask <= older_write_q.plru_mask;
    w_chain_q.entry          <= d_chain.entry;
    w_chain_q.set            <= d_chain.set;
    w_chain_q.line_tail      <= d_chain.line_tail;
    w_chain_q.line           <= d_chain.line;
    w_chain_q.victim_tail    <= d_chain.victim_tail;
    w_chain_q.victim         <= d_chain.victim;
    w_chain_q.ended          <= d_chain.ended;
    w_chain_q.hold           <= d_chain.hold;
    w_chain_q.free_way       <= d_chain.free_way;
    w_chain_q.way            <= d_chain.way;
    w_error_q.uncorrectable  <= d_error.uncorrectable;
    w_error_q.way            <= d_error.way;
    w_error_q.set            <= d_error.set;
    w_error_q.tile           <= d_error.tile;
  end

  // The walk writes every way invalid with good check bits and clears the pseudo-LRU bits.
  dir_payload_t               encode_payload;
  logic         [DirEccW-1:0] encode_check;
  dir_way_t                   encoded_way;

  assign encode_payload = walking_q ? '0 : w_write_q.payload;

  scn_secded_encode #(
      .DataW (DirPayloadW),
      .CheckW(DirEccW)
  ) u_encode (
      .data_i (encode_payload),
      .check_o(encode_check)
  );

  assign encoded_way = '{check: encode_check, payload: encode_payload};

  always_comb begin
    ram_we    = walking_q || w_write_q.valid;
    ram_waddr = walking_q ? walk_set_q : w_write_q.set;
    ram_wdata = '0;
    ram_wmask = '0;
    for (int unsigned way = 0; way < DirWays; way++) begin
      ram_wdata[way*DirEntryW+:DirEntryW] = encoded_way;
    end
    if (walking_q) begin
      ram_wmask = '1;
    end else begin
      ram_wdata[DirWays*DirEntryW+:DirPlruW] = w_write_q.plru;
      ram_wmask[w_write_q.way*DirEntryW+:DirEntryW] = '1;
      ram_wmask[DirWays*DirEntryW+:DirPlruW] = w_write_q.plru_mask;
    end
  end

  // Timeouts and the caching-tile table are the entries' concern.
  logic unused_config;
  assign unused_config = ^{config_i.enable, config_i.recovery, config_i.first_tile,
                           config_i.probe_timeout, config_i.unblock_timeout, config_i.incarnation,
                           config_i.tile_valid, config_i.tile_number};

  // ERRORS AND COUNTS
  always_comb begin
    err.valid           = w_error_q.valid;
    err.report.cls      = w_error_q.uncorrectable ? HomeErrDirUncorrected : HomeErrDirCorrected;
    err.report.addr     = PaddrW'({w_error_q.way, w_error_q.set, LineOffsetW'(0)});
    err.report.tile     = w_error_q.tile;
    err.report.domain   = '0;
    counts_o            = '0;
    counts_o.eviction   = w_eviction_q;
    counts_o.putm_stale = w_putm_stale_q;
  end

endmodule
