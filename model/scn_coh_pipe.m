-- Home agent directory pipeline and transaction chain, cycle by cycle, against an atomic reference

-- SIZES
const
  WAYS: 2;                -- one directory set
  LINES: 3;               -- every line maps to that set
  TILES: 2;               -- caching tiles
  ENTRIES: 3;             -- transaction entries
  REQUESTS: 3;            -- requests per run

type
  way_t: 0..WAYS-1;
  line_t: scalarset(LINES);
  tile_t: scalarset(TILES);
  entry_t: 0..ENTRIES-1;
  budget_t: 0..REQUESTS;

  state_t: enum { I, S, O };

  -- line, sharers and owner are undefined where the state does not use them
  dir_entry_t: record
    state: state_t;
    line: line_t;
    sharers: array [tile_t] of boolean;
    owner: tile_t;
  end;

  set_t: record
    ways: array [way_t] of dir_entry_t;
    lru: way_t;                 -- pseudo-LRU: the way to evict first
  end;

  -- a masked write of one way and its pseudo-LRU bits
  write_t: record
    way: way_t;
    entry: dir_entry_t;
  end;

  kind_t: enum { GETS, GETM, PUTM };

  -- QUEUED: the op waits for the grant, ISSUED: it is in the pipeline
  phase_t: enum { LOOKUP_QUEUED, LOOKUP_ISSUED, CHAINED, START_QUEUED, START_ISSUED, NO_WAY,
                  ACTIVE, END_QUEUED, END_ISSUED };

  transaction_t: record
    phase: phase_t;             -- undefined: entry free
    kind: kind_t;
    tile: tile_t;
    line: line_t;
    way: way_t;                 -- way held, undefined when none
    victim: line_t;             -- undefined when none
    next_line: entry_t;         -- chain links, undefined when none
    next_victim: entry_t;
    line_tail: boolean;         -- youngest entry on its line
    victim_tail: boolean;       -- youngest entry on its victim line
    found: dir_entry_t;         -- the line's entry at the start
    kept: boolean;              -- the owner kept a shared copy
  end;

  op_kind_t: enum { LOOKUP, START, FINISH };
  result_t: enum { LINKED, STARTED, WAITING, ENDED };

  op_t: record
    entry: entry_t;
    kind: op_kind_t;
    line: line_t;
    view: set_t;                -- read in X, bypassed in C and D
    busy: array [way_t] of boolean;     -- ways held by other entries
    tail: entry_t;              -- chain lookup, undefined when the line is free
    through_victim: boolean;    -- the tail was found by its victim line
    result: result_t;           -- decided in D
    way: way_t;                 -- STARTED: way taken; ENDED: way released or handed on
    victim: line_t;             -- STARTED: victim taken
    write: write_t;             -- ENDED: the set write in W
    handed: boolean;            -- ENDED: the way passed to the next entry on the line
  end;

  -- X exists only within a cycle: the op granted reads the RAM and moves to R
  stage_t: enum { R, C, D, W };

var
  pipe: array [stage_t] of op_t;
  ram: set_t;
  written: array [0..1] of write_t;     -- the writes of one and two cycles ago
  entries: array [entry_t] of transaction_t;
  lookups: array [entry_t] of entry_t;  -- entries with a lookup pending, oldest first
  issued: budget_t;

  -- atomic reference, one transaction at a time in chain order
  reference: array [line_t] of dir_entry_t;

-- DIRECTORY ENTRIES
function invalid_entry(): dir_entry_t;
var d: dir_entry_t;
begin
  undefine d;
  d.state := I;
  return d;
end;

function owned_entry(l: line_t; t: tile_t): dir_entry_t;
var d: dir_entry_t;
begin
  undefine d;
  d.state := O;
  d.line := l;
  d.owner := t;
  return d;
end;

function shared_entry(l: line_t): dir_entry_t;
var d: dir_entry_t;
begin
  undefine d;
  d.state := S;
  d.line := l;
  for t: tile_t do
    d.sharers[t] := false;
  end;
  return d;
end;

-- way of the line, WAYS when absent
function way_of(v: set_t; l: line_t): 0..WAYS;
begin
  for w: way_t do
    if v.ways[w].state != I then
      if v.ways[w].line = l then
        return w;
      end;
    end;
  end;
  return WAYS;
end;

function entry_of(v: set_t; l: line_t): dir_entry_t;
var w: 0..WAYS;
begin
  w := way_of(v, l);
  if w = WAYS then
    return invalid_entry();
  end;
  return v.ways[w];
end;

function touched(w: way_t): way_t;
begin
  return (w + 1) % WAYS;
end;

procedure apply_write(var v: set_t; x: write_t);
begin
  if !isundefined(x.way) then
    v.ways[x.way] := x.entry;
    v.lru := touched(x.way);
  end;
end;

-- an empty way no entry holds, WAYS when none
function free_way(v: set_t; busy: array [way_t] of boolean): 0..WAYS;
begin
  for w: way_t do
    if v.ways[w].state = I & !busy[w] then
      return w;
    end;
  end;
  return WAYS;
end;

-- pseudo-LRU order from the LRU way, skipping held ways
function victim_way(v: set_t; busy: array [way_t] of boolean): 0..WAYS;
var w: way_t;
begin
  for i: 0..WAYS-1 do
    w := (v.lru + i) % WAYS;
    if v.ways[w].state != I & !busy[w] then
      return w;
    end;
  end;
  return WAYS;
end;

-- HOME DECISIONS
-- The entry a transaction leaves behind, from the entry it started on.
function final_entry(t: transaction_t): dir_entry_t;
var d: dir_entry_t;
begin
  switch t.kind
  case GETS:
    switch t.found.state
    case I:
      return owned_entry(t.line, t.tile);
    case S:
      d := t.found;
      d.sharers[t.tile] := true;
      return d;
    case O:
      if t.found.owner = t.tile then
        return owned_entry(t.line, t.tile);
      end;
      d := shared_entry(t.line);
      d.sharers[t.found.owner] := t.kept;
      d.sharers[t.tile] := true;
      return d;
    endswitch;
  case GETM:
    return owned_entry(t.line, t.tile);
  case PUTM:
    if t.found.state = O then
      if t.found.owner = t.tile then
        return invalid_entry();
      end;
    end;
    return t.found;
  endswitch;
end;

-- only a GETS that probes another owner has an outcome to report
function may_keep(t: transaction_t): boolean;
begin
  return t.kind = GETS & t.found.state = O & t.found.owner != t.tile;
end;

function head_phase(p: phase_t): boolean;
begin
  return p = START_QUEUED | p = START_ISSUED | p = NO_WAY | p = ACTIVE | p = END_QUEUED
    | p = END_ISSUED;
end;

function queued(e: entry_t): boolean;
begin
  return !isundefined(entries[e].phase)
    & (entries[e].phase = LOOKUP_QUEUED | entries[e].phase = START_QUEUED
       | entries[e].phase = END_QUEUED);
end;

function any_queued(): boolean;
begin
  return exists e: entry_t do queued(e) endexists;
end;

function pipe_empty(): boolean;
begin
  return forall s: stage_t do isundefined(pipe[s].kind) endforall;
end;

function waiting_for_way(): boolean;
begin
  return exists e: entry_t do
    !isundefined(entries[e].phase) & entries[e].phase = NO_WAY
  endexists;
end;

function free_entry(): 0..ENTRIES;
begin
  for e: entry_t do
    if isundefined(entries[e].phase) then
      return e;
    end;
  end;
  return ENTRIES;
end;

-- X GRANT AND DIRECTORY READ
-- The read returns the set as it was before this cycle's write.
function granted(e: entry_t): op_t;
var o: op_t;
begin
  undefine o;
  o.entry := e;
  o.line := entries[e].line;
  switch entries[e].phase
  case LOOKUP_QUEUED:
    o.kind := LOOKUP;
  case START_QUEUED:
    o.kind := START;
  else
    o.kind := FINISH;
  endswitch;
  if o.kind != FINISH then
    o.view := ram;
  end;
  return o;
end;

procedure issue(e: entry_t);
begin
  alias t: entries[e] do
    switch t.phase
    case LOOKUP_QUEUED:
      t.phase := LOOKUP_ISSUED;
    case START_QUEUED:
      t.phase := START_ISSUED;
    else
      t.phase := END_ISSUED;
    endswitch;
  end;
end;

-- R CHAIN LOOKUP AND HELD WAYS
-- Reads the entries as registered at the start of the cycle.
procedure lookup(var q: op_t);
begin
  if isundefined(q.kind) then
    return;
  end;
  if q.kind != FINISH then
    for w: way_t do
      q.busy[w] := false;
    end;
    for e: entry_t do
      if e != q.entry & !isundefined(entries[e].phase) then
        if !isundefined(entries[e].way) then
          q.busy[entries[e].way] := true;
        end;
      end;
    end;
  end;
  if q.kind = LOOKUP then
    for e: entry_t do
      alias t: entries[e] do
        if !isundefined(t.phase) & e != q.entry then
          if t.line = q.line & t.line_tail then
            assert isundefined(q.tail) "two tails on one line";
            q.tail := e;
            q.through_victim := false;
          end;
          if !isundefined(t.victim) then
            if t.victim = q.line & t.victim_tail then
              assert isundefined(q.tail) "two tails on one line";
              q.tail := e;
              q.through_victim := true;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- BYPASS FROM THE OP IN W
-- That op decided after the lookup of every op behind it, and writes after their read.
procedure bypass(var q: op_t; p: op_t);
begin
  if isundefined(q.kind) | isundefined(p.kind) then
    return;
  end;
  if q.kind = FINISH then
    return;
  end;

  -- set
  apply_write(q.view, p.write);

  -- held ways
  if p.result = STARTED & !isundefined(p.way) then
    q.busy[p.way] := true;
  end;
  if p.result = ENDED & !isundefined(p.way) & !p.handed then
    q.busy[p.way] := false;
  end;

  -- chain
  if q.kind = LOOKUP then
    if p.kind = LOOKUP & p.line = q.line then
      q.tail := p.entry;
      q.through_victim := false;
    end;
    if p.result = STARTED & !isundefined(p.victim) then
      if p.victim = q.line then
        q.tail := p.entry;
        q.through_victim := true;
      end;
    end;
    if p.result = ENDED & !isundefined(q.tail) then
      if q.tail = p.entry then
        undefine q.tail;
        undefine q.through_victim;
      end;
    end;
  end;
end;

-- D DECISION
procedure link(tail: entry_t; through_victim: boolean; e: entry_t);
begin
  alias p: entries[tail] do
    assert !isundefined(p.phase) "link to a free entry";
    if through_victim then
      assert p.victim_tail & isundefined(p.next_victim) "victim link taken twice";
      p.next_victim := e;
      p.victim_tail := false;
    else
      assert p.line_tail & isundefined(p.next_line) "line link taken twice";
      p.next_line := e;
      p.line_tail := false;
    end;
  end;
end;

procedure start(var q: op_t);
var h: 0..WAYS;
    f: 0..WAYS;
    v: 0..WAYS;
begin
  alias t: entries[q.entry] do
    h := way_of(q.view, t.line);
    t.found := entry_of(q.view, t.line);
    assert t.found = reference[t.line] "a start saw another entry than the reference";
    if h < WAYS then
      if !isundefined(t.way) then
        assert t.way = h "the way held is not the line's way";
      end;
      t.way := h;
    elsif t.kind != PUTM then
      if isundefined(t.way) then
        f := free_way(q.view, q.busy);
        if f < WAYS then
          t.way := f;
        else
          v := victim_way(q.view, q.busy);
          if v < WAYS then
            t.way := v;
            t.victim := q.view.ways[v].line;
            t.victim_tail := true;
            assert q.view.ways[v] = reference[t.victim] "a victim differs from the reference";
          end;
        end;
      else
        assert q.view.ways[t.way].state = I "the way handed on holds another line";
      end;
    end;

    if t.kind != PUTM & isundefined(t.way) then
      t.phase := NO_WAY;
      undefine t.found;
      q.result := WAITING;
    else
      t.phase := ACTIVE;
      q.result := STARTED;
      if !isundefined(t.way) then
        q.way := t.way;
      end;
      if !isundefined(t.victim) then
        q.victim := t.victim;
      end;
    end;
  end;
end;

procedure finish(var q: op_t);
var f: dir_entry_t;
begin
  alias t: entries[q.entry] do
    f := final_entry(t);
    assert t.found = reference[t.line] "a line's entry changed under its transaction";
    reference[t.line] := f;
    if !isundefined(t.victim) then
      reference[t.victim] := invalid_entry();
    end;

    if f != t.found then
      assert !isundefined(t.way) "an entry changes without a way";
      q.write.way := t.way;
      q.write.entry := f;
    end;
    if !isundefined(t.way) then
      q.way := t.way;
    end;
    if !isundefined(t.victim) then
      q.victim := t.victim;
    end;
    q.handed := false;

    -- the chain starts the next entries, and the way passes to the next on the line
    if !isundefined(t.next_line) then
      alias n: entries[t.next_line] do
        assert n.phase = CHAINED "the next entry on the line is not chained";
        n.phase := START_QUEUED;
        if !isundefined(t.way) then
          n.way := t.way;
          q.handed := true;
        end;
      end;
    end;
    if !isundefined(t.next_victim) then
      alias n: entries[t.next_victim] do
        assert n.phase = CHAINED "the next entry on the victim line is not chained";
        n.phase := START_QUEUED;
      end;
    end;

    -- a way freed, so the entries waiting for one try again
    if !isundefined(t.way) & !q.handed then
      for e: entry_t do
        if !isundefined(entries[e].phase) then
          if entries[e].phase = NO_WAY then
            entries[e].phase := START_QUEUED;
          end;
        end;
      end;
    end;

    undefine t;
    q.result := ENDED;
  end;
end;

procedure decide(var q: op_t);
begin
  alias t: entries[q.entry] do
    switch q.kind
    case LOOKUP:
      t.line_tail := true;
      if !isundefined(q.tail) then
        link(q.tail, q.through_victim, q.entry);
        t.phase := CHAINED;
        q.result := LINKED;
      else
        start(q);
      end;
    case START:
      start(q);
    case FINISH:
      finish(q);
    endswitch;
  end;

  -- only what W and the bypass read stays defined
  undefine q.view;
  undefine q.busy;
  undefine q.tail;
  undefine q.through_victim;
end;

-- W SET WRITE
procedure write_set(p: op_t);
begin
  if !isundefined(p.kind) then
    if !isundefined(p.write.way) then
      alias old: ram.ways[p.write.way] do
        if old.state != I then
          -- the way holds the line itself or the victim its transaction evicts
          if old.line != p.line then
            assert !isundefined(p.victim) "a write overwrote a line it does not hold";
            assert old.line = p.victim "a write overwrote a line it does not hold";
          end;
        end;
      end;
      apply_write(ram, p.write);
    end;
  end;
end;

-- X GRANT ORDER
-- Ends first, because they free entries and ways, then starts, each lowest entry first, then the
-- oldest lookup. Lookups keep their order, so the lines of one packet chain in the same order.
function grant(): 0..ENTRIES;
begin
  for e: entry_t do
    if !isundefined(entries[e].phase) then
      if entries[e].phase = END_QUEUED then
        return e;
      end;
    end;
  end;
  for e: entry_t do
    if !isundefined(entries[e].phase) then
      if entries[e].phase = START_QUEUED then
        return e;
      end;
    end;
  end;
  if !isundefined(lookups[0]) then
    return lookups[0];
  end;
  return ENTRIES;
end;

procedure pop_lookup();
begin
  for i: 0..ENTRIES-2 do
    if isundefined(lookups[i+1]) then
      undefine lookups[i];
    else
      lookups[i] := lookups[i+1];
    end;
  end;
  undefine lookups[ENTRIES-1];
end;

procedure push_lookup(e: entry_t);
var done: boolean;
begin
  done := false;
  for i: entry_t do
    if !done & isundefined(lookups[i]) then
      lookups[i] := e;
      done := true;
    end;
  end;
end;

-- CYCLE
procedure cycle();
var x: op_t;
    g: 0..ENTRIES;
begin
  undefine x;
  g := grant();
  if g < ENTRIES then
    x := granted(g);
    if entries[g].phase = LOOKUP_QUEUED then
      pop_lookup();
    end;
    issue(g);
  end;

  lookup(pipe[R]);

  -- C: the writes the read missed, oldest first, then the op in W
  if !isundefined(pipe[C].kind) then
    if pipe[C].kind != FINISH then
      apply_write(pipe[C].view, written[1]);
      apply_write(pipe[C].view, written[0]);
    end;
  end;
  bypass(pipe[C], pipe[W]);

  if !isundefined(pipe[D].kind) then
    bypass(pipe[D], pipe[W]);
    decide(pipe[D]);
  end;

  write_set(pipe[W]);
  written[1] := written[0];
  if isundefined(pipe[W].kind) then
    undefine written[0];
  else
    written[0] := pipe[W].write;
  end;

  -- SHIFT
  pipe[W] := pipe[D];
  pipe[D] := pipe[C];
  pipe[C] := pipe[R];
  pipe[R] := x;
end;

-- START
-- Empty, or full with an owned and a shared line and the LRU way at either end.
ruleset full: boolean; lru: way_t; a: line_t; b: line_t; owner: tile_t do
  startstate "directory set"
  begin
    undefine pipe;
    undefine written;
    undefine entries;
    undefine lookups;
    issued := 0;
    for w: way_t do
      ram.ways[w] := invalid_entry();
    end;
    ram.lru := lru;
    if full & a != b then
      ram.ways[0] := owned_entry(a, owner);
      if WAYS > 1 then
        ram.ways[WAYS-1] := shared_entry(b);
        for t: tile_t do
          ram.ways[WAYS-1].sharers[t] := true;
        end;
      end;
    end;
    for l: line_t do
      reference[l] := entry_of(ram, l);
    end;
  end;
end;

-- CYCLES
-- At most one arrival per cycle: a request header or the last event of a transaction.
rule "cycle"
  !(pipe_empty() & !any_queued())
==>
begin
  cycle();
end;

-- While an entry waits for a way, no request to its set is taken off the input.
ruleset k: kind_t; t: tile_t; l: line_t do
  rule "cycle with a request"
    issued < REQUESTS & free_entry() < ENTRIES & !waiting_for_way()
  ==>
  var e: entry_t;
  begin
    e := free_entry();
    cycle();
    alias n: entries[e] do
      undefine n;
      n.phase := LOOKUP_QUEUED;
      n.kind := k;
      n.tile := t;
      n.line := l;
      n.line_tail := false;
    end;
    push_lookup(e);
    issued := issued + 1;
  end;
end;

ruleset e: entry_t; keep: boolean do
  rule "cycle with the last event of a transaction"
    !isundefined(entries[e].phase)
    & (entries[e].phase = ACTIVE) & (keep -> may_keep(entries[e]))
  ==>
  begin
    cycle();
    entries[e].phase := END_QUEUED;
    entries[e].kept := keep;
  end;
end;

-- COMPLETION
rule "all done"
  issued = REQUESTS & pipe_empty() & (forall e: entry_t do isundefined(entries[e].phase) endforall)
==>
begin
  for l: line_t do
    assert entry_of(ram, l) = reference[l] "directory differs from the reference";
  end;
end;

-- INVARIANTS
invariant "no two transactions on one line"
  forall a: entry_t do forall b: entry_t do
    (a < b & !isundefined(entries[a].phase) & !isundefined(entries[b].phase)
     & head_phase(entries[a].phase) & head_phase(entries[b].phase)) ->
      (entries[a].line != entries[b].line
       & (isundefined(entries[a].victim) | entries[a].victim != entries[b].line)
       & (isundefined(entries[b].victim) | entries[b].victim != entries[a].line))
  endforall endforall;

invariant "every chained entry has one link to it"
  forall e: entry_t do
    (!isundefined(entries[e].phase) & entries[e].phase = CHAINED) ->
    (exists p: entry_t do
       !isundefined(entries[p].phase)
       & ((!isundefined(entries[p].next_line) & entries[p].next_line = e)
          | (!isundefined(entries[p].next_victim) & entries[p].next_victim = e))
     endexists)
  endforall;

invariant "no entry linked twice"
  forall e: entry_t do forall a: entry_t do forall b: entry_t do
    (a < b & !isundefined(entries[a].phase) & !isundefined(entries[b].phase)) ->
    !(((!isundefined(entries[a].next_line) & entries[a].next_line = e)
       | (!isundefined(entries[a].next_victim) & entries[a].next_victim = e))
      & ((!isundefined(entries[b].next_line) & entries[b].next_line = e)
         | (!isundefined(entries[b].next_victim) & entries[b].next_victim = e)))
  endforall endforall endforall;

invariant "no line in two ways"
  forall a: way_t do forall b: way_t do
    (a < b & ram.ways[a].state != I & ram.ways[b].state != I) -> ram.ways[a].line != ram.ways[b].line
  endforall endforall;

invariant "no way held by two entries"
  forall a: entry_t do forall b: entry_t do
    (a < b & !isundefined(entries[a].phase) & !isundefined(entries[b].phase)
     & !isundefined(entries[a].way) & !isundefined(entries[b].way)) -> entries[a].way != entries[b].way
  endforall endforall;
