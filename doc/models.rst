Protocol models
===============

We model-check two parts of the design with rumur before their RTL is written: the request and reply
classes between tiles (``model/scn_msg.m``) and one bank pipeline cycle by cycle (``model/scn_pipe.m``).
``make model`` generates each verifier, compiles it with ``cc -O2 -mcx16`` and runs it under a limit of
five minutes. Deadlock detection is rumur's ``stuck`` mode. Every rule of both models changes the state,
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
   * - scn_msg
     - 13,055,820
     - 53,447,036
     - 49 s
     - no error
   * - scn_pipe
     - 925,922
     - 2,966,384
     - 9 s
     - no error

Both times are from one ``make model`` run of this version's models at a host load of about 7 (two layout
runs beside it), well within the limit of 300 s for each model, and the whole run took 127 s with its
compiles and 1.9 GB of memory at most. Earlier runs of the same models at a load of about 19 took 187 s
(scn_msg) and 85 s (scn_pipe). At a load of about 40, scn_msg took 547 s by hand, and ``make model``
stopped it at its limit after 6.2 million states, so the limit holds only on a host that is not
overloaded.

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
