Protocol models
===============

We model-check four parts of the design with rumur before their RTL is written: the request and reply
classes between tiles (``model/scn_msg.m``), one bank pipeline cycle by cycle (``model/scn_pipe.m``), and,
for directory coherence, the coherence messages between caching tiles and a home (``model/scn_coh_msg.m``)
and the home agent's directory pipeline (``model/scn_coh_pipe.m``). The home agent's RTL is built and tested at the memory tile's own bench, and the tile side of coherence is not built yet.
``make model`` generates each verifier, compiles it with ``cc -O2 -mcx16`` and runs it under a limit of
five minutes. Deadlock detection is rumur's ``stuck`` mode. Every rule of every model changes the state,
except a final rule that is enabled only when all work is done, so a state with no enabled rule is a
deadlock and a loop without progress cannot hide. A message or operation that a state does not expect
ends the run with an error.

Results of ``make model`` on the project's build host (eight threads, shared with other jobs):

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - scn_coh_msg
     - 3,227,430
     - 10,608,951
     - 33 s
     - no error, every cover hit
   * - scn_coh_pipe
     - 2,771,708
     - 4,870,288
     - 26 s
     - no error
   * - scn_msg
     - 13,055,820
     - 53,447,036
     - 71 s
     - no error
   * - scn_pipe
     - 925,922
     - 2,966,384
     - 13 s
     - no error

The four times are from one ``make model`` run of this version's models at a host load of about 10 to 12
(three layout runs beside it), within the limit of 300 s for each model, and the whole run took 362 s with
its compiles. An earlier run of the first two models at a load of about 7 took 49 s (scn_msg) and 9 s
(scn_pipe), and at a load of about 19, 187 s and 85 s. At a load of about 40, scn_msg took 547 s by hand,
and ``make model`` stopped it at its limit after 6.2 million states, so the limit holds only on a host that
is not overloaded.

Message classes
---------------

Three tiles each have an NI-out request output, an NI-in reply output and a follow-on FIFO (one
packet each), a request input and a reply input (one packet each). A packet moves from an output to
the input of its destination tile only when that input has space, which stands for the credit link.
Own-tile packets loop back the same way. Packets of different sources reach an input in any order.
Tile 0 holds a queue of two body entries. Each tile has one counter, preset by software to the
negated number of bytes it expects.

Every tile runs a short program, and any operation may issue at any time its output is free:

.. list-table::
   :header-rows: 1

   * - Tile
     - Operations
     - Counter notification to
   * - 0
     - local core dequeue (response to own scratchpad); WRITE of 2 bytes to tile 1, ack to own counter
     - enqueue word of tile 0
   * - 1
     - enqueue to tile 0, ack to own counter; dequeue from tile 0 with its response on tile 2 (first
       start state), or on the enqueue word of tile 0 (second start state)
     - enqueue word of tile 0
   * - 2
     - READ of 2 bytes from tile 0 into own scratchpad, ack to own counter; remote core dequeue from
       tile 0 with its response on tile 2 (first start state), or outside the tile windows (second
       start state)
     - command line of tile 1 (a protection fault)

So three enqueues and three dequeues meet a two-entry queue, reads park and wrap the body, both
kinds of failure reply occur, a delivery can be aimed at a queue word, and a reply can go to a third
tile.

The remote core dequeue is the core's store to the dequeue word, sent as a WRITE with the core flag.
Tile 0 reserves a reply slot for the core's ACK and a follow-on entry for the delivery before it
executes it. The ACK is OKAY once the read has parked, taken an item or met a body full of parked reads,
and the delivery follows through the follow-on FIFO. A response address outside the tile windows gets a
failure ACK and leaves the queue as it is. The core waits for the ACK. We take ``REMOTE_TIMEOUT`` to be
longer than any path of the op, so the timeout fires only once a reset has discarded the dequeue or its
ACK. One tile reset per run may hit any tile at any time. It empties that tile's buffers, reloads
its counter (and the queue on tile 0), raises its incarnation, and restarts its program. Tile 1's
table of other tiles' incarnations is refreshed by a separate rule at any later time.

Checks:

- no deadlock (every run ends with all programs issued and all buffers empty);
- a reply is always taken from the reply input, by a rule whose only guard is that input;
- an acknowledged byte count is credited only after exactly those bytes landed, and no transfer
  lands twice;
- a reply that lands was meant for the receiver's current incarnation, and a reply that is dropped
  as stale was meant for an earlier one;
- queue items are delivered, and parked reads are matched, in FIFO order;
- every zero crossing of a counter yields exactly one notification, landed, refused or discarded by
  its target's reset, and no notification is sent without a crossing;
- no reply output or follow-on FIFO is written while full (the reservations hold);
- a remote core dequeue completes exactly once, with OKAY when its response address lies in a tile
  window and with a failure ACK when it does not.

Left out: flits (a packet is one unit), poison, malformed packets, command buffers firing, RDMA
splitting into packets, and a second reset. Of the core remote ops only tile 2's dequeue is modelled.
Remote loads, stores and enqueues of a core, a remote core dequeue with its response on a third tile,
and a timeout while the op's packet or ACK is still in flight (so the stale ACK after it and the order
of later ops to the line) are left out. We first let the timeout fire at any time, which drove the
model past 22 million states without finishing, so it was cut to the case above. Buffers hold one
packet, so reordering comes only from different sources. Only tile 1 names another tile as a reply
target, so only its incarnation table is modelled. Tile 1's dequeue with its response on tile 2 is
stamped from tile 1's table, as the rules below were first decided. The interface specification now has
the queue's tile stamp such a delivery from its own table as the dequeue issues, and the model does not
follow that rule.

Bank pipeline
-------------

One bank with stages X, T1, T2, D1, D2 and D3, advanced every cycle, and no stall. The tag RAM is
1R1W: T1 reads the entry addressed in X, D1 writes it, and a read in the cycle of a write returns the
old entry. The data RAM has one port: D1 reads, D3 writes. Two lines of one row each: line 0 is a
counter (its value in word 0), line 1 is scratchpad. A row has two words, each with a narrow part, a
wide part and a poison flag.

Three requesters each queue three scripted operations, each arriving in any cycle:

.. list-table::
   :header-rows: 1

   * - Requester
     - Operations in order
   * - core
     - counter add to line 0; control-alias store turning line 0 into scratchpad; narrow store to
       line 0 word 1
   * - NI-in
     - narrow store to line 1 word 1; counter add to line 0 (an acknowledgment); full write of line 0
   * - NI-out
     - read line 1; read line 0; read line 1

Start states vary the counter value (-1 or -2) and one poisoned word (none, line 1 word 1, or the
counter value). NI-out may drain one pending fire in any cycle.

Every operation that passes T2 is applied at that moment to a sequential reference, which is written
apart from the pipeline's merge logic. Checks:

- the line state decided in T2 (after bypass) equals the reference's;
- every read returns the reference's row, and every D3 write writes the reference's row;
- the fire decided in D2 equals the reference's zero crossing, and the pending count never runs
  ahead of the reference's;
- the control-alias store leaves COUNTER only when the reference has no pending fire;
- a D1 read never meets a D3 write on the RAM port;
- a core store never reaches line 0 while it is still a counter (it must stay behind the
  control-alias store, also when that store is nacked);
- at the end, data RAM and tags equal the reference.

We checked that each check bites by running the model with one rule removed at a time. Each of these
changes produced a counterexample: no D2 forwarding, no D1 bypass, no D2 bypass, no nack of younger
core ops, counter ops in D1 and D2 not counted as pending, only the D2 one not counted, a narrow store
clearing poison, no grant rule, and the grant rule looking at T1.

Left out: tag compare, misses and MSHRs, ECC correction and write-back of correctable errors, the
scrubber, lines of two rows, command and queue lines, and the output FIFO (reads are checked where
they leave D1).

Rules decided
-------------

These rules came out of the models and belong in the interface specification:

- A request carries one incarnation, that of the tile that receives its replies: the ack address's
  tile for a WRITE, the return address's tile for a READ, the response address's tile for a dequeue.
  The sender takes it from its own incarnation table, whose own entry is the incarnation CSR.
- Every reply echoes the incarnation of its request, and a parked read keeps it in its body entry.
  NI-in drops a reply whose incarnation differs from its own.
- Software refreshes its table entry for a tile after that tile's reset, and before it names that
  tile as a reply target. Replies stamped from a stale entry are dropped.
- Requests are not checked against the receiver's incarnation. A request that left its sender
  before the receiver's reset can land after it, so software quiesces traffic to a tile it resets.
- A dequeue is answered by exactly one reply, the item or the failure value at its response address.
  It carries no ack address. A dequeue packet with a nonzero ack address breaks the line rule and gets a
  failure ACK, because the receiver learns that the target is a queue word only in the bank.
- An enqueue is answered by an ACK to its ack address when it has one (8 bytes, or failure with zero
  bytes when the queue is full), and, when it meets a parked read, by a delivery to that read.
- Before NI-in issues the bank op of a request, it reserves one reply-output slot for a READ or for
  any request with an ack address, and one follow-on entry for any write to a queue word, whether or
  not that write will match.
- Queue deliveries and failure values leave through the follow-on FIFO, which drains only into the
  reply output. A local core queue op claims its follow-on entry in T2 or is nacked.
- Processing a reply never waits on an output. An RDATA to a queue or command word, or an ACK to a
  line that is not COUNTER, is dropped and credits nothing, including its ack address.
- Notifications are request-class WRITEs without an ack address. A notification discarded by its
  target's reset is not sent again.
- The grant in X holds back a read, narrow store, counter add or command argument when the op in T2,
  granted two cycles earlier, may write data. Whether an op may write is taken from its request, not
  from its T2 outcome. The model reads the data RAM in D1 without latency; the RTL's RAM takes the read
  address in T2, so the RTL applies the same rule one stage later (the op in D1, granted three cycles
  earlier).
- An op that does not write data at grant time never writes in its own D3 slot. A correctable error
  found by a read is written back by a separate op.
- The tag RAM returns the old entry when read and written in one cycle. T2 takes the line state from
  the op in D1 if it targets the same line, else from the op in D2, else from the T1 read.
- A D1 read takes the row from the op in D2 when that op writes the same row. Forwarding from D3 is
  never needed, because a D1 read never meets a D3 write.
- The pending-fire count is a register incremented the cycle after D2. A control-alias store that
  leaves COUNTER is nacked while the count is nonzero or a counter op to its line is in D1 or D2.
- An acknowledgment to a line that is no longer COUNTER (by the bypassed state) is dropped.
- A word with an uncorrectable error stays poisoned after a store unless the store covers all 8
  bytes of it. A counter add to a poisoned value leaves it poisoned and never fires. Leaving COUNTER
  zeroes the line and clears its poison.
- A T2 nack returns the nacked op and the younger core ops to its line in T1 and X to the front of
  the core queue in age order, which is what the order of a line needs. The RTL and the interface
  return every younger core op of the bank, whatever its line, which keeps that order too.

Counterexamples and directed tests
----------------------------------

Each counterexample below was found by a model, the rule it led to is listed above, and the RTL tests
implement it as a directed test.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Grant rule checked one stage early
     - At one bank, NI-in full write to a row in cycle c, nothing in c+1, core read of that row
       offered in c+2
     - the read is granted in c+3 or later, no RAM port conflict, and it returns the written row
   * - Fire pending in D2
     - Counter at -1. NI-in acknowledgment of 1 byte to it granted in cycle c, core control-alias
       store leaving COUNTER to that line granted in c+2, NI-out transfer table full
     - the store is nacked until NI-out has sent the notification, which is sent exactly once, then
       the line turns scratchpad and reads as zero
   * - Younger store overtakes a nacked control-alias store
     - Counter with a pending fire. Core control-alias store to the counter line, then a core 8-byte
       store to the same line, on consecutive cycles
     - both are nacked and retried in order, the store lands on the scratchpad line after it was
       zeroed
   * - Acknowledgment after leaving COUNTER
     - Core control-alias store leaving COUNTER granted in cycle c, NI-in acknowledgment to that line
       in c+1 and, in another run, in c+3
     - the acknowledgment is dropped and logged, the line stays zero
   * - Poisoned word under a narrow store
     - Uncorrectable error injected in one 8-byte word of a scratchpad row. NI-in 4-byte store into
       that word, then a read
     - the read reports the uncorrectable error; after an 8-byte store to the word it reads clean
   * - Partial store then full write (design review case)
     - Core 8-byte store to a row, NI-in 32-byte write to the same row one cycle later, then a read
     - the read returns the 32-byte write's data
   * - Reply to a third tile
     - Tile 1 resets and gets incarnation 1. Tiles 2 and 0 park two reads in tile 0's two-entry
       queue. Tile 1 dequeues from it with its response address on tile 2 (incarnation 0)
     - tile 2 receives the failure value, stamped 0 from tile 1's table
   * - Stale incarnation table
     - Tile 0 resets. Before tile 1 refreshes its table, it dequeues from tile 0 with its response
       on tile 0
     - the reply is dropped and logged at tile 0; after the refresh the same dequeue is answered
   * - Notification lost to a reset
     - Counter on tile 2 crosses zero with its notification aimed at tile 1, and tile 1 resets while
       the notification is in its input buffer
     - one notification is sent, none is resent, and a later crossing notifies again
   * - Reply landing on a queue word
     - Tile 1 dequeues from tile 0's queue with its response address on tile 0's enqueue word,
       while tile 0 loops back a delivery to its own core's parked read
     - the reply to the enqueue word is dropped and credits nothing, and both reply inputs keep
       draining (when this reply was instead made to wait for the reply output, the model deadlocked)
   * - Follow-on space
     - Tile 0's follow-on FIFO full (reply output blocked by a full network), then an enqueue from
       the network that meets a parked read
     - the enqueue waits in the request input until a follow-on entry and a reply slot are free; no
       delivery is lost
   * - Remote core dequeue lost to a reset
     - Tile 2's core dequeues from tile 0's queue. Tile 0 resets while the dequeue waits in its request
       input
     - the dequeue is discarded and no ACK comes; the core's store completes with SLVERR after
       ``REMOTE_TIMEOUT`` cycles and the timeout is logged. With ``REMOTE_TIMEOUT`` at 0 it never
       completes (the model deadlocked while it had no timeout)

The last case is the four-tile test ``QueueDequeueLostToReset``, which holds the dequeue in the queue tile's
request input behind a READ whose reply cannot leave, and resets that tile.

Coherence messages
------------------

``model/scn_coh_msg.m`` holds the directory coherence protocol at the smallest size at which requests
collide: two caching tiles, one DMA agent and one home, two lines, two transaction entries and a
directory of one set of one way, so a Get for one line evicts the other line's entry. Each line holds
one value. The home decides as the coherence specification, Decisions, says, with the rules listed
below.

A message is placed straight into its receiver's input buffer when that buffer has room, which stands
for the credit link. The receiver takes any message from the buffer, so a later message of a class can
overtake an earlier one to the same receiver, and messages of different classes never wait for each
other. Every input buffer holds two messages:

.. list-table::
   :header-rows: 1

   * - Input buffer
     - Messages
   * - home, request class
     - GETS, GETM, PUTM, READ, WRITE
   * - home, reply class
     - PROBE_ACK, UNBLOCK
   * - tile, probe class
     - PROBE_SHARE, PROBE_INV
   * - tile, reply class
     - DATA, PUT_ACK
   * - DMA agent, reply class
     - RDATA, ACK

At the home, two is the smallest depth at which a Get can overtake a PUTM that its own tile sent
earlier. We first gave the tiles' and the DMA agent's inputs one message each. That hid a fault,
because it kept every PUT_ACK to a tile ahead of any later DATA to it (see Write-back line answering
for an old listing below). The link's credits allow more than one reply packet in flight to a tile.

A tile has one MSHR, one write-back line, and lines in INVALID, SHARED, EXCLUSIVE or MODIFIED. A load
or store that misses takes the MSHR and sends GETS or GETM, and waits while the write-back line holds
its line. A store to SHARED gives up the copy (the way turns EVICTING, which a probe finds not present)
and sends GETM. A store to EXCLUSIVE makes it MODIFIED silently. An eviction drops SHARED and
EXCLUSIVE silently and moves MODIFIED into the write-back line with a PUTM. It stands for a victim
choice, a clean and the walk alike. A probe is decided against the line and the write-back line in one
step, and its PROBE_ACK leaves in the same step. A DATA is always taken, and the UNBLOCK it owes is
sent by a separate rule when the home's reply input has room.

The home takes a request whenever a transaction entry is free. It chains the request behind an entry
busy on its line, on that entry's line link or victim link. A transaction starts at the head of its
chain. A Get that finds the way held by another line first evicts that line's entry, or waits while
that line is busy. The probes of a step leave together, DRAM reads and writes take one step, and the
home holds the line after a DATA until its UNBLOCK.

Every start state is one program. In programs 3 and 4, each of a tile's two operations can be any
load, store or eviction on either line:

.. list-table::
   :header-rows: 1

   * - Program
     - Tile 0
     - Tile 1
     - DMA agent
     - Resets
   * - 0
     - store 0, evict 0, store 0, evict 0
     - load 0, store 0, load 0
     - none
     - tile 0
   * - 1
     - store 0, load 1
     - load 0, store 1
     - READ of 0, WRITE of 1
     - tile 1
   * - 2
     - load 0, store 0, load 0
     - load 0, store 0
     - none
     - tile 1
   * - 3
     - any two
     - any two
     - READ of 0, WRITE of 1
     - none
   * - 4
     - any two
     - any two
     - none
     - both tiles

A tile reset may come at any time and only once per tile. It empties the tile's lines, MSHR,
write-back line and input buffers, drops the UNBLOCKs the tile owes, and gives the tile its next
incarnation. The program then goes on with its next operation. Messages the tile had already sent are
kept. ``PROBE_TIMEOUT`` fires only once a tile reset has discarded the probe, and ``UNBLOCK_TIMEOUT``
only once a tile reset has discarded the DATA or the UNBLOCK owed for it, as the specification's bound
requires. A timed-out probe counts as a clean answer with kept I. Under the bound in the coherence
specification, Timeouts, a tile's ``REMOTE_TIMEOUT`` fires only after a memory tile reset, which the
model leaves out, so neither the MSHR nor the write-back line times out. A late DATA is one from before
its tile's reset.

Every write, a store's or a DMA WRITE's, gives its line the next of three values. A ghost keeps each
line's last value written and the set of values a read may return, which is that value alone after a
write. A tile reset that discards a MODIFIED line, or a write-back line whose data no probe and no PUTM
has handed to the home, adds the value that DRAM holds at that moment to the line's set. That is the
only loss the checks allow, and the set returns to one value at the next write.

Checks:

- no deadlock (every run ends with all programs done, all buffers empty and both entries free);
- one writer or many readers: a tile with a line in EXCLUSIVE or MODIFIED is its only holder;
- a MODIFIED copy, and a write-back line whose data the home has not taken, hold the last value
  written, and a SHARED or EXCLUSIVE copy holds a value that may be read;
- a load hit, every installed DATA, every DMA READ and every dirty answer that the home takes return a
  value that may be read, and an accepted PUTM carries the last value written;
- a stale PUTM never drops data that no probe took;
- every message finds a state that expects it: PROBE_ACK and UNBLOCK an entry that waits for them, a
  current DATA the MSHR of its line with a grant that fits the Get, and a current PUT_ACK its
  write-back line.

Each of these events is a cover, and a cover that is not hit fails the run: a probe answered from the
write-back line, a DATA from before a reset, a dirty answer to a directory eviction, a DMA READ, a DMA
WRITE and a GETM, a dirty answer that the home does not take, a PUTM written, a PUTM stale after its
tile's reset, a Get of the owner under another incarnation, a GETM of a listed sharer, a request chained
on a victim line, a Get waiting for a way held by a busy line, a tile reset with its PUTM in flight, a
probe lost to a tile reset, ``PROBE_TIMEOUT`` and ``UNBLOCK_TIMEOUT``.

Left out: flits and poison, failure DATA and the caching-tile table, DRAM errors and word poison, the
memory tile's reset and recovery mode, the tile's timeouts, home generations and the home's
incarnation (the home never resets and no timeout closes a live wait, so no PROBE_ACK or UNBLOCK can be
stale), the probe's copy-out in two ops and the op sent again, bank and port timing, partial stores (a
line has one value, so the model cannot see two tiles' bytes merged), READ and WRITE of more than one
line, a second MSHR or write-back line, more than one way, and more than one reset per tile. Free
programs with three operations per tile, or with two and both a reset and DMA work, did not finish
within the limit, so they were cut to the table above.

Decisions
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Decision
     - Reason
   * - A probe is served in one step, which stands for one slot.
     - Replies always sink, so a second slot only lets a probe leave its input buffer sooner. What a
       probe decides is the same with one slot or two.
   * - The MSHR and the write-back line never time out.
     - With ``REMOTE_TIMEOUT`` within its bound, they time out only when their home was reset. A Get
       that timed out early broke coherence in the model (see Get timed out early below), so the bound
       holds for Gets as it does for PUTMs.
   * - ``PROBE_TIMEOUT`` and ``UNBLOCK_TIMEOUT`` fire only after a tile reset discarded their message.
     - This is the specification's bound. Without it the model fails at once (see below).
   * - A stale DATA is not installed and still gets its UNBLOCK.
     - The home's line is not held until ``UNBLOCK_TIMEOUT``, and no timeout is logged for a late reply.
   * - After a tile reset the program goes on. It does not restart.
     - The Gets and PUTMs the tile sent before the reset stay in the network and meet the new ones.
   * - A line that a reset tile loses may read as DRAM's older value until the next write. No other
       loss is allowed.
     - A tile reset loses the tile's coherent lines, as the specification says. Another tile's stores,
       and stores that the reset tile makes after its reset, must survive.

Rules decided
~~~~~~~~~~~~~

These rules came out of the model and belong in the coherence specification:

- Every dirty answer that the home takes is written to DRAM, also when it goes to a GETM as M. The
  DATA that carries it can be discarded by the requester's reset or be stale at the requester, and the
  line would be lost with it.
- A GETS or GETM from the owner that carries another incarnation than the entry's is decided as
  O(other): the home probes the owner, which is the requester itself, before it grants. The Get may have
  left the tile before the tile's reset and reach the home after the tile's newer Get, so the copy the
  tile holds can be newer than the Get.
- A PROBE_ACK carries the answering tile's ``INCARNATION``. The home takes a dirty answer only from the
  owner of an O entry whose incarnation matches, and takes any other dirty answer (from a sharer, or
  from an owner under another incarnation) as clean with kept I. A write-back line keeps answering with
  its data until its PUT_ACK, also after its PUTM was written or a probe took its data, and a Get from
  before the tile's reset can list the tile again in that time.
- A Get, like a PUTM, must not time out below the bound of the coherence specification, Timeouts. A
  Get that timed out early can be served after the tile's next Get of the line and list the tile
  again under the same incarnation, while the tile's write-back line still holds older data.
- A transaction compares its victim line as well as its line in the chain lookup, and a request to the
  victim line chains on the victim link (the design review, C5).
- The home holds a line after its DATA until the UNBLOCK, and the tile sends the UNBLOCK only after it
  has installed the line or dropped the DATA.
- The probe is decided against the tag and the write-back line in one step (the design review, C1).
- An owned entry keeps the incarnation of the Get that made it, and a PUTM with another incarnation is
  stale (the design review, C3).
- ``PROBE_TIMEOUT`` and ``UNBLOCK_TIMEOUT`` must exceed the round trip of their message (the design
  review, C4).

Counterexamples and directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first four cases were found by the model as the rules above were added, and the last five by
taking one of the design review's rules out of it. Every case except Get timed out early was found
again by taking its one rule out of the final model. That case needs an MSHR timeout, so it was found
with the final rules and a timeout that may fire at any time. Each case that the RTL can meet becomes a
four-tile directed test.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Dirty answer lost with its DATA
     - B holds X MODIFIED. A's GETM takes it by PROBE_INV and is sent DATA M, and A is reset while the
       DATA is in the network. B then loads X
     - the dirty answer was written to DRAM, so B's load returns B's store. The home closes A's DATA by
       ``UNBLOCK_TIMEOUT``. (With the dirty answer kept out of DRAM, as first planned, B read the data
       from before its store.)
   * - Get from before a tile's reset
     - A sends GETM X and the network holds it. A is reset, stores to X again (GETM with the new
       incarnation, granted M) and evicts X, and the network holds its PUTM. The old GETM then reaches
       the home
     - the home finds O(A) with the new incarnation and probes A. The write-back line answers with A's
       data, which goes to DRAM, and the old GETM's DATA is stale at A. The PUTM is then stale, and a
       load by B returns A's store. (When the old GETM was decided as O(req), as first planned, A's
       PUTM was dropped as stale with no probe having taken its data.)
   * - Write-back line answering for an old listing
     - A sends GETM X and the network holds it. A is reset, stores to X and evicts it, and the home
       writes the PUTM while its PUT_ACK stays in the network. B loads and stores X. A's old GETM then
       takes X from B and lists A as owner under A's old incarnation, and B loads X before A's PUT_ACK
       arrives
     - A's write-back line answers B's probe with its data under the new incarnation, the home does not
       take it, and B reads its own store. (Taking every dirty answer wrote A's older data over B's
       store. A write-back line that answers only once, which we tried first, does not help here,
       because no probe had taken its data.)
   * - Get timed out early
     - ``REMOTE_TIMEOUT`` below its bound. A's GETM X times out and A sends a new GETM X, is granted M,
       stores and evicts X, and the home writes the PUTM while its PUT_ACK stays in the network. B loads
       and stores X. A's timed-out GETM then takes X from B, and B loads X
     - not a test of the RTL: the specification's bound rules it out. (The model listed A as owner under
       its own incarnation again, A's write-back line answered with its older data, and the home took it
       over B's store.)
   * - Probe without the write-back line (C1)
     - A stores to X and evicts it, and the network holds the PUTM. B loads X
     - the probe finds X in A's write-back line and answers with its data, and B reads A's store.
       (Answering from the tag alone gave not present, and B read DRAM's older data.)
   * - PUTM from before a reset (C3)
     - A stores to X and evicts it, and the network holds the PUTM. A is reset and stores to X again,
       and its GETM overtakes the PUTM
     - the PUTM is stale at the home. (Accepting it by owner alone wrote A's older data over the store
       that A made after the reset.)
   * - Probe timed out early (C4)
     - A stores to X. A DMA READ of X probes A, and ``PROBE_TIMEOUT`` fires before A answers
     - with the specification's bound the timeout cannot fire while A is alive, and the READ returns A's
       store. (The early timeout returned DRAM's older data.)
   * - Request to a victim line (C5)
     - B loads X, then stores to Y of the same set, which evicts X's entry. A stores to X while the
       eviction runs
     - A's GETM chains on the victim link and starts after the way holds Y, finding no entry for X. (With
       the line alone compared, it started beside the eviction and ended with no directory entry.)
   * - Probe overtaking its line's DATA
     - A stores to X, and a DMA READ of X reaches the home right after A's GETM
     - the READ starts after A's UNBLOCK and returns A's store. (Ending the GETM when its DATA left let
       the READ's probe reach A first, find nothing and return DRAM's older data.)

Home pipeline
-------------

``model/scn_coh_pipe.m`` runs the home agent's directory pipeline and its transaction chain cycle by cycle,
with the stages X, R, C, D and W, the bypasses and the grant order that the architecture note gives in
Home agent, and nothing else. One directory set of two ways and three lines that all map to it make every
miss in a full set an eviction. Two caching tiles and three transaction entries take part.

The directory RAM has one read and one write port. The read of the op granted in X returns the set as it
was before that cycle's write, and W writes one way and the pseudo-LRU bit. Two registers keep the writes
of the last two cycles for C. Each transaction entry holds its phase, kind, requester, line, the way it
holds, its victim line, the two chain links and two tail flags, the line's entry as found at its start,
and whether a probed owner kept a shared copy. Lookups wait in allocation order, and the grant takes an
end first, then a start, then the oldest lookup.

Three requests per run arrive in any cycles, each a GETS, GETM or PUTM from either tile to any line, and
take the lowest free entry. While an entry waits for a way, no request is taken. Once a transaction has
started, its last event (the last PROBE_ACK, the UNBLOCK or the DRAM write response, whichever it waits
for last) may arrive in any later cycle and queues its end op. For a GETS that probed another owner, the
event says whether the owner kept a shared copy. At most one request or last event arrives per cycle. The
directory starts empty, or full with one line owned and one shared by both tiles, with the pseudo-LRU
pointing at either way. Tiles and lines are scalarsets.

Checks:

- every start, and every victim it takes, sees the entry that an atomic reference holds for that line.
  The reference applies each transaction whole when its end passes D, so in chain order on every line;
- an end finds its line's entry unchanged since its start;
- when every request has ended, the directory equals the reference line by line;
- no two started transactions hold one line, as line or as victim line;
- every linked entry is the target of one link, and no link is made twice or to a free entry;
- no line sits in two ways, no way is held by two entries, and a set write overwrites only its own line
  or its own victim;
- no deadlock (every run ends with every request ended).

We checked that each rule is needed by running the model with that rule removed, one at a time. Every
removal below gave a counterexample. Counting an entry's own way as held gave none, because an entry that
holds a way takes it without looking at the held ways, so that is no rule of its own.

Left out: SECDED and the write-back of corrected ways, a second set (and with it the set compare of the
held ways, the wake and the input hold), READ and WRITE packets with their lines chained in order,
incarnations (a PUTM counts exactly when it comes from the owner), probe and unblock timeouts,
generations, recovery mode, data, and the link and DRAM, whose work for a transaction is one last event.
Three requests per run keep the model within the five-minute limit. They reach an eviction whose line and
victim line both have linked entries, a way handed on and a start that waits for a way, but no request
held back while an entry waits. Four requests, run once by hand with two threads, found no error in
34,741,501 states but took 795 s.

Rules decided with the home pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rule below is needed, as the counterexamples show, and the model finds no error with all of them. They
belong in the architecture note and, where they are visible at the ports, in the coherence specification:

- Only W writes the directory, one way with its pseudo-LRU bits under the RAM's bit mask. An end computes
  the line's final entry from the entry it kept at its start and from the answers, and reads nothing. A
  directory eviction's way is rewritten for the new line by the end, so the victim line is busy until the
  whole transaction ends.
- A read misses the writes of the four ops ahead. C merges the two write registers and the op in W, oldest
  first, and D merges the op then in W.
- The entry table is written at the end of D, and the chain lookup and the held ways are taken in R from
  the table, so C and D each correct both with the op in W. A lookup ahead on the same line becomes the
  tail, a start ahead that took this line as its victim becomes the tail, an end ahead of the tail found
  clears it, a way taken ahead is held, and a way freed ahead is free.
- The chain lookup compares each entry's victim line as well as its line, each with a tail flag of its
  own, and an entry has a link for each.
- An end passes the way it holds to the next entry on its line.
- A start that finds every way of its set held leaves the pipeline and waits. An end that frees its way
  makes the waiting entries of its set start again.
- Ends pass the pipeline in order with lookups and starts, and are never applied when the last event
  arrives.

Two more rules were decided here but are not checked by the model, which has no READ or WRITE packets and
one set: lookups are granted in the order their entries were allocated, so two packets meet in the same
order on every line they share; and while an entry waits for a way, no request to its set is taken off
the home's input, so the set's chains drain.

Home pipeline counterexamples and directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample below was found by the model with the rule named removed. The stimulus is given at the
directory pipeline, so each case is a test of the home agent's own bench, with the op timing forced.

.. list-table::
   :header-rows: 1

   * - Case (rule removed)
     - Stimulus
     - Expected outcome
   * - Write missed by a read (write registers, and the set bypass in C and D)
     - Tile 1 GETS line A, which finds no entry; its end writes O(tile 1) in cycle w. A GETS of A by tile 0
       granted in w, w-1, w-2 and w-3 (one run each)
     - the second GETS sends PROBE_SHARE to tile 1 and is granted S; none is granted E from DRAM
   * - Two lookups of one line back to back (chain bypass of a lookup ahead, in C and in D)
     - GETS of line A by tile 1 and by tile 0, granted in consecutive cycles and two cycles apart
     - the second waits on the line link, starts after the first ends and probes tile 1
   * - Tail ended under a lookup (chain bypass of an end)
     - GETS of A whose end passes D in cycle d, a second GETS of A granted in d-2
     - the second starts at once, is decided on the entry the first left and ends; nothing waits
   * - End applied at its last event
     - GETS of A, a second GETS of A granted two cycles later, and the first's UNBLOCK arriving while the
       second is in the pipeline
     - the second starts exactly once, after the first ends
   * - Request to the victim line (victim compared in the chain lookup, the design review, C5)
     - Full set, GETS of line C that evicts A, then a GETS of A granted 1 and 3 cycles later
     - the GETS of A waits on the victim link, starts after the eviction's end, finds no entry, and A's
       holders got PROBE_INV before it was granted
   * - Two entries behind an eviction (second chain link, the design review, C5)
     - Full set, GETS of C that evicts B, then a GETS of B and a second GETS of C, in consecutive cycles
     - both wait and both start when the first ends; the B GETS finds no entry, the second C GETS finds
       the first's entry
   * - Two misses in one cycle pair (held-way bypass of a start)
     - Empty set, GETS of A and GETS of B granted in consecutive cycles
     - they take different ways
   * - Victim held by a transaction (held ways in the victim choice)
     - Full set with the pseudo-LRU pointing at A's way, GETS of A (a hit), and a GETS of C granted one
       cycle later
     - the GETS of C evicts the other line, never A
   * - Way handed on (handover at an end)
     - Full set, GETS of A with a second GETS of A linked behind it, and a GETS of C decided just after
       the first A transaction ends
     - C evicts the other line, and the second A transaction finds A's entry
   * - Wake lost in the pipeline (held-way bypass of an end)
     - Full set, GETS of A and of B (hits) whose ends pass D in consecutive cycles, and a GETS of C
       granted in the cycle before the first of them, so that both ends pass D while it is in the pipeline
     - the GETS of C takes a way and is answered
   * - Wake lost for good (wake at an end that frees its way)
     - Empty set, GETS of A and B take both ways, a GETS of C waits for a way, then A and B end
     - the GETS of C starts after the first end, evicts a line and is answered
