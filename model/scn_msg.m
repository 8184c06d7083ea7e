-- Request and reply classes between three tiles with a queue on tile 0

-- SIZES
const
  TILES: 3;
  SLOTS: 2;               -- program operations per tile
  REQUEST_DEPTH: 1;       -- request input buffer, taken in any order
  LENGTH: 2;              -- bytes of a data transfer, scaled down
  QUEUE_SIZE: 2;          -- queue body entries
  QUEUE_TILE: 0;
  RESETS: 1;              -- tile resets per run
  CORE_TILE: 2;           -- tile whose core dequeues remotely
  COUNT_MAX: 4;

type
  tile_t: 0..TILES-1;
  slot_t: 0..SLOTS-1;
  incarnation_t: 0..RESETS;
  length_t: 0..LENGTH;
  count_t: -COUNT_MAX..COUNT_MAX;
  sequence_t: 0..7;
  entry_t: 0..QUEUE_SIZE-1;
  depth_t: 0..REQUEST_DEPTH-1;

  -- CORE is the completion of a core remote op, OUTSIDE lies outside the tile windows
  word_t: enum { SPM, CNT, QENQ, QDEQ, CMD, CORE, OUTSIDE };

  address_t: record
    tile: tile_t;
    word: word_t;
  end;

  opcode_t: enum { WRITE, READ, ACK, RDATA };

  -- ghost identity of an acknowledged transfer
  transfer_t: record
    tile: tile_t;
    slot: slot_t;
    incarnation: incarnation_t;
  end;

  message_t: record
    opcode: opcode_t;
    target: address_t;
    back: address_t;            -- ack address of a WRITE, return address of a READ
    ack: address_t;             -- local ack address of a READ and its RDATA
    response: address_t;        -- dequeue payload
    length: length_t;
    failure: boolean;
    item: sequence_t;           -- enqueue payload and queue delivery
    incarnation: incarnation_t; -- stamp checked by the reply's receiver
    intended: incarnation_t;    -- ghost: true incarnation the stamp stands for
    transfer: transfer_t;       -- ghost
    notifier: transfer_t;       -- ghost, notifications only
  end;

  parked_t: record
    response: address_t;
    incarnation: incarnation_t;
    intended: incarnation_t;
    sequence: sequence_t;       -- ghost park order
  end;

  queue_t: record
    head: entry_t;
    count: -QUEUE_SIZE..QUEUE_SIZE;
    items: array [entry_t] of sequence_t;
    parked: array [entry_t] of parked_t;
    enqueued: sequence_t;       -- ghost
    delivered: sequence_t;      -- ghost
    reads_parked: sequence_t;   -- ghost
    reads_matched: sequence_t;  -- ghost
  end;

  tile_state_t: record
    incarnation: incarnation_t;
    table: array [tile_t] of incarnation_t;   -- software's view of every tile
    issued: array [slot_t] of boolean;
    request_in: array [depth_t] of message_t;
    reply_in: message_t;
    request_out: message_t;
    reply_out: message_t;
    follow_on: message_t;
    counter: count_t;
    pending: 0..2;
    crossings: 0..2;            -- ghost
    notifications: 0..2;        -- ghost, landed or dropped at their target
  end;

var
  tiles: array [tile_t] of tile_state_t;
  queue: queue_t;
  landed: array [tile_t] of array [slot_t] of array [incarnation_t] of 0..2*LENGTH;
  resets_left: 0..RESETS;
  core_waiting: boolean;        -- remote core dequeue in flight
  core_lost: boolean;           -- ghost, a reset discarded its packet or ACK
  core_response: address_t;     -- response address of the remote core dequeue
  response_1: address_t;        -- response address of tile 1 dequeue

-- ADDRESSES
function address(t: tile_t; w: word_t): address_t;
var a: address_t;
begin
  a.tile := t;
  a.word := w;
  return a;
end;

function expected_credit(t: tile_t): count_t;
begin
  switch t
  case 0: return LENGTH;
  case 1: return 1;
  else return LENGTH;
  endswitch;
end;

function notify_target(t: tile_t): address_t;
begin
  switch t
  case 0: return address(QUEUE_TILE, QENQ);
  case 1: return address(QUEUE_TILE, QENQ);
  else return address(1, CMD);
  endswitch;
end;

-- The sender stamps a request with the incarnation of the tile that will
-- receive its reply, from its own table.
function stamp(t: tile_t; receiver: tile_t): incarnation_t;
begin
  if receiver = t then
    return tiles[t].incarnation;
  end;
  return tiles[t].table[receiver];
end;

-- PROGRAM
function reply_tile(m: message_t): tile_t;
begin
  if !isundefined(m.back.tile) then
    return m.back.tile;
  end;
  return m.response.tile;
end;

function table_current(t: tile_t; m: message_t): boolean;
begin
  return isundefined(m.back.tile) & isundefined(m.response.tile)
    | reply_tile(m) = t
    | tiles[t].table[reply_tile(m)] = tiles[reply_tile(m)].incarnation;
end;

function request(t: tile_t; s: slot_t): message_t;
var m: message_t;
begin
  undefine m;
  m.failure := false;
  m.transfer.tile := t;
  m.transfer.slot := s;
  m.transfer.incarnation := tiles[t].incarnation;
  m.opcode := WRITE;
  m.length := 1;
  if t = 0 & s = 1 then
    m.target := address(1, SPM);
    m.back := address(0, CNT);
    m.length := LENGTH;
  elsif t = 1 & s = 0 then
    m.target := address(QUEUE_TILE, QENQ);
    m.back := address(1, CNT);
    m.item := 0;
  elsif t = 1 & s = 1 then
    m.target := address(QUEUE_TILE, QDEQ);
    m.response := response_1;
    undefine m.transfer;
  elsif t = 2 & s = 0 then
    m.opcode := READ;
    m.target := address(0, SPM);
    m.back := address(2, SPM);
    m.ack := address(2, CNT);
    m.length := LENGTH;
  elsif t = CORE_TILE & s = 1 then
    -- remote core dequeue, acknowledged to the core
    m.target := address(QUEUE_TILE, QDEQ);
    m.back := address(CORE_TILE, CORE);
    m.response := core_response;
    undefine m.transfer;
  else
    error "no such program slot";
  end;
  if !isundefined(m.back.tile) then
    m.incarnation := stamp(t, m.back.tile);
    m.intended := tiles[m.back.tile].incarnation;
  elsif !isundefined(m.response.tile) then
    m.incarnation := stamp(t, m.response.tile);
    m.intended := tiles[m.response.tile].incarnation;
  end;
  return m;
end;

-- COUNTERS
procedure counter_add(t: tile_t; amount: length_t);
begin
  alias c: tiles[t] do
    if c.counter != 0 & c.counter + amount = 0 then
      assert c.pending < 2 "pending fire count overflow";
      c.pending := c.pending + 1;
      c.crossings := c.crossings + 1;
    end;
    c.counter := c.counter + amount;
  end;
end;

-- QUEUE
function queue_full(enqueue: boolean): boolean;
begin
  if enqueue then
    return queue.count = QUEUE_SIZE;
  end;
  return queue.count = -QUEUE_SIZE;
end;

function tail(): entry_t;
var c: 0..QUEUE_SIZE;
begin
  if queue.count < 0 then
    c := -queue.count;
  else
    c := queue.count;
  end;
  return (queue.head + c) % QUEUE_SIZE;
end;

-- A delivery or failure value leaves through the follow-on FIFO.
function delivery(response: address_t; incarnation: incarnation_t; intended: incarnation_t; item: sequence_t; failure: boolean): message_t;
var m: message_t;
begin
  undefine m;
  m.opcode := RDATA;
  m.target := response;
  m.length := 1;
  m.failure := failure;
  if !failure then
    m.item := item;
  end;
  m.incarnation := incarnation;
  m.intended := intended;
  return m;
end;

-- Returns the follow-on message, undefined when the read parks.
function dequeue(response: address_t; incarnation: incarnation_t; intended: incarnation_t): message_t;
var m: message_t;
begin
  undefine m;
  if queue.count > 0 then
    assert queue.items[queue.head] = queue.delivered "queue items out of order";
    m := delivery(response, incarnation, intended, queue.items[queue.head], false);
    undefine queue.items[queue.head];
    queue.delivered := queue.delivered + 1;
    queue.head := (queue.head + 1) % QUEUE_SIZE;
    queue.count := queue.count - 1;
  elsif queue_full(false) then
    m := delivery(response, incarnation, intended, 0, true);
  else
    alias p: queue.parked[tail()] do
      p.response := response;
      p.incarnation := incarnation;
      p.intended := intended;
      p.sequence := queue.reads_parked;
    end;
    queue.reads_parked := queue.reads_parked + 1;
    queue.count := queue.count - 1;
  end;
  return m;
end;

-- Returns the delivery to a parked read, undefined otherwise.
function enqueue(): message_t;
var m: message_t;
begin
  undefine m;
  if queue.count < 0 then
    alias p: queue.parked[queue.head] do
      assert p.sequence = queue.reads_matched "parked reads out of order";
      m := delivery(p.response, p.incarnation, p.intended, queue.enqueued, false);
      undefine p;
    end;
    queue.enqueued := queue.enqueued + 1;
    queue.delivered := queue.delivered + 1;
    queue.reads_matched := queue.reads_matched + 1;
    queue.head := (queue.head + 1) % QUEUE_SIZE;
    queue.count := queue.count + 1;
  else
    queue.items[tail()] := queue.enqueued;
    queue.enqueued := queue.enqueued + 1;
    queue.count := queue.count + 1;
  end;
  return m;
end;

procedure clear_queue();
begin
  undefine queue;
  queue.head := 0;
  queue.count := 0;
  queue.enqueued := 0;
  queue.delivered := 0;
  queue.reads_parked := 0;
  queue.reads_matched := 0;
end;


-- REPLIES
function reply(opcode: opcode_t; request: message_t; length: length_t; failure: boolean): message_t;
var m: message_t;
begin
  undefine m;
  m.opcode := opcode;
  m.target := request.back;
  m.length := length;
  m.failure := failure;
  m.incarnation := request.incarnation;
  m.intended := request.intended;
  m.transfer := request.transfer;
  if opcode = RDATA then
    m.ack := request.ack;
  end;
  return m;
end;

-- GHOST CHECKS
procedure land(m: message_t);
begin
  if !isundefined(m.transfer.tile) then
    alias l: landed[m.transfer.tile][m.transfer.slot][m.transfer.incarnation] do
      assert l = 0 "transfer landed twice";
      l := m.length;
    end;
  end;
end;

procedure credit(m: message_t; amount: length_t);
begin
  assert landed[m.transfer.tile][m.transfer.slot][m.transfer.incarnation] = amount
    "acknowledged bytes did not land exactly once";
end;

-- A notification counts once it lands, is refused, or is discarded by its
-- target's reset.
procedure notification_done(m: message_t);
begin
  if !isundefined(m.opcode) & !isundefined(m.notifier.tile) then
    alias c: tiles[m.notifier.tile] do
      if m.notifier.incarnation = c.incarnation then
        c.notifications := c.notifications + 1;
      end;
    end;
  end;
end;

-- A core remote op completes once, by its ACK.
procedure core_ack(m: message_t);
begin
  assert core_waiting "reply to a core op that is not waiting";
  assert m.failure = (core_response.word = OUTSIDE) "remote core dequeue completed with the wrong response";
  core_waiting := false;
end;

function carries_core_op(m: message_t): boolean;
begin
  if isundefined(m.opcode) then
    return false;
  end;
  if !isundefined(m.back.word) then
    if m.back.word = CORE then
      return true;
    end;
  end;
  return m.target.word = CORE;
end;

function holds_core_op(t: tile_t): boolean;
begin
  return carries_core_op(tiles[t].reply_out)
    | (exists d: depth_t do carries_core_op(tiles[t].request_in[d]) endexists);
end;

-- BUFFERS
procedure put_reply(t: tile_t; m: message_t);
begin
  assert isundefined(tiles[t].reply_out.opcode) "reply output overflow";
  tiles[t].reply_out := m;
end;

procedure put_follow_on(t: tile_t; m: message_t);
begin
  assert isundefined(tiles[t].follow_on.opcode) "follow-on overflow";
  tiles[t].follow_on := m;
end;

function has_request_space(t: tile_t): boolean;
begin
  return exists d: depth_t do isundefined(tiles[t].request_in[d].opcode) endexists;
end;

procedure push_request(t: tile_t; m: message_t);
var placed: boolean;
begin
  placed := false;
  for d: depth_t do
    if !placed & isundefined(tiles[t].request_in[d].opcode) then
      tiles[t].request_in[d] := m;
      placed := true;
    end;
  end;
end;

-- A request reserves one reply slot when it is a READ or carries an ack
-- address, and one follow-on entry when it writes a queue word.
function can_execute(t: tile_t; m: message_t): boolean;
var reply_needed: boolean;
    follow_on_needed: boolean;
begin
  reply_needed := m.opcode = READ | !isundefined(m.back.tile);
  follow_on_needed := m.target.word = QENQ | m.target.word = QDEQ;
  return (!reply_needed | isundefined(tiles[t].reply_out.opcode))
    & (!follow_on_needed | isundefined(tiles[t].follow_on.opcode));
end;

function quiet(): boolean;
begin
  return forall t: tile_t do
    (forall s: slot_t do tiles[t].issued[s] endforall)
    & isundefined(tiles[t].reply_in.opcode)
    & isundefined(tiles[t].request_out.opcode)
    & isundefined(tiles[t].reply_out.opcode)
    & isundefined(tiles[t].follow_on.opcode)
    & tiles[t].pending = 0
    & !core_waiting
    & (forall d: depth_t do isundefined(tiles[t].request_in[d].opcode) endforall)
  endforall;
end;

-- Software reloads the counter and, on the queue tile, an empty queue.
procedure restart_tile(t: tile_t);
begin
  alias c: tiles[t] do
    for s: slot_t do
      c.issued[s] := false;
    end;
    c.counter := -expected_credit(t);
    c.pending := 0;
    c.crossings := 0;
    c.notifications := 0;
    undefine c.request_in;
    undefine c.reply_in;
    undefine c.request_out;
    undefine c.reply_out;
    undefine c.follow_on;
  end;
  if t = QUEUE_TILE then
    clear_queue();
  end;
  if t = CORE_TILE then
    core_waiting := false;
    core_lost := false;
  end;
end;

-- START
-- Start 1 also gives the remote core dequeue a response address outside the
-- tile windows.
ruleset r: 0..1 do
  startstate "program choice"
  begin
    for t: tile_t do
      tiles[t].incarnation := 0;
      for u: tile_t do
        tiles[t].table[u] := 0;
      end;
      restart_tile(t);
    end;
    for t: tile_t do
      for s: slot_t do
        for i: incarnation_t do
          landed[t][s][i] := 0;
        end;
      end;
    end;
    resets_left := RESETS;
    core_lost := false;
    if r = 1 then
      response_1 := address(QUEUE_TILE, QENQ);
      core_response := address(CORE_TILE, OUTSIDE);
    else
      response_1 := address(2, SPM);
      core_response := address(CORE_TILE, SPM);
    end;
  end;
end;

-- NI-OUT
ruleset t: tile_t; s: slot_t do
  -- Software refreshes its table entry for a tile before naming it as a reply target.
  rule "issue program operation"
    !tiles[t].issued[s] & isundefined(tiles[t].request_out.opcode) & !(t = QUEUE_TILE & s = 0)
    & table_current(t, request(t, s))
  ==>
  begin
    tiles[t].request_out := request(t, s);
    tiles[t].issued[s] := true;
    if t = CORE_TILE & s = 1 then
      core_waiting := true;
    end;
  end;
end;

ruleset t: tile_t do
  rule "send notification"
    tiles[t].pending > 0 & isundefined(tiles[t].request_out.opcode)
  ==>
  var m: message_t;
  begin
    undefine m;
    m.opcode := WRITE;
    m.target := notify_target(t);
    m.length := 1;
    m.failure := false;
    m.item := 0;
    m.notifier.tile := t;
    m.notifier.slot := 0;
    m.notifier.incarnation := tiles[t].incarnation;
    tiles[t].request_out := m;
    tiles[t].pending := tiles[t].pending - 1;
  end;

  rule "request onto link"
    !isundefined(tiles[t].request_out.opcode)
    & has_request_space(tiles[t].request_out.target.tile)
  ==>
  begin
    push_request(tiles[t].request_out.target.tile, tiles[t].request_out);
    undefine tiles[t].request_out;
  end;

  rule "reply onto link"
    !isundefined(tiles[t].reply_out.opcode)
    & isundefined(tiles[tiles[t].reply_out.target.tile].reply_in.opcode)
  ==>
  begin
    tiles[tiles[t].reply_out.target.tile].reply_in := tiles[t].reply_out;
    undefine tiles[t].reply_out;
  end;

  rule "follow-on to reply output"
    !isundefined(tiles[t].follow_on.opcode) & isundefined(tiles[t].reply_out.opcode)
  ==>
  begin
    tiles[t].reply_out := tiles[t].follow_on;
    undefine tiles[t].follow_on;
  end;
end;

-- CORE
-- The local core dequeue needs a follow-on entry, else it is nacked and retries.
rule "core dequeue"
  !tiles[QUEUE_TILE].issued[0] & isundefined(tiles[QUEUE_TILE].follow_on.opcode)
==>
var m: message_t;
begin
  m := dequeue(address(QUEUE_TILE, SPM), tiles[QUEUE_TILE].incarnation, tiles[QUEUE_TILE].incarnation);
  if !isundefined(m.opcode) then
    tiles[QUEUE_TILE].follow_on := m;
  end;
  tiles[QUEUE_TILE].issued[0] := true;
end;

-- NI-IN REQUESTS
ruleset t: tile_t; d: depth_t do
  rule "execute request"
    !isundefined(tiles[t].request_in[d].opcode)
    & can_execute(t, tiles[t].request_in[d])
  ==>
  var m: message_t;
      f: message_t;
      acked: boolean;
  begin
    m := tiles[t].request_in[d];
    undefine tiles[t].request_in[d];
    acked := !isundefined(m.back.tile);
    undefine f;
    assert m.target.tile = t "request at the wrong tile";

    switch m.opcode
    case WRITE:
      switch m.target.word
      case SPM:
        land(m);
        notification_done(m);
        if acked then
          put_reply(t, reply(ACK, m, m.length, false));
        end;
      case CMD:
        -- protection fault
        notification_done(m);
        if acked then
          put_reply(t, reply(ACK, m, 0, true));
        end;
      case QENQ:
        assert t = QUEUE_TILE "enqueue to a tile without a queue";
        notification_done(m);
        if queue_full(true) then
          if acked then
            put_reply(t, reply(ACK, m, 0, true));
          end;
        else
          f := enqueue();
          land(m);
          if acked then
            put_reply(t, reply(ACK, m, m.length, false));
          end;
        end;
      case QDEQ:
        assert t = QUEUE_TILE "dequeue from a tile without a queue";
        if acked then
          -- Remote core dequeue, acknowledged once it parked, delivered or met a full queue
          assert m.back.word = CORE "dequeue packet with an ack address";
          if m.response.word = OUTSIDE then
            put_reply(t, reply(ACK, m, 0, true));
          else
            f := dequeue(m.response, m.incarnation, m.intended);
            put_reply(t, reply(ACK, m, 0, false));
          end;
        else
          f := dequeue(m.response, m.incarnation, m.intended);
        end;
      else
        error "WRITE to an unexpected word";
      endswitch;
    case READ:
      if m.target.word = SPM then
        put_reply(t, reply(RDATA, m, m.length, false));
      else
        error "READ of an unexpected word";
      end;
    else
      error "reply on the request class";
    endswitch;

    if !isundefined(f.opcode) then
      put_follow_on(t, f);
    end;
  end;
end;

-- NI-IN REPLIES
-- Nothing here waits on an output, so replies always sink.
ruleset t: tile_t do
  rule "sink reply"
    !isundefined(tiles[t].reply_in.opcode)
  ==>
  var m: message_t;
  begin
    m := tiles[t].reply_in;
    undefine tiles[t].reply_in;
    assert m.target.tile = t "reply at the wrong tile";

    if m.incarnation != tiles[t].incarnation then
      assert m.intended != tiles[t].incarnation "reply for the current incarnation dropped";
    else
      assert m.intended = tiles[t].incarnation "reply meant for another incarnation landed";
      switch m.opcode
      case ACK:
        if m.target.word = CNT & !m.failure then
          credit(m, m.length);
          counter_add(t, m.length);
        elsif m.target.word = CORE then
          core_ack(m);
        end;
      case RDATA:
        if m.target.word = SPM then
          if !m.failure then
            land(m);
          end;
          if !isundefined(m.ack.tile) then
            assert m.ack.tile = t & m.ack.word = CNT "RDATA ack address off tile";
            credit(m, m.length);
            counter_add(t, m.length);
          end;
        end;
        -- RDATA to a queue or command word is dropped and credits nothing
      else
        error "request on the reply class";
      endswitch;
    end;
  end;
end;

-- RESET
ruleset t: tile_t do
  rule "tile reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    if t != CORE_TILE & holds_core_op(t) then
      core_lost := true;
    end;
    for d: depth_t do
      notification_done(tiles[t].request_in[d]);
    end;
    tiles[t].incarnation := tiles[t].incarnation + 1;
    restart_tile(t);
  end;
end;

-- REMOTE OP TIMEOUT
-- The timeout is taken to be longer than any path of the op, so it fires only
-- once a reset has discarded the dequeue or its ACK.
rule "remote op timeout"
  core_waiting & core_lost
==>
begin
  core_waiting := false;
  core_lost := false;
end;

-- Only tile 1 stamps for another tile in this program, so only its table
-- is refreshed.
ruleset u: tile_t do
  rule "software updates incarnation table"
    u != 1 & tiles[1].table[u] != tiles[u].incarnation
  ==>
  begin
    tiles[1].table[u] := tiles[u].incarnation;
  end;
end;

-- COMPLETION
rule "all done"
  quiet()
==>
begin
  for t: tile_t do
    assert tiles[t].notifications = tiles[t].crossings "notification count differs from zero crossings";
  end;
  assert queue.delivered <= queue.enqueued "queue delivered an item twice";
end;

invariant "notifications never exceed crossings"
  forall t: tile_t do tiles[t].notifications + tiles[t].pending <= tiles[t].crossings endforall;
