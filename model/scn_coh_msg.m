-- Directory coherence messages between two caching tiles, a DMA agent and one home

-- SIZES
const
  TILES: 2;
  LINES: 2;
  ENTRIES: 2;               -- home transaction entries
  OPERATIONS: 4;            -- longest tile program
  VALUES: 3;                -- every write takes the line's next value
  DMA: TILES;               -- agent number of the DMA agent
  DEPTH: 2;                 -- messages in every input buffer
  PROGRAMS: 5;

type
  tile_t: 0..TILES-1;
  agent_t: 0..TILES;
  line_t: 0..LINES-1;
  entry_t: 0..ENTRIES-1;
  value_t: 0..VALUES-1;
  incarnation_t: 0..1;
  slot_t: 0..DEPTH-1;
  depth_t: 0..DEPTH;
  program_t: 0..PROGRAMS-1;

  line_state_t: enum { INVALID, SHARED, EXCLUSIVE, MODIFIED };

  opcode_t: enum { GETS, GETM, PUTM, READ, WRITE, PROBE_SHARE, PROBE_INV,
                   DATA, PUT_ACK, PROBE_ACK, UNBLOCK, RDATA, ACK };

  message_t: record
    opcode: opcode_t;
    line: line_t;
    source: agent_t;
    incarnation: incarnation_t; -- requester's, echoed by DATA and PUT_ACK; the tile's in PROBE_ACK
    entry: entry_t;             -- home transaction tag, echoed by PROBE_ACK and UNBLOCK
    grant: line_state_t;        -- DATA
    kept: line_state_t;         -- PROBE_ACK
    dirty: boolean;             -- PROBE_ACK
    value: value_t;
  end;

  -- filled from slot 0, taken from any slot
  buffer_t: array [slot_t] of message_t;

  tile_set_t: array [tile_t] of boolean;

  -- TILE
  copy_t: record
    state: line_state_t;
    value: value_t;
  end;

  mshr_t: record
    line: line_t;
    opcode: opcode_t;           -- GETS or GETM
    store: boolean;             -- a store waits to merge
  end;

  writeback_t: record
    line: line_t;
    value: value_t;
    live: boolean;              -- ghost: the home has not taken the data
  end;

  operation_kind_t: enum { LOAD, STORE, EVICT, ANY, NONE };  -- ANY: the first three on any line

  operation_t: record
    kind: operation_kind_t;
    line: line_t;
  end;

  tile_state_t: record
    lines: array [line_t] of copy_t;
    mshr: mshr_t;
    writeback: writeback_t;
    unblock: array [entry_t] of boolean;  -- UNBLOCK owed for a DATA taken
    incarnation: incarnation_t;
    next: 0..OPERATIONS;
    resets: 0..1;               -- resets left
    reply_in: buffer_t;
    probe_in: buffer_t;
  end;

  -- HOME
  -- ENTRY_I with a line is a way reserved for a transaction that will fill it
  entry_state_t: enum { ENTRY_I, ENTRY_S, ENTRY_O };

  directory_t: record
    line: line_t;
    state: entry_state_t;
    sharers: tile_set_t;        -- ENTRY_S
    owner: tile_t;              -- ENTRY_O
    incarnation: incarnation_t; -- ENTRY_O
  end;

  phase_t: enum { QUEUED, VICTIM, PROBING, READY, AWAIT_UNBLOCK };

  probe_status_t: enum { AWAITED, DISCARDED };

  transaction_t: record
    opcode: opcode_t;
    line: line_t;
    requester: agent_t;
    incarnation: incarnation_t;
    value: value_t;             -- PUTM data, or dirty data from a probe
    dirty: boolean;             -- value came from a probe
    victim: line_t;
    phase: phase_t;
    chained: boolean;
    probes: array [tile_t] of probe_status_t;
    kept: boolean;              -- the probed owner kept SHARED
    unblock_lost: boolean;      -- ghost: the UNBLOCK can no longer come
    next_on_line: entry_t;
    next_on_victim: entry_t;
  end;

var
  program: program_t;
  tiles: array [tile_t] of tile_state_t;
  home_request_in: buffer_t;
  home_reply_in: buffer_t;
  directory: directory_t;
  transactions: array [entry_t] of transaction_t;
  memory: array [line_t] of value_t;
  dma_reply_in: buffer_t;
  dma_read_issued: boolean;
  dma_write_issued: boolean;
  dma_outstanding: 0..2;

  -- ghost
  last: array [line_t] of value_t;
  allowed: array [line_t] of array [value_t] of boolean;

-- PROGRAMS
function operation(t: tile_t; n: 0..OPERATIONS-1): operation_t;
var o: operation_t;
begin
  o.kind := NONE;
  o.line := 0;
  switch program
  case 0:
    -- write-back crossing probes, PUTM in flight over a reset
    if t = 0 then
      switch n
      case 0: o.kind := STORE;
      case 1: o.kind := EVICT;
      case 2: o.kind := STORE;
      else o.kind := EVICT;
      endswitch;
    else
      switch n
      case 0: o.kind := LOAD;
      case 1: o.kind := STORE;
      case 2: o.kind := LOAD;
      else
      endswitch;
    end;
  case 1:
    -- directory evictions and DMA on held lines
    if t = 0 then
      switch n
      case 0: o.kind := STORE;
      case 1: o.kind := LOAD; o.line := 1;
      else
      endswitch;
    else
      switch n
      case 0: o.kind := LOAD;
      case 1: o.kind := STORE; o.line := 1;
      else
      endswitch;
    end;
  case 2:
    -- upgrades and dirty transfers
    if t = 0 then
      switch n
      case 0: o.kind := LOAD;
      case 1: o.kind := STORE;
      case 2: o.kind := LOAD;
      else
      endswitch;
    else
      switch n
      case 0: o.kind := LOAD;
      case 1: o.kind := STORE;
      else
      endswitch;
    end;
  else
    if n < 2 then
      o.kind := ANY;
    end;
  endswitch;
  return o;
end;

function program_done(t: tile_t): boolean;
var o: operation_t;
begin
  if tiles[t].next = OPERATIONS then
    return true;
  end;
  o := operation(t, tiles[t].next);
  return o.kind = NONE;
end;

function chosen(t: tile_t; k: operation_kind_t; l: line_t): boolean;
var o: operation_t;
begin
  o := operation(t, tiles[t].next);
  if o.kind = ANY then
    return k = LOAD | k = STORE | k = EVICT;
  end;
  return k = o.kind & l = o.line;
end;

function chosen_operation(k: operation_kind_t; l: line_t): operation_t;
var o: operation_t;
begin
  o.kind := k;
  o.line := l;
  return o;
end;

function resets_of(t: tile_t): 0..1;
begin
  switch program
  case 0: if t = 0 then return 1; end;
  case 1, 2: if t = 1 then return 1; end;
  case 4: return 1;
  else
  endswitch;
  return 0;
end;

function dma_reads(): boolean;
begin
  return program = 1 | program = 3;
end;

function dma_writes(): boolean;
begin
  return program = 1 | program = 3;
end;

function dma_read_line(): line_t;
begin
  return 0;
end;

function dma_write_line(): line_t;
begin
  return 1;
end;

-- BUFFERS
function fill(b: buffer_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for s: slot_t do
    if !isundefined(b[s].opcode) then
      n := n + 1;
    end;
  end;
  return n;
end;

function has_space(b: buffer_t): boolean;
begin
  return fill(b) < DEPTH;
end;

procedure push(var b: buffer_t; m: message_t);
begin
  assert fill(b) < DEPTH "input buffer overflow";
  b[fill(b)] := m;
end;

procedure take(var b: buffer_t; s: slot_t);
begin
  for u: slot_t do
    if u >= s & u < DEPTH-1 then
      b[u] := b[u+1];
    end;
  end;
  undefine b[DEPTH-1];
end;

function home_message(opcode: opcode_t; l: line_t): message_t;
var m: message_t;
begin
  undefine m;
  m.opcode := opcode;
  m.line := l;
  return m;
end;

function message(opcode: opcode_t; l: line_t; source: agent_t): message_t;
var m: message_t;
begin
  undefine m;
  m.opcode := opcode;
  m.line := l;
  m.source := source;
  return m;
end;

-- GHOST VALUES
procedure write(l: line_t);
begin
  last[l] := (last[l] + 1) % VALUES;
  for w: value_t do
    allowed[l][w] := w = last[l];
  end;
end;

-- A tile reset discarded the line's only dirty copy, so memory's value may be
-- read until the next write.
procedure lose(l: line_t);
begin
  allowed[l][memory[l]] := true;
end;

-- TILE
function can_miss(t: tile_t; l: line_t): boolean;
begin
  return isundefined(tiles[t].mshr.line)
    & !(!isundefined(tiles[t].writeback.line) & tiles[t].writeback.line = l)
    & has_space(home_request_in);
end;

function can_issue(t: tile_t; o: operation_t): boolean;
var state: line_state_t;
begin
  state := tiles[t].lines[o.line].state;
  switch o.kind
  case LOAD:
    return state != INVALID | can_miss(t, o.line);
  case STORE:
    return state = EXCLUSIVE | state = MODIFIED | can_miss(t, o.line);
  case EVICT:
    return state != MODIFIED
      | (isundefined(tiles[t].writeback.line) & has_space(home_request_in));
  else
    return false;
  endswitch;
end;

procedure miss(t: tile_t; l: line_t; opcode: opcode_t);
var m: message_t;
begin
  alias c: tiles[t] do
    c.mshr.line := l;
    c.mshr.opcode := opcode;
    c.mshr.store := false;
    m := message(opcode, l, t);
    m.incarnation := c.incarnation;
    push(home_request_in, m);
  end;
end;

procedure issue(t: tile_t; o: operation_t);
var m: message_t;
begin
  alias c: tiles[t].lines[o.line] do
    switch o.kind
    case LOAD:
      if c.state != INVALID then
        assert allowed[o.line][c.value] "load hit returned a value other than the last written";
      else
        miss(t, o.line, GETS);
      end;
    case STORE:
      if c.state = EXCLUSIVE | c.state = MODIFIED then
        c.state := MODIFIED;
        write(o.line);
        c.value := last[o.line];
      else
        -- an upgrade gives up the SHARED copy
        c.state := INVALID;
        undefine c.value;
        miss(t, o.line, GETM);
        tiles[t].mshr.store := true;
      end;
    else
      if c.state = MODIFIED then
        alias w: tiles[t].writeback do
          w.line := o.line;
          w.value := c.value;
          w.live := true;
        end;
        m := message(PUTM, o.line, t);
        m.incarnation := tiles[t].incarnation;
        m.value := c.value;
        push(home_request_in, m);
      end;
      -- SHARED and EXCLUSIVE are dropped silently
      c.state := INVALID;
      undefine c.value;
    endswitch;
  end;
end;

-- The decision takes the tag and the write-back line in one step.
procedure serve_probe(t: tile_t; p: message_t);
var m: message_t;
begin
  m := message(PROBE_ACK, p.line, t);
  m.entry := p.entry;
  m.incarnation := tiles[t].incarnation;
  m.kept := INVALID;
  m.dirty := false;
  alias c: tiles[t].lines[p.line] do
    alias w: tiles[t].writeback do
      if c.state != INVALID then
        if c.state = MODIFIED then
          m.dirty := true;
          m.value := c.value;
        end;
        if p.opcode = PROBE_SHARE then
          c.state := SHARED;
          m.kept := SHARED;
        else
          c.state := INVALID;
          undefine c.value;
        end;
      elsif !isundefined(w.line) & w.line = p.line then
        -- also after the PUTM was written; the home decides whether it counts
        m.dirty := true;
        m.value := w.value;
        w.live := false;
        cover "probe answered from the write-back line" true;
      end;
    end;
  end;
  push(home_reply_in, m);
end;

procedure take_tile_reply(t: tile_t; m: message_t);
begin
  alias c: tiles[t] do
    switch m.opcode
    case DATA:
      if m.incarnation = c.incarnation then
        assert !isundefined(c.mshr.line) & c.mshr.line = m.line "DATA for a line no MSHR waits for";
        assert allowed[m.line][m.value] "DATA holds a value other than the last written";
        if c.mshr.opcode = GETS then
          assert m.grant = SHARED | m.grant = EXCLUSIVE "GETS granted MODIFIED";
          c.lines[m.line].state := m.grant;
          c.lines[m.line].value := m.value;
        else
          assert m.grant = MODIFIED "GETM granted less than MODIFIED";
          c.lines[m.line].state := MODIFIED;
          write(m.line);
          c.lines[m.line].value := last[m.line];
        end;
        undefine c.mshr;
      else
        cover "DATA from before a reset" true;
      end;
      -- a stale DATA is not installed, and still unblocks
      c.unblock[m.entry] := true;
    case PUT_ACK:
      if m.incarnation = c.incarnation then
        assert !isundefined(c.writeback.line) & c.writeback.line = m.line "PUT_ACK without its write-back line";
        undefine c.writeback;
      end;
    else
      error "request or probe on the tile's reply input";
    endswitch;
  end;
end;

-- HOME
function busy_on(i: entry_t; l: line_t): boolean;
begin
  return !isundefined(transactions[i].opcode)
    & (transactions[i].line = l
       | (!isundefined(transactions[i].victim) & transactions[i].victim = l));
end;

function busy_elsewhere(i: entry_t; l: line_t): boolean;
begin
  return exists j: entry_t do j != i & busy_on(j, l) endexists;
end;

function has_entry(l: line_t): boolean;
begin
  return !isundefined(directory.line) & directory.line = l;
end;

function needs_victim(i: entry_t): boolean;
begin
  alias x: transactions[i] do
    return (x.opcode = GETS | x.opcode = GETM)
      & !isundefined(directory.line) & directory.line != x.line;
  end;
end;

function holders(): tile_set_t;
var s: tile_set_t;
begin
  for t: tile_t do
    s[t] := false;
  end;
  if !isundefined(directory.line) then
    switch directory.state
    case ENTRY_S:
      s := directory.sharers;
    case ENTRY_O:
      s[directory.owner] := true;
    else
    endswitch;
  end;
  return s;
end;

-- An owner that sent its Get under another incarnation is probed like any
-- other owner, because the Get may be older than the copy the tile holds.
function owned_by_other(i: entry_t): boolean;
begin
  alias x: transactions[i] do
    return has_entry(x.line) & directory.state = ENTRY_O
      & (directory.owner != x.requester | directory.incarnation != x.incarnation);
  end;
end;

function probe_targets(i: entry_t): tile_set_t;
var s: tile_set_t;
begin
  for t: tile_t do
    s[t] := false;
  end;
  alias x: transactions[i] do
    if needs_victim(i) then
      return holders();
    end;
    if has_entry(x.line) then
      switch x.opcode
      case GETS, READ:
        if owned_by_other(i) then
          s := holders();
        end;
      case GETM:
        if directory.state = ENTRY_S then
          s := holders();
          s[x.requester] := false;
        elsif owned_by_other(i) then
          s := holders();
        end;
      case WRITE:
        s := holders();
      else
      endswitch;
    end;
  end;
  return s;
end;

function probes_fit(s: tile_set_t): boolean;
begin
  return forall t: tile_t do s[t] -> has_space(tiles[t].probe_in) endforall;
end;

procedure send_probes(i: entry_t; s: tile_set_t; opcode: opcode_t);
var m: message_t;
begin
  for t: tile_t do
    if s[t] then
      m := home_message(opcode, transactions[i].line);
      if transactions[i].phase = VICTIM then
        m.line := transactions[i].victim;
      end;
      m.entry := i;
      push(tiles[t].probe_in, m);
      transactions[i].probes[t] := AWAITED;
    end;
  end;
end;

procedure release(i: entry_t);
begin
  transactions[i].chained := false;
end;

procedure finish(i: entry_t);
begin
  alias x: transactions[i] do
    assert isundefined(x.victim) "transaction ends still busy on its victim";
    if !isundefined(x.next_on_line) then
      release(x.next_on_line);
    end;
    undefine x;
  end;
end;

-- The way now belongs to the transaction's own line, which has no holder.
procedure victim_done(i: entry_t);
begin
  alias x: transactions[i] do
    directory.line := x.line;
    directory.state := ENTRY_I;
    undefine directory.sharers;
    undefine directory.owner;
    undefine directory.incarnation;
    undefine x.victim;
    if !isundefined(x.next_on_victim) then
      release(x.next_on_victim);
      undefine x.next_on_victim;
    end;
    x.phase := READY;
  end;
end;

procedure probe_answered(i: entry_t; t: tile_t; kept: line_state_t; dirty: boolean; value: value_t);
begin
  alias x: transactions[i] do
    undefine x.probes[t];
    if dirty then
      cover "dirty answer to a directory eviction" x.phase = VICTIM;
      cover "dirty answer to a DMA READ" x.opcode = READ;
      cover "dirty answer to a DMA WRITE" x.opcode = WRITE;
      cover "dirty answer to a GETM" x.opcode = GETM & x.phase = PROBING;
      if x.phase = VICTIM then
        memory[x.victim] := value;
      else
        -- to memory also for a GETM, whose DATA a reset can discard or make stale
        switch x.opcode
        case GETS, GETM, READ:
          memory[x.line] := value;
          x.value := value;
          x.dirty := true;
        case WRITE:
          memory[x.line] := value;
        else
          error "dirty PROBE_ACK for a PUTM";
        endswitch;
      end;
    end;
    if x.phase = PROBING & (x.opcode = GETS | x.opcode = READ) then
      x.kept := kept = SHARED;
    end;
    if forall u: tile_t do isundefined(x.probes[u]) endforall then
      if x.phase = VICTIM then
        victim_done(i);
      else
        x.phase := READY;
      end;
    end;
  end;
end;

-- Dirty data counts only from the owner under the entry's incarnation. Any
-- other dirty answer comes from a write-back line whose PUTM may already be
-- written, and is taken as not present.
function owner_answer(m: message_t): boolean;
begin
  return directory.state = ENTRY_O & directory.owner = m.source
    & directory.incarnation = m.incarnation;
end;

procedure take_probe_ack(m: message_t);
var dirty: boolean;
begin
  alias x: transactions[m.entry] do
    assert !isundefined(x.opcode) & !isundefined(x.probes[m.source]) "PROBE_ACK that no transaction waits for";
    assert x.probes[m.source] = AWAITED "PROBE_ACK after its probe was discarded";
  end;
  dirty := m.dirty & owner_answer(m);
  cover "dirty answer not taken" m.dirty & !dirty;
  if dirty then
    assert allowed[m.line][m.value] "dirty answer older than the last write";
  end;
  probe_answered(m.entry, m.source, m.kept, dirty, m.value);
end;

procedure take_home_reply(m: message_t);
begin
  switch m.opcode
  case PROBE_ACK:
    take_probe_ack(m);
  case UNBLOCK:
    assert !isundefined(transactions[m.entry].phase) "UNBLOCK for a free transaction entry";
    assert transactions[m.entry].phase = AWAIT_UNBLOCK "UNBLOCK that no transaction waits for";
    finish(m.entry);
  else
    error "request or probe on the home's reply input";
  endswitch;
end;

-- A PUTM counts only from the owner's incarnation, else it is stale.
procedure decide_putm(i: entry_t);
begin
  alias x: transactions[i] do
    if has_entry(x.line) & directory.state = ENTRY_O
       & directory.owner = x.requester & directory.incarnation = x.incarnation then
      assert x.value = last[x.line] "PUTM accepted with a value other than the last written";
      memory[x.line] := x.value;
      undefine directory;
      cover "PUTM written" true;
    else
      cover "PUTM stale after its tile's reset" tiles[x.requester].incarnation != x.incarnation;
      assert !(tiles[x.requester].incarnation = x.incarnation
               & !isundefined(tiles[x.requester].writeback.line)
               & tiles[x.requester].writeback.line = x.line
               & tiles[x.requester].writeback.live)
        "stale PUTM drops data that no probe took";
    end;
    if tiles[x.requester].incarnation = x.incarnation
       & !isundefined(tiles[x.requester].writeback.line) then
      if tiles[x.requester].writeback.line = x.line then
        tiles[x.requester].writeback.live := false;
      end;
    end;
  end;
end;

function can_start(i: entry_t): boolean;
begin
  alias x: transactions[i] do
    if isundefined(x.phase) then
      return false;
    end;
    if x.phase != QUEUED | x.chained then
      return false;
    end;
    -- a busy line is never a victim
    if needs_victim(i) & busy_elsewhere(i, directory.line) then
      return false;
    end;
    return probes_fit(probe_targets(i));
  end;
end;

procedure start(i: entry_t);
var s: tile_set_t;
begin
  s := probe_targets(i);
  alias x: transactions[i] do
    cover "Get of the owner under another incarnation"
      (x.opcode = GETS | x.opcode = GETM) & owned_by_other(i) & directory.owner = x.requester;
    cover "GETM of a listed sharer"
      x.opcode = GETM & has_entry(x.line) & directory.state = ENTRY_S & directory.sharers[x.requester];
    if needs_victim(i) then
      x.victim := directory.line;
      x.phase := VICTIM;
      assert exists t: tile_t do s[t] endexists "directory entry without a holder";
      send_probes(i, s, PROBE_INV);
    else
      if (x.opcode = GETS | x.opcode = GETM) & isundefined(directory.line) then
        directory.line := x.line;
        directory.state := ENTRY_I;
      end;
      if x.opcode = PUTM then
        decide_putm(i);
      end;
      if exists t: tile_t do s[t] endexists then
        x.phase := PROBING;
        if x.opcode = GETS | x.opcode = READ then
          send_probes(i, s, PROBE_SHARE);
        else
          send_probes(i, s, PROBE_INV);
        end;
      else
        x.phase := READY;
      end;
    end;
  end;
end;

function reply_space(a: agent_t): boolean;
begin
  if a = DMA then
    return has_space(dma_reply_in);
  end;
  return has_space(tiles[a].reply_in);
end;

procedure reply(i: entry_t);
var m: message_t;
    requester: tile_t;
begin
  alias x: transactions[i] do
    switch x.opcode
    case GETS, GETM:
      requester := x.requester;
      m := home_message(DATA, x.line);
      m.entry := i;
      m.incarnation := x.incarnation;
      if x.dirty then
        m.value := x.value;
      else
        m.value := memory[x.line];
      end;
      assert has_entry(x.line) "grant without a directory entry";
      if x.opcode = GETM then
        m.grant := MODIFIED;
      elsif directory.state = ENTRY_S then
        m.grant := SHARED;
        directory.sharers[requester] := true;
      elsif owned_by_other(i) then
        m.grant := SHARED;
        for t: tile_t do
          directory.sharers[t] := t = requester | (t = directory.owner & x.kept);
        end;
        directory.state := ENTRY_S;
        undefine directory.owner;
        undefine directory.incarnation;
      else
        m.grant := EXCLUSIVE;
      end;
      if m.grant != SHARED then
        directory.state := ENTRY_O;
        undefine directory.sharers;
        directory.owner := requester;
        directory.incarnation := x.incarnation;
      end;
      push(tiles[requester].reply_in, m);
      x.phase := AWAIT_UNBLOCK;
    case PUTM:
      requester := x.requester;
      m := home_message(PUT_ACK, x.line);
      m.incarnation := x.incarnation;
      push(tiles[requester].reply_in, m);
      finish(i);
    case READ:
      assert allowed[x.line][memory[x.line]] "DMA READ returned a value other than the last written";
      if owned_by_other(i) then
        if x.kept then
          directory.state := ENTRY_S;
          for t: tile_t do
            directory.sharers[t] := t = directory.owner;
          end;
          undefine directory.owner;
          undefine directory.incarnation;
        else
          undefine directory;
        end;
      end;
      m := home_message(RDATA, x.line);
      m.value := memory[x.line];
      push(dma_reply_in, m);
      finish(i);
    case WRITE:
      if has_entry(x.line) then
        undefine directory;
      end;
      write(x.line);
      memory[x.line] := last[x.line];
      push(dma_reply_in, home_message(ACK, x.line));
      finish(i);
    else
      error "reply for an unknown transaction";
    endswitch;
  end;
end;

procedure allocate(m: message_t);
var i: entry_t;
    found: boolean;
begin
  found := false;
  for e: entry_t do
    if !found & isundefined(transactions[e].opcode) then
      i := e;
      found := true;
    end;
  end;
  alias x: transactions[i] do
    undefine x;
    x.opcode := m.opcode;
    x.line := m.line;
    x.requester := m.source;
    if m.source != DMA then
      x.incarnation := m.incarnation;
    end;
    if m.opcode = PUTM then
      x.value := m.value;
    end;
    x.dirty := false;
    x.phase := QUEUED;
    x.chained := false;
    x.kept := false;
    x.unblock_lost := false;
  end;
  -- chain behind the other transaction busy on this line
  for j: entry_t do
    if j != i & busy_on(j, m.line) then
      if transactions[j].line = m.line then
        assert isundefined(transactions[j].next_on_line) "chain link in use";
        transactions[j].next_on_line := i;
      else
        assert isundefined(transactions[j].next_on_victim) "victim chain link in use";
        transactions[j].next_on_victim := i;
        cover "request chained on a victim line" true;
      end;
      transactions[i].chained := true;
    end;
  end;
  cover "Get waits for a way held by a busy line"
    !transactions[i].chained & needs_victim(i) & busy_elsewhere(i, directory.line);
end;

function free_entry(): boolean;
begin
  return exists e: entry_t do isundefined(transactions[e].opcode) endexists;
end;

-- COMPLETION
function quiet(): boolean;
begin
  return (forall t: tile_t do
      program_done(t)
      & isundefined(tiles[t].mshr.line)
      & isundefined(tiles[t].writeback.line)
      & (forall e: entry_t do !tiles[t].unblock[e] endforall)
      & fill(tiles[t].reply_in) = 0
      & fill(tiles[t].probe_in) = 0
    endforall)
    & dma_read_issued & dma_write_issued & dma_outstanding = 0
    & fill(home_request_in) = 0
    & fill(home_reply_in) = 0
    & (forall e: entry_t do isundefined(transactions[e].opcode) endforall);
end;

-- START
ruleset p: program_t do
  startstate "program choice"
  begin
    program := p;
    undefine tiles;
    for t: tile_t do
      alias c: tiles[t] do
        for l: line_t do
          c.lines[l].state := INVALID;
        end;
        for e: entry_t do
          c.unblock[e] := false;
        end;
        c.incarnation := 0;
        c.next := 0;
        c.resets := resets_of(t);
      end;
    end;
    undefine home_request_in;
    undefine home_reply_in;
    undefine directory;
    undefine transactions;
    undefine dma_reply_in;
    dma_read_issued := !dma_reads();
    dma_write_issued := !dma_writes();
    dma_outstanding := 0;
    for l: line_t do
      memory[l] := 0;
      last[l] := 0;
      for v: value_t do
        allowed[l][v] := v = 0;
      end;
    end;
  end;
end;

-- TILE RULES
ruleset t: tile_t; k: operation_kind_t; l: line_t do
  rule "issue operation"
    !program_done(t) & chosen(t, k, l) & can_issue(t, chosen_operation(k, l))
  ==>
  begin
    issue(t, chosen_operation(k, l));
    tiles[t].next := tiles[t].next + 1;
  end;
end;

ruleset t: tile_t; s: slot_t do
  rule "serve probe"
    !isundefined(tiles[t].probe_in[s].opcode) & has_space(home_reply_in)
  ==>
  var m: message_t;
  begin
    m := tiles[t].probe_in[s];
    take(tiles[t].probe_in, s);
    if m.opcode != PROBE_SHARE & m.opcode != PROBE_INV then
      error "non-probe on the probe input";
    end;
    serve_probe(t, m);
  end;

  -- Replies always sink.
  rule "take reply"
    !isundefined(tiles[t].reply_in[s].opcode)
  ==>
  var m: message_t;
  begin
    m := tiles[t].reply_in[s];
    take(tiles[t].reply_in, s);
    take_tile_reply(t, m);
  end;
end;

ruleset t: tile_t; e: entry_t do
  rule "send UNBLOCK"
    tiles[t].unblock[e] & has_space(home_reply_in)
  ==>
  var m: message_t;
  begin
    m := message(UNBLOCK, 0, t);
    undefine m.line;
    m.entry := e;
    push(home_reply_in, m);
    tiles[t].unblock[e] := false;
  end;
end;

ruleset t: tile_t do
  rule "tile reset"
    tiles[t].resets > 0
  ==>
  var m: message_t;
  begin
    alias c: tiles[t] do
      for l: line_t do
        if c.lines[l].state = MODIFIED then
          lose(l);
        end;
        c.lines[l].state := INVALID;
        undefine c.lines[l].value;
      end;
      if !isundefined(c.writeback.line) then
        cover "tile reset with its PUTM in flight" true;
        if c.writeback.live then
          lose(c.writeback.line);
        end;
      end;

      -- discarded probes and DATA, and owed UNBLOCKs
      for s: slot_t do
        m := c.probe_in[s];
        if !isundefined(m.opcode) then
          assert transactions[m.entry].probes[t] = AWAITED "discarded probe not awaited";
          transactions[m.entry].probes[t] := DISCARDED;
          cover "probe lost to a tile reset" true;
        end;
        m := c.reply_in[s];
        if !isundefined(m.opcode) then
          if m.opcode = DATA then
            transactions[m.entry].unblock_lost := true;
          end;
        end;
      end;
      for e: entry_t do
        if c.unblock[e] then
          transactions[e].unblock_lost := true;
        end;
        c.unblock[e] := false;
      end;

      undefine c.mshr;
      undefine c.writeback;
      undefine c.reply_in;
      undefine c.probe_in;
      c.incarnation := c.incarnation + 1;
      c.resets := c.resets - 1;
    end;
  end;
end;

-- DMA AGENT
rule "DMA READ"
  !dma_read_issued & has_space(home_request_in)
==>
begin
  push(home_request_in, message(READ, dma_read_line(), DMA));
  dma_read_issued := true;
  dma_outstanding := dma_outstanding + 1;
end;

rule "DMA WRITE"
  !dma_write_issued & has_space(home_request_in)
==>
begin
  push(home_request_in, message(WRITE, dma_write_line(), DMA));
  dma_write_issued := true;
  dma_outstanding := dma_outstanding + 1;
end;

ruleset s: slot_t do
  rule "DMA takes reply"
    !isundefined(dma_reply_in[s].opcode)
  ==>
  begin
    if dma_reply_in[s].opcode != RDATA & dma_reply_in[s].opcode != ACK then
      error "unexpected message at the DMA agent";
    end;
    take(dma_reply_in, s);
    dma_outstanding := dma_outstanding - 1;
  end;
end;

-- HOME RULES
-- A request waits only for a free transaction entry.
ruleset s: slot_t do
  rule "home takes request"
    !isundefined(home_request_in[s].opcode) & free_entry()
  ==>
  var m: message_t;
  begin
    m := home_request_in[s];
    take(home_request_in, s);
    switch m.opcode
    case GETS, GETM, PUTM, READ, WRITE:
      allocate(m);
    else
      error "reply or probe on the home's request input";
    endswitch;
  end;

  rule "home takes reply"
    !isundefined(home_reply_in[s].opcode)
  ==>
  var m: message_t;
  begin
    m := home_reply_in[s];
    take(home_reply_in, s);
    take_home_reply(m);
  end;
end;

ruleset i: entry_t do
  rule "start transaction"
    can_start(i)
  ==>
  begin
    start(i);
  end;

  rule "reply"
    !isundefined(transactions[i].phase)
    & transactions[i].phase = READY
    & reply_space(transactions[i].requester)
  ==>
  begin
    reply(i);
  end;

  -- Only once the DATA or its UNBLOCK was discarded by a tile reset.
  rule "UNBLOCK_TIMEOUT"
    !isundefined(transactions[i].phase)
    & transactions[i].phase = AWAIT_UNBLOCK & transactions[i].unblock_lost
  ==>
  begin
    cover "UNBLOCK_TIMEOUT" true;
    finish(i);
  end;
end;

-- Only once the probe was discarded by a tile reset; it counts as answered
-- not present.
ruleset i: entry_t; t: tile_t do
  rule "PROBE_TIMEOUT"
    !isundefined(transactions[i].probes[t]) & transactions[i].probes[t] = DISCARDED
  ==>
  begin
    cover "PROBE_TIMEOUT" true;
    probe_answered(i, t, INVALID, false, 0);
  end;
end;

rule "all done"
  quiet()
==>
begin
end;

-- CHECKS
invariant "one writer or many readers"
  forall l: line_t do
    forall t: tile_t do
      (tiles[t].lines[l].state = EXCLUSIVE | tiles[t].lines[l].state = MODIFIED)
      -> forall u: tile_t do u != t -> tiles[u].lines[l].state = INVALID endforall
    endforall
  endforall;

invariant "every copy holds a value that may be read"
  forall t: tile_t do
    forall l: line_t do
      (tiles[t].lines[l].state = MODIFIED -> tiles[t].lines[l].value = last[l])
      & ((tiles[t].lines[l].state = SHARED | tiles[t].lines[l].state = EXCLUSIVE)
         -> allowed[l][tiles[t].lines[l].value])
    endforall
  endforall;

invariant "a live write-back line holds the last value written"
  forall t: tile_t do
    (!isundefined(tiles[t].writeback.line) & tiles[t].writeback.live)
    -> tiles[t].writeback.value = last[tiles[t].writeback.line]
  endforall;
