-- One bank pipeline, cycle by cycle, against a sequential reference

-- SIZES
const
  REQUESTERS: 3;          -- core, NI-in, NI-out
  SCRIPT: 3;              -- operations per requester
  ROWS: 2;                -- row 0 is the counter line, row 1 a scratchpad line
  WORDS: 2;
  OPERATIONS: 9;          -- REQUESTERS * SCRIPT
  CORE: 0;
  NI_IN: 1;
  NI_OUT: 2;

type
  requester_t: 0..REQUESTERS-1;
  script_t: 0..SCRIPT;
  row_t: 0..ROWS-1;
  word_index_t: 0..WORDS-1;
  value_t: -2..2;
  age_t: 0..OPERATIONS;
  pending_t: 0..2;

  -- one line per row, so a line and its row share an index
  line_state_t: enum { COUNTER, SCRATCHPAD };

  kind_t: enum { RD, WR, ST, ADD, CONTROL }  -- CONTROL: control-alias store leaving COUNTER;

  -- what T2 decides an operation does with the data RAM
  action_t: enum { NOTHING, READ, WRITE, MERGE, COUNT, ZERO };

  word_t: record
    low: value_t;               -- the part a narrow store writes, and the counter value
    high: 0..1;
    poisoned: boolean;          -- uncorrectable
  end;

  data_row_t: array [word_index_t] of word_t;

  operation_t: record
    age: age_t;
    requester: requester_t;
    kind: kind_t;
    row: row_t;
    word: word_index_t;         -- ST
    whole_word: boolean;        -- ST writes low and high
    value: value_t;             -- ST, WR, ADD amount
    state: line_state_t;        -- tag read in T1, bypassed in T2
    action: action_t;
    next_state: line_state_t;   -- tag written in D1
    data: data_row_t;           -- read in D1, merged in D2
    fire: boolean;
    expected: data_row_t;       -- ghost: reference read or write data
    expected_fire: boolean;     -- ghost
  end;

  stage_t: enum { X, T1, T2, D1, D2, D3 };

var
  pipe: array [stage_t] of operation_t;
  queues: array [requester_t] of array [0..OPERATIONS-1] of operation_t;
  issued: array [requester_t] of script_t;
  arrivals: age_t;
  tag_ram: array [row_t] of line_state_t;
  data_ram: array [row_t] of data_row_t;
  pending: pending_t;

  -- sequential reference in commit order
  reference_state: array [row_t] of line_state_t;
  reference_data: array [row_t] of data_row_t;
  reference_pending: pending_t;

-- SCRIPTS
function scripted(r: requester_t; s: script_t): operation_t;
var o: operation_t;
begin
  undefine o;
  o.requester := r;
  o.word := 0;
  o.whole_word := false;
  o.value := 0;
  switch r
  case CORE:
    switch s
    case 0: o.kind := ADD; o.row := 0; o.value := 1;
    case 1: o.kind := CONTROL; o.row := 0;
    else o.kind := ST; o.row := 0; o.word := 1; o.value := 1;
    endswitch;
  case NI_IN:
    switch s
    case 0: o.kind := ST; o.row := 1; o.word := 1; o.value := -1;
    case 1: o.kind := ADD; o.row := 0; o.value := 1;
    else o.kind := WR; o.row := 0; o.value := 2;
    endswitch;
  else
    switch s
    case 0: o.kind := RD; o.row := 1;
    case 1: o.kind := RD; o.row := 0;
    else o.kind := RD; o.row := 1;
    endswitch;
  endswitch;
  return o;
end;

function reads_data(k: kind_t): boolean;
begin
  return k = RD | k = ST | k = ADD;
end;

function may_write_data(k: kind_t): boolean;
begin
  return k = WR | k = ST | k = ADD | k = CONTROL;
end;

function valid(o: operation_t): boolean;
begin
  return !isundefined(o.kind);
end;

-- DATA SEMANTICS
-- Shared by the pipeline and the reference.
function merge(d: data_row_t; o: operation_t): data_row_t;
var r: data_row_t;
begin
  r := d;
  switch o.kind
  case WR:
    for w: word_index_t do
      r[w].low := o.value;
      r[w].high := 1;
      r[w].poisoned := false;
    end;
  case ST:
    r[o.word].low := o.value;
    if o.whole_word then
      r[o.word].high := 1;
      r[o.word].poisoned := false;
    end;
  else
    error "merge of an operation that does not store";
  endswitch;
  return r;
end;

-- Counter add on word 0. A poisoned value stays poisoned and never fires.
function count(d: data_row_t; amount: value_t): data_row_t;
var r: data_row_t;
begin
  r := d;
  if !d[0].poisoned then
    r[0].low := d[0].low + amount;
  end;
  return r;
end;

function crosses_zero(before: data_row_t; after: data_row_t): boolean;
begin
  return !before[0].poisoned & before[0].low != 0 & after[0].low = 0;
end;

function zero_row(): data_row_t;
var r: data_row_t;
begin
  for w: word_index_t do
    r[w].low := 0;
    r[w].high := 0;
    r[w].poisoned := false;
  end;
  return r;
end;

-- T2 DECISIONS
-- Event rule on the bypassed line state.
function decide(o: operation_t; state: line_state_t): action_t;
begin
  switch o.kind
  case RD: return READ;
  case WR:
    -- stands for a network write to a line that is not scratchpad
    if state = COUNTER then
      return NOTHING;
    end;
    return WRITE;
  case ST:
    if state = COUNTER then
      error "store reached a counter line ahead of the control-alias store";
    end;
    return MERGE;
  case ADD:
    -- an acknowledgment to a line that is no longer a counter is dropped
    if state = COUNTER then
      return COUNT;
    end;
    return NOTHING;
  case CONTROL:
    if state = COUNTER then
      return ZERO;
    end;
    return NOTHING;
  endswitch;
end;

-- A counter operation still in D1 or D2 may yet fire, so it counts as pending.
function leave_counter_blocked(row: row_t): boolean;
begin
  return pending > 0
    | (valid(pipe[D1]) & pipe[D1].row = row & pipe[D1].action = COUNT)
    | (valid(pipe[D2]) & pipe[D2].row = row & pipe[D2].action = COUNT);
end;

-- REFERENCE
-- Written apart from merge, so the two are checked against each other.
function reference_store(d: data_row_t; o: operation_t): data_row_t;
var r: data_row_t;
begin
  for w: word_index_t do
    r[w] := d[w];
    if o.kind = WR | (o.kind = ST & o.word = w) then
      r[w].low := o.value;
    end;
    if o.kind = WR | (o.kind = ST & o.word = w & o.whole_word) then
      r[w].high := 1;
    end;
    -- a word stays poisoned unless it is fully overwritten
    r[w].poisoned := d[w].poisoned & !(o.kind = WR | (o.kind = ST & o.word = w & o.whole_word));
  end;
  return r;
end;

procedure reference_apply(var o: operation_t);
var before: data_row_t;
begin
  assert decide(o, reference_state[o.row]) = o.action "T2 saw another line state than the reference";
  alias d: reference_data[o.row] do
    before := d;
    o.expected_fire := false;
    switch o.action
    case NOTHING:
    case READ:
      o.expected := d;
    case WRITE, MERGE:
      d := reference_store(d, o);
      o.expected := d;
    case COUNT:
      if !d[0].poisoned then
        d[0].low := d[0].low + o.value;
      end;
      o.expected := d;
      if !before[0].poisoned & before[0].low != 0 & d[0].low = 0 then
        o.expected_fire := true;
        assert reference_pending < 2 "pending fire count overflow";
        reference_pending := reference_pending + 1;
      end;
    case ZERO:
      assert reference_pending = 0 "counter line left COUNTER with a fire still pending";
      d := zero_row();
      o.expected := d;
      reference_state[o.row] := SCRATCHPAD;
    endswitch;
  end;
end;

-- QUEUES
function queue_length(r: requester_t): 0..OPERATIONS;
var n: 0..OPERATIONS;
begin
  n := 0;
  for i: 0..OPERATIONS-1 do
    if valid(queues[r][i]) then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure queue_push(r: requester_t; o: operation_t);
var n: 0..OPERATIONS;
begin
  n := queue_length(r);
  queues[r][n] := o;
end;

procedure queue_pop(r: requester_t);
begin
  for i: 0..OPERATIONS-2 do
    queues[r][i] := queues[r][i+1];
  end;
  undefine queues[r][OPERATIONS-1];
end;

-- Nacked operations go back in front of their queue, oldest first.
procedure queue_return(o: operation_t);
var i: 0..OPERATIONS;
begin
  i := 0;
  while valid(queues[o.requester][i]) & queues[o.requester][i].age < o.age do
    i := i + 1;
  end;
  for j: 0..OPERATIONS-1 do
    if OPERATIONS-1-j > i then
      queues[o.requester][OPERATIONS-1-j] := queues[o.requester][OPERATIONS-2-j];
    end;
  end;
  queues[o.requester][i] := o;
end;

procedure clear_pipeline_fields(var o: operation_t);
begin
  undefine o.state;
  undefine o.action;
  undefine o.next_state;
  undefine o.data;
  undefine o.fire;
  undefine o.expected;
  undefine o.expected_fire;
end;

-- GRANT
-- Oldest queue head first, except that a reader is never granted two cycles
-- behind a writer, whose D3 write would meet its D1 read on the one RAM port.
-- Called after the shift, so the operation granted two cycles ago is in T2.
function grant(): 0..REQUESTERS;
var best: 0..REQUESTERS;
    writer_ahead: boolean;
begin
  best := REQUESTERS;
  writer_ahead := valid(pipe[T2]) & may_write_data(pipe[T2].kind);
  for r: requester_t do
    if valid(queues[r][0]) & !(writer_ahead & reads_data(queues[r][0].kind)) then
      if best = REQUESTERS then
        best := r;
      elsif queues[r][0].age < queues[best][0].age then
        best := r;
      end;
    end;
  end;
  return best;
end;

function idle(): boolean;
begin
  return (forall r: requester_t do issued[r] = SCRIPT & !valid(queues[r][0]) endforall)
    & (forall s: stage_t do !valid(pipe[s]) endforall)
    & pending = 0;
end;

-- START
ruleset p: 0..2; v: -2..-1 do
  startstate "initial line contents"
  begin
    undefine pipe;
    undefine queues;
    for r: requester_t do
      issued[r] := 0;
    end;
    arrivals := 0;
    pending := 0;
    reference_pending := 0;
    tag_ram[0] := COUNTER;
    tag_ram[1] := SCRATCHPAD;
    for r: row_t do
      data_ram[r] := zero_row();
    end;
    data_ram[0][0].low := v;
    switch p
    case 1: data_ram[1][1].poisoned := true;
    case 2: data_ram[0][0].poisoned := true;
    else
    endswitch;
    reference_state := tag_ram;
    reference_data := data_ram;
  end;
end;

-- CYCLE
-- Each requester may queue its next scripted operation, and NI-out may drain
-- one pending fire, in any cycle.
ruleset arrive: 0..7; drain: boolean do
  rule "cycle"
    !idle() & (drain -> pending > 0)
    & (forall r: requester_t do ((arrive / (1 << r)) % 2 = 1) -> issued[r] < SCRIPT endforall)
  ==>
  var write_row: row_t;
      writing: boolean;
      g: 0..REQUESTERS;
      o: operation_t;
      state: line_state_t;
      forward: boolean;
      returned: array [0..2] of operation_t;
      fired: boolean;
  begin
    fired := false;
    -- ARRIVALS
    for r: requester_t do
      if (arrive / (1 << r)) % 2 = 1 then
        o := scripted(r, issued[r]);
        o.age := arrivals;
        arrivals := arrivals + 1;
        issued[r] := issued[r] + 1;
        queue_push(r, o);
      end;
    end;

    -- D3 DATA WRITE
    writing := false;
    alias op: pipe[D3] do
      if valid(op) & (op.action = WRITE | op.action = MERGE | op.action = COUNT | op.action = ZERO) then
        assert op.data = op.expected "D3 writes other data than the reference";
        data_ram[op.row] := op.data;
        write_row := op.row;
        writing := true;
      end;
    end;

    -- D2 MERGE, ADD AND FIRE TEST
    alias op: pipe[D2] do
      if valid(op) then
        switch op.action
        case WRITE, MERGE:
          op.data := merge(op.data, op);
        case COUNT:
          o.data := op.data;
          op.data := count(op.data, op.value);
          op.fire := crosses_zero(o.data, op.data);
          assert op.fire = op.expected_fire "fire differs from the reference";
          fired := op.fire;
        case ZERO:
          op.data := zero_row();
        else
        endswitch;
      end;
    end;

    -- T1 TAG READ, before this cycle's tag write
    if valid(pipe[T1]) then
      pipe[T1].state := tag_ram[pipe[T1].row];
    end;

    -- D1 TAG WRITE, DATA READ WITH FORWARDING
    alias op: pipe[D1] do
      if valid(op) then
        tag_ram[op.row] := op.next_state;
        if op.action = READ | op.action = MERGE | op.action = COUNT then
          assert !(writing) "D1 read and D3 write on the one RAM port";
          forward := valid(pipe[D2]) & pipe[D2].row = op.row
            & (pipe[D2].action = WRITE | pipe[D2].action = MERGE
               | pipe[D2].action = COUNT | pipe[D2].action = ZERO);
          if forward then
            op.data := pipe[D2].data;
          else
            op.data := data_ram[op.row];
          end;
          if op.action = READ then
            assert op.data = op.expected "read returns other data than the reference";
          end;
        elsif op.action = WRITE then
          -- a full write needs no old data
          op.data := data_ram[op.row];
        end;
      end;
    end;

    -- T2 BYPASS, EVENT RULE, NACK
    undefine returned;
    alias op: pipe[T2] do
      if valid(op) then
        state := op.state;
        if valid(pipe[D2]) & pipe[D2].row = op.row then
          state := pipe[D2].next_state;
        end;
        if valid(pipe[D1]) & pipe[D1].row = op.row then
          state := pipe[D1].next_state;
        end;
        op.state := state;
        op.action := decide(op, state);
        op.next_state := state;
        if op.action = ZERO then
          op.next_state := SCRATCHPAD;
        end;

        if op.kind = CONTROL & op.action = ZERO & leave_counter_blocked(op.row) then
          -- nack, with the younger core operations to the line
          returned[0] := op;
          if valid(pipe[T1]) & pipe[T1].requester = CORE & pipe[T1].row = op.row then
            returned[1] := pipe[T1];
            undefine pipe[T1];
          end;
          if valid(pipe[X]) & pipe[X].requester = CORE & pipe[X].row = op.row then
            returned[2] := pipe[X];
            undefine pipe[X];
          end;
          undefine op;
        else
          reference_apply(op);
        end;
      end;
    end;

    for i: 0..2 do
      if valid(returned[i]) then
        clear_pipeline_fields(returned[i]);
        queue_return(returned[i]);
      end;
    end;

    -- SHIFT
    pipe[D3] := pipe[D2];
    pipe[D2] := pipe[D1];
    pipe[D1] := pipe[T2];
    pipe[T2] := pipe[T1];
    pipe[T1] := pipe[X];
    undefine pipe[X];

    -- X GRANT
    g := grant();
    if g < REQUESTERS then
      pipe[X] := queues[g][0];
      queue_pop(g);
    end;

    -- PENDING COUNT, registered, so T2 sees it one cycle after the fire
    if fired then
      pending := pending + 1;
    end;
    if drain then
      pending := pending - 1;
      reference_pending := reference_pending - 1;
    end;
  end;
end;

-- COMPLETION
rule "all done"
  idle()
==>
begin
  assert data_ram = reference_data "data RAM differs from the reference";
  assert tag_ram = reference_state "tags differ from the reference";
end;

invariant "pending fires never run ahead of the reference"
  pending <= reference_pending;
