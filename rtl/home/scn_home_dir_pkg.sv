// Records passed between the transaction entries and the directory pipeline.
package scn_home_dir_pkg;
  import scn_pkg::*;
  import scn_home_pkg::*;

  // OPS
  typedef enum logic [1:0] {
    DirOpLookup = 2'd0,
    DirOpStart  = 2'd1,
    DirOpEnd    = 2'd2
  } dir_op_e;

  typedef enum logic [1:0] {
    DirLinked  = 2'd0,
    DirStarted = 2'd1,
    DirWaitWay = 2'd2,
    DirEnded   = 2'd3
  } dir_result_e;

  // TRANSACTION ENTRIES
  // Header fields of the request, read from the packet's first entry
  typedef struct packed {
    home_kind_e              kind;
    logic                    recovery;
    logic [PaddrW-1:0]       target;
    logic [PacketLenW-1:0]   length;
    logic [TileW-1:0]        source_tile;
    logic [CtIndexW-1:0]     tile_index;
    logic [DomainW-1:0]      domain;
    logic [IncarnationW-1:0] incarnation;
    logic [CohReqTagW-1:0]   req_tag;
    logic [CohGenW-1:0]      req_gen;
    logic [PaddrW-1:0]       ack_addr;
    logic [PaddrW-1:0]       return_addr;
    logic [CoreTagW-1:0]     core_tag;
    logic                    core;
    logic [WordsPerLine-1:0] word_poison;
  } entry_request_t;

  // PHASES OF A TRANSACTION ENTRY
  typedef enum logic [3:0] {
    PhaseFree = 4'd0,
    PhaseLookup = 4'd1,  // lookup pending
    PhaseLinked = 4'd2,
    PhaseStart = 4'd3,  // start pending
    PhaseWaitWay = 4'd4,
    PhaseActive = 4'd5,
    PhaseEnd = 4'd6,  // end pending
    PhasePipe = 4'd7,  // its op is in the pipeline
    PhaseDone = 4'd8  // READ or WRITE line ended, or a refused request, until the reply has left
  } phase_e;

  // ENTRY AS THE PIPELINE SEES IT
  typedef struct packed {
    logic [LineW-1:0]        line;
    logic                    line_tail;
    logic [LineW-1:0]        victim;
    logic                    victim_tail;
    logic                    victim_valid;
    logic                    way_valid;
    logic [DirWayW-1:0]      way;
    logic                    next_line_valid;
    home_kind_e              kind;
    logic                    recovery;
    logic [TileW-1:0]        tile;
    logic [CtIndexW-1:0]     tile_index;
    logic [IncarnationW-1:0] incarnation;
    dir_state_e              found_state;      // the line's entry at the start, or the victim's
    logic [HolderW-1:0]      found_holders;
    logic                    owner_kept;       // the probed owner kept a shared copy
  } dir_view_t;

  // OUTCOME OF AN OP IN D
  typedef struct packed {
    logic                    valid;
    dir_op_e                 op;
    logic [EntryW-1:0]       entry;
    dir_result_e             result;
    logic [EntryW-1:0]       pred;              // linked: the tail found
    logic                    pred_victim;       // linked on the tail's victim link
    logic                    way_valid;         // started: the way held
    logic [DirWayW-1:0]      way;
    dir_state_e              found_state;
    logic [HolderW-1:0]      found_holders;
    logic                    victim_valid;      // started: a directory eviction
    logic [LineW-1:0]        victim;
    logic [CachingTiles-1:0] probe_mask;
    logic                    probe_invalidate;
    grant_e                  grant;
    logic                    putm_write;        // a PUTM that DRAM takes; else stale
  } dir_outcome_t;

  // Owner entry of a requester: {4'b0, incarnation, index}
  function automatic logic [HolderW-1:0] owner_holders(logic [CtIndexW-1:0] index,
                                                       logic [IncarnationW-1:0] incarnation);
    return HolderW'({incarnation, index});
  endfunction

  function automatic logic owner_matches(dir_state_e state, logic [HolderW-1:0] holders,
                                         logic [CtIndexW-1:0] index,
                                         logic [IncarnationW-1:0] incarnation);
    return (state == DirOwned) && (holders == owner_holders(index, incarnation));
  endfunction

  // PIPELINE RECORDS
  typedef struct packed {
    logic [DirEccW-1:0] check;
    dir_payload_t       payload;
  } dir_way_t;

  // One way and the pseudo-LRU bits of its path
  typedef struct packed {
    logic                valid;
    logic [DirSetW-1:0]  set;
    logic [DirWayW-1:0]  way;
    dir_payload_t        payload;
    logic [DirPlruW-1:0] plru;
    logic [DirPlruW-1:0] plru_mask;
  } dir_write_t;

  // What an op in D changed in the entry table, for the ops behind it
  typedef struct packed {
    logic               valid;
    logic [EntryW-1:0]  entry;
    logic [DirSetW-1:0] set;
    logic               line_tail;
    logic [LineW-1:0]   line;
    logic               victim_tail;
    logic [LineW-1:0]   victim;
    logic               ended;
    logic               hold;
    logic               free_way;
    logic [DirWayW-1:0] way;
  } chain_update_t;

  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic              victim;
  } tail_t;

  typedef struct packed {
    logic               valid;
    dir_op_e            op;
    logic [EntryW-1:0]  entry;
    logic [DirSetW-1:0] set;
    logic [DirTagW-1:0] tag;
    dir_view_t          view;
  } dir_pipe_op_t;

  typedef struct packed {
    logic               valid;
    logic               uncorrectable;
    logic [DirWayW-1:0] way;
    logic [DirSetW-1:0] set;
    logic [TileW-1:0]   tile;
  } dir_error_t;

  // FUNCTIONS
  // Line of a directory entry: its tag and set with the home's interleave bits put back.
  function automatic logic [LineW-1:0] entry_line(logic [DirTagW-1:0] tag, logic [DirSetW-1:0] set,
                                                  logic [1:0] count_log2,
                                                  logic [MaxCountLog2-1:0] index);
    logic [LineW-1:0] squeezed;
    squeezed = {tag, set};
    unique case (count_log2)
      2'd0: return squeezed;
      2'd1: return {squeezed[LineW-2:PageLineW], index[0], squeezed[PageLineW-1:0]};
      2'd2: return {squeezed[LineW-3:PageLineW], index[1:0], squeezed[PageLineW-1:0]};
      default: return {squeezed[LineW-4:PageLineW], index[2:0], squeezed[PageLineW-1:0]};
    endcase
  endfunction

  // Victim among the candidate ways: follow the tree, turning where a side has no candidate.
  function automatic logic [DirWayW-1:0] plru_victim(logic [DirWays-1:0] candidates,
                                                     logic [DirPlruW-1:0] plru);
    logic       half;
    logic       quarter;
    logic       leaf;
    logic [3:0] half_ways;
    logic [1:0] pair;
    half      = plru[0] ? (candidates[7:4] != '0) : (candidates[3:0] == '0);
    half_ways = half ? candidates[7:4] : candidates[3:0];
    quarter   = plru[1+half] ? (half_ways[3:2] != '0) : (half_ways[1:0] == '0);
    pair      = quarter ? half_ways[3:2] : half_ways[1:0];
    leaf      = plru[3+{half, quarter}] ? pair[1] : !pair[0];
    return {half, quarter, leaf};
  endfunction

  // Path bits of a way, set to point away from it
  function automatic logic [DirPlruW-1:0] plru_mask_of(logic [DirWayW-1:1] pair);
    logic [DirPlruW-1:0] mask;
    mask = '0;
    mask[0] = 1'b1;
    mask[1+pair[2]] = 1'b1;
    mask[3+pair] = 1'b1;
    return mask;
  endfunction

  function automatic logic [DirPlruW-1:0] plru_touch(logic [DirWayW-1:0] way);
    logic [DirPlruW-1:0] bits;
    bits = '0;
    bits[0] = !way[2];
    bits[1+way[2]] = !way[1];
    bits[3+way[2:1]] = !way[0];
    return bits;
  endfunction

  function automatic logic [DirWayW-1:0] lowest_way(logic [DirWays-1:0] ways);
    logic [DirWayW-1:0] way;
    way = '0;
    for (int i = DirWays - 1; i >= 0; i--) begin
      if (ways[i]) begin
        way = DirWayW'(i);
      end
    end
    return way;
  endfunction

  function automatic logic [EntryW-1:0] lowest_entry(logic [HomeEntries-1:0] entries);
    logic [EntryW-1:0] entry;
    entry = '0;
    for (int i = HomeEntries - 1; i >= 0; i--) begin
      if (entries[i]) begin
        entry = EntryW'(i);
      end
    end
    return entry;
  endfunction

  // Chain and held ways of an op, corrected by the op ahead of it in W. Each function reads only its
  // part of the update, so the rest is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tail_t tail_after(tail_t tail, chain_update_t update, logic [EntryW-1:0] entry,
                                       logic [LineW-1:0] line);
    tail_t result;
    result = tail;
    if (update.valid) begin
      if (update.ended && tail.valid && (tail.entry == update.entry)) begin
        result.valid = 1'b0;
      end
      if (update.line_tail && (update.line == line) && (update.entry != entry)) begin
        result = '{valid: 1'b1, entry: update.entry, victim: 1'b0};
      end
      if (update.victim_tail && (update.victim == line)) begin
        result = '{valid: 1'b1, entry: update.entry, victim: 1'b1};
      end
    end
    return result;
  endfunction

  function automatic logic [DirWays-1:0] held_after(logic [DirWays-1:0] held, chain_update_t update,
                                                    logic [EntryW-1:0] entry,
                                                    logic [DirSetW-1:0] set);
    logic [DirWays-1:0] result;
    result = held;
    if (update.valid && (update.set == set) && (update.entry != entry)) begin
      if (update.hold) begin
        result[update.way] = 1'b1;
      end
      if (update.free_way) begin
        result[update.way] = 1'b0;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


endpackage
