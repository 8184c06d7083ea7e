============
Architecture
============

Each tile of the accelerator has one Stralsund-CNI. Its SRAM array is the tile's L2 cache, its scratchpad
and the storage of its network interface at once: a line can hold cached data, plain scratchpad data, a
command buffer, a counter or a queue descriptor, and the state bits in its tag say which. Because every
line lives in exactly one bank and every op on a line passes that bank's pipeline, the bank pipeline is the
single place where ops on a line are ordered, whether they come from the core, the network or the miss
unit. The rest of the design feeds that pipeline and carries its results away.

We run one clock, shared with the network, and one synchronous active-low reset per tile. What is visible
at the ports is specified in the interface specification; this note explains how the design produces it.


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ``scn_art``
     - region table of 64 entries with a shadow copy, per-entry atomic commit, and three same-cycle lookup
       ports (core, network input, network output)
   * - ``scn_core_port``
     - AXI4 slave; splits bursts into beats, checks each beat against the table, sends local beats to the
       crossbar, remote beats to the network output and cache-build DRAM beats to the miss unit, and puts
       responses back in AXI order per ID
   * - ``scn_bank_xbar``
     - per-requester per-bank queues, the grant of each bank, output credits and the return arbiters
   * - ``scn_tag_pipe``
     - one per bank; tag read and correction, compare or state decode, event rules, nack decision, tag
       write, and the data op handed to the data bank
   * - ``scn_data_bank``
     - one per bank; two RAM halves, SECDED per 64-bit word, read-modify-write, forwarding, scrubbing
   * - ``scn_event``
     - counter slot table with pending fires, transfer slot allocation for firing commands, command
       hand-off and notification drain requests to the network output, queue follow-on FIFOs
   * - ``scn_ni_out``
     - transfer table of 64 slots, packetizer, notification sender and core remote ops; owns the request
       class output
   * - ``scn_ni_in``
     - executes received requests and replies, writes cut-through into the banks, builds every reply; owns
       the reply class output
   * - ``scn_noc_if``
     - the two virtual networks on one link each way: credit counters, input buffers, own-tile loopback
   * - ``scn_miss``
     - cache build only: 16 MSHRs with line buffers, an eight-line write-back buffer, pseudo-LRU victim
       choice, the AXI4 master with a pool of 32 read IDs shared with DMA, and maintenance ops
   * - ``scn_reconfig``
     - cache build only: moves a way between cache and scratchpad under traffic
   * - ``scn_csr``
     - APB4 registers, region table access, error log, incarnation table, interrupt

Units talk through SystemVerilog interfaces with modports. Both builds instantiate one tile body,
``scn_tile``, whose parameter ``Spm`` selects the build, so a fix reaches both. Only the two tops,
``scn_cache_top`` and ``scn_spm_top``, have flat ports, and each is a thin wrapper around the body. The spm
build leaves out tag compare, pseudo-LRU, ``scn_miss``, ``scn_reconfig`` and the AXI master, and its crossbar
has three requesters.


Geometry
========

A line is 64 bytes in two 32-byte rows. Lines are interleaved over eight banks by address bits 8:6, so
consecutive lines walk the banks and a bank owns every eighth set. Each bank's data RAM is split into two
halves, half 0 holding row 0 of every line and half 1 row 1, addressed by {bank set, way}. A half row is 288
bits: 256 data bits and four 8-bit SECDED codes, word w at bits 64w+63:64w with its code at 256+8w+7:256+8w.

The tag RAM of a bank has one row per bank set holding all 16 ways. Each way's entry is the payload {state,
tag or metadata} plus a 7-bit SECDED code over it. A scratchpad region locks one way across the sets it
covers, so a locked access goes straight to (set, way) without compare, and a cached access compares only
the unlocked ways of its set.


Bank pipeline
=============

Requesters and queues
---------------------

Four requesters feed the crossbar: core (0), network input (1), network output (2) and miss unit (3, cache
build only). A requester has already looked up the region and checked permission, so the op it pushes
carries everything the bank needs: whether to compare, the way of a locked access, the tag, the bank set and
row, the region owner, strobes, data and a return tag. A core op also carries its access's domain and its
beat's offset in the row, which only the error log reads. Each requester pushes at most one op per cycle into
its queue for the op's bank; each queue holds two ops (BankQueueDepth). Two are enough for the bank
throughput figure, which depends on the return path far more than on the queues (over 10,000 cycles a
depth of four gave 86.9% and a depth of two 87.3%), and they halve the crossbar's flops, most of which hold rows of write data. A plain
queue frees an entry at grant, so two entries carry one op per cycle to one bank. A core entry is held
until its op leaves T2, so the core reaches one bank at two ops in five cycles.

The core port issues bursts in the order of their address handshakes, AR and AW counted together and a
write first when both handshake in one cycle, and issues every beat of a burst before the next burst. This
one order gives per-ID and same-line ordering across both channels at once.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - X
     - grant among the bank's queue heads; the tag RAM read address is driven from the granted op
   * - T1
     - tag set arrives; all 16 entries are corrected; bypass of the set written in D1 this cycle and of
       metadata from ops ahead in T2 and D1 to the same set; tag compare of all 16 ways
   * - T2
     - state decode (locked) or hit (cached), with the compare of the one way that the op ahead writes
       redone; event rule; nack decision; counter slot and transfer slot
       claims; the data op for the data bank
   * - D1
     - tag write of the re-encoded entry; data RAM read and correction; the response enters the bank's
       output FIFO
   * - D2
     - merge by strobes or counter add, zero-crossing test, command capture, re-encode
   * - D3
     - data RAM write

Every data write, full or partial, happens in D3, so writes retire in grant order. A read uses the RAM in
D1, a full row write in D3 and a read-modify-write in both. A D1 read of a half row that an op in D2 or D3
is about to write takes that op's new row by forwarding. Ops back to back on one set see the tag and
metadata of the ops ahead through the T1 bypass. The op ahead in T2 writes at most one way of the set, so
T2 redoes the compare of that way only, and whether the two ops share a set is also found in T1.

Data ops
--------

The tag pipe turns each op into one data op for the data bank:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Data op
     - Work
   * - read
     - read the row
   * - merge
     - read, merge the strobed bytes, write
   * - write
     - write a full row without reading
   * - add
     - read, add the 64-bit operand to the counter value (word 0), test for a crossing to zero, write
   * - command
     - merge as above and hand the merged row to the event unit as the command
   * - zero
     - write zeros to both halves of the line
   * - meta
     - no RAM access; answer the tag payload in every word
   * - none
     - no RAM access; answer the response code only

Grant
-----

A bank grants at most one op per cycle, the oldest among its queue heads by arrival, with the fixed order
core, network input, network output, miss unit breaking ties. A core op replayed after a nack is aged from
the nack, so it counts as younger than every op of the other requesters already queued. A head is eligible
only if:

- the slot rule allows it: an op that reads half h is not granted in cycle g when the op granted in g-3
  writes half h in D3 (an op that touches both rows counts for both halves). The RAM takes a read
  address in T2, for data in D1, and a write in D3, so these two would meet on the port;
- the bank's output FIFO has a free credit;
- the bank is ready, that is, its initialisation walk is over.

A scrub check is normally granted only in a cycle in which no queue has a head, and after a wait of 64
counted cycles it is granted ahead of the queues (see Patrol scrubber below).

The slot rule keeps the one-port halves from being asked for a read and a write in one cycle. To bound
waiting we add a hold-off: while an older head is held only by the slot rule, no younger op that writes
the half it reads is granted. Counting only cycles in which the bank is ready and has a free credit, a
queue head is then granted within 4 x NumReq x BankQueueDepth + 3 cycles when no scrub check is urgent.
An urgent check costs a head at most seven counted cycles (three while its half clears, its own and three
after), and urgent checks are at least 64 counted cycles apart, so the bound becomes
(64 x (4 x NumReq x BankQueueDepth + 10) + 21) / 57, rounded down: 47 with four requesters and 38 with
three. The arbiter's comment gives the derivation. The crossbar checker asserts the bound, and SymbiYosys
checks it at two requesters without scrub checks to a depth of 30 cycles (see the test plan).

Nack and replay
---------------

Only core ops are ever nacked. The tag pipe nacks a core op in T2 when it cannot proceed now: a firing
command finds no free transfer slot, a line leaving COUNTER finds its slot busy, a line entering COUNTER
loses the counter slot allocator to another bank while slots are free, a line is EVICTING, or (with the
miss unit) no MSHR, no follow-on entry or allocation blocked by reconfiguration. In the same cycle the pipe
drops every core op of that bank in T1 and X. The protocol models need only the younger ops to the nacked
line dropped. We drop the whole bank because it keeps the core's order with no bookkeeping, and the
interface states this rule, so a retried core beat holds every younger core beat of its bank: the crossbar keeps
each core op in its per-bank queue until it leaves T2 without nack, and on a nack it rewinds the bank's
core issue pointer to the nacked op. While the pointer rewinds, the bank grants no core op, so each nack
costs one core grant slot. Ops of the other requesters are popped at grant and never nacked. They touch
only scratchpad lines or lines reserved for them, and they reserve any reply space before they issue.

Responses, credits and return
-----------------------------

Every op that survives T2 gives exactly one response (requester, return tag, response code, row) in D1,
writes included, because later ops see a write through forwarding. The bank's output FIFO holds six entries
and flows through when empty. The crossbar keeps a credit count per bank: a grant takes a credit, a pop gives
it back, and a nacked or dropped core op gives its credit back. Each requester has a round-robin return
arbiter that takes at most one row per cycle from the bank FIFOs whose head is for it. Rows for one requester
from one bank return in grant order; rows from different banks return in any order, and the core port
restores AXI order per ID.

Response codes are okay, error (no region, wrong state, refused state change), uncorrectable and miss.

Core hit timing
---------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - AR handshake; the core port looks up the beat's region and registers beat and result
   * - 1
     - permission check and decode; the op enters its bank queue
   * - 2
     - X
   * - 3
     - T1
   * - 4
     - T2
   * - 5
     - D1; the corrected row flows through the empty output FIFO and the return arbiter into the R register
   * - 6
     - RVALID

Event rules in the pipeline
---------------------------

State changes through the control alias are decided in T2 and written in D1. A control alias store must
strobe exactly one whole 8-byte word. Entering SCRATCHPAD issues a zero op for both rows, also from
SCRATCHPAD. Entering COMMAND clears the flags, also from COMMAND. COUNTER to COUNTER changes nothing and
answers okay. Entering COUNTER from another state claims a counter slot from the event unit in T2: a claim
denied while slots are free is a nack, and only a claim with no slot free is an error. Entering QUEUE sets
head 0, count 0 and the size code. The core port has already checked that the queue fits its region, and
both the core port and T2 refuse size code 7. Leaving COUNTER asks the event unit whether the slot is busy
(busy: nack) and frees it in D1. A slot counts as busy while it has pending fires, a drain in progress, or a
counter op in D1 or D2, so a state change can never free a slot whose zero test is still to come. The
question is asked in T1 for the slot of the way the op names, and T2 takes the registered answer. Only an
add of the bank's own makes a slot busy, and T2 checks the bank's adds in D1 and D2 itself, so the answer
can be stale only toward idle. A set that the op ahead writes may hold another slot by T2, so then the slot
counts as busy. The rules of locked lines read the entry of the named way directly, so they do not wait for
the tag compare and victim choice that pick the way of a cached op.

A command argument word sets its flag when all eight of its bytes are written. The store that completes the
four flags claims a transfer slot in T2, becomes a command op, and clears the flags in its own tag write. The
merged row is captured in D2 and sent to the event unit. Command lines take no write from any requester but
the core. A counter's value word store becomes an add op, and an acknowledgment an add of its byte count
(``BopAckAdd``). A failure acknowledgment is the same op adding zero, which sets the counter's sticky error.
The zero test in D2 bumps the slot's pending fires.

An enqueue or dequeue is decided whole in T2 (``scn_queue_rule``): the head and count come from the
bypassed tag entry, the new ones go into the op's own tag write, and the op touches no data row. What the
op leaves to do, a body write or a row read that ends in a delivery, becomes one follow-on record that T2
pushes into its bank's follow-on FIFO. A core queue op claims its entry in T2 and is nacked when the bank has
none free, which also drops the younger core ops of the bank in X and T1, so two enqueues of one ID keep
their order. NI-in reserves the entry a cycle before it issues any 8-byte WRITE of word 0 or 1 of a line, marks the
op in its return tag, and T2 gives the entry back when the op turns out to be no queue op. A full queue
answers error to the core and miss to NI-in, which NI-in sends as a failure ACK without the error flag.
Leaving QUEUE with parked reads answers error, and so does a walk op on such a line. Each record names its
descriptor line by way and set, and in T2 a control alias store or walk op on a QUEUE line asks the
follow-on unit whether a record of that line waits in the bank's FIFO or in NI-in's engine. While one does,
the store is nacked like a busy counter's and the walk op refused. The engine shows its record until the
crossbar takes its body write from NI-in's port, or until its read is answered. The body write then
waits in its bank's crossbar queue, and the bank's age order grants it before any core store that
follows the answer of the state change.

Errors in the pipeline
----------------------

A correctable tag entry is used corrected and written back by the op's own tag write. An uncorrectable one
keeps two inverted check bits through every tag write of its set, until a lock or unlock op of the walk or
the row 1 fill of the refill that holds the way rewrites it. A plain read that
finds a correctable data word returns it corrected and logs it, but does not write it back, because an op
that does not write at grant time has no D3 slot of its own. A read-modify-write (merge, add, command)
writes the corrected row back through its own D3 write.

An op answers uncorrectable whenever its row holds an uncorrectable word that the op does not rewrite in
full. Such a word is written back with a fresh code of which two check bits are inverted, so it stays
uncorrectable. An add never rewrites the value word, and its strobes on words 1 to 3 merge like a store.
An add on a poisoned value word neither adds nor fires, and a command whose row still holds one is
dropped.

The data bank makes at most one report per op, the uncorrectable one before the correctable one, and none
when its row was forwarded rather than read. Its report address is the RAM location {way, set, row, word,
3'b0} of the lowest bad word.

Patrol scrubber
---------------

Each tag pipe holds a scrubber (``scn_scrubber``) that walks the data rows of its bank in the order {set,
way, row}. It asks the bank's arbiter for a slot at most once per interval, and the arbiter grants it in a
cycle in which no queue has a head, the bank is ready and the slot rule lets its row be read. Traffic that
never leaves a bank's queues empty would starve that scrubber, and the pass synchronisation below would
then hold every bank's scrubber. So the arbiter counts the cycles with bank ready and a free credit in which
the request waits, and after 64 of them the request is urgent: the bank grants no queue op until the
check's half is clear of writes in flight, at most three cycles, and then grants the check. A request is
therefore granted within 67 such cycles, as the interface specification states. Under saturating traffic
with the reset interval of 256 this takes at most one slot and three idle cycles in about 320 cycles. A
granted check enters X like an op: the tag RAM reads its set, T1 corrects it with the same bypass as any
op, and T2 sends the data bank a merge of no bytes, flagged as a scrub check, for a valid line with a good
tag entry (otherwise a data op none). A way that a miss took while it was INVALID counts as not valid
until its refill ends, because its rows still hold stale RAM contents. T2 knows it as an EVICTING way
whose tag is that of a valid cacheable MSHR of the set. The check of row 0 of a line also judges the line's tag entry: a
correctable entry is written back by the check's own tag write in D1, and a bad entry is reported at the
RAM location of the line.

In the data bank the check reads its row in D1 with forwarding from D2 and D3, so it sees every write
granted before it, and it pushes nothing into the output FIFO. It writes the row in D3 only when the row
came from the RAM and held a correctable word, and the encoder keeps uncorrectable words uncorrectable. For
the slot rule the arbiter counts every check as writing its row in D3, whether it writes or not, so a read
granted three cycles later never meets that write. A younger op that reads the row while the check is in
D2 or D3 takes the check's row by forwarding, which equals the RAM's row corrected, so a check that writes
nothing changes no answer. Checks are never nacked and never dropped by a core nack.

A bank that has checked its last row parks until every bank has, and the register block then starts the
next pass in all of them. The register block counts the checks and the passes, and counts the reports of
the checks, which the tag pipe and the data bank also send to the error log with the scrub bit of the source set.


Core port
=========

The core port takes a beat through two stages:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - lookup
     - the next beat in burst order is chosen from the two address queues and the channel order, its
       address goes to the region table, and beat and lookup result are registered
   * - issue
     - permission, kind and control alias checks, the bank op or remote op, the reorder buffer slot or
       write tracker entry, and the issue to the crossbar or NI-out, or an answer at once (SLVERR, failed
       exclusive)

The stage keeps the region table off the paths into the reorder buffer, the write tracker and NI-out, which
would not close at 360 MHz with the lookup, decode and issue in one cycle. An empty address queue shows the
burst of the handshake cycle as its head, so an idle port looks up the first beat in the handshake cycle and
the core hit timing of the bank pipeline holds. The lookup stage takes the next beat whenever it is empty or
its beat issues, so beats still issue one per cycle.

A beat keeps the result it was looked up with until it issues, and a table commit applies from the next beat
the stage takes. Its bank request therefore stays valid until the crossbar takes it or a reset of the tile
cuts it, as the crossbar asks, and the interface rule that an access past its lookup completes under the old
entry holds. The lookup in the handshake cycle starts at the AXI address inputs, so that path carries the
input delay of the ports in front of it.


Event unit
==========

The event unit holds the 64 counter slots, each with the line address of its counter and a saturating
pending-fire count, and the claim logic for counter and transfer slots. All eight tag pipes may claim in
one cycle. The allocator grants one claim of each kind per cycle, rotating among the banks, and only
while a slot is free, so two pipes never take the last slot. A granted claim marks its slot in use at once
and writes the slot's line address one cycle later, so the grant drives only the in-use flags. Nothing can
fire on a slot in its first cycle, so its line is in before it can be drained or reported.
Captured commands go to the network output in reserved transfer slots and never wait. For each pending fire
the unit asks the network output to drain the slot: it reads the notification word and addresses and sends
the notifications, then reports the drain done.

Queue follow-on entries are split per bank, two per bank (``scn_queue_follow``), so the eight pipes never
compete for one entry. A bank's count of free entries is taken by an NI-in reservation first and by its own
pipe's claim second. The FIFOs drain one record at a time, rotating among the banks, into NI-in. There a
small engine issues the body write, or the row read followed by the delivery, through NI-in's own bank port
with the reply-class return tag, and sends the delivery on the reply output between whole replies of
requests. Because every record of one queue sits in one bank's FIFO and the engine takes them in order,
body writes and reads of one queue reach the body banks in the order of the queue's ops.

A dequeue that the queue's tile stamps (a local core dequeue, or a packet whose response is not on its
source tile) is stamped as it issues, and the stamp rides in word 3 of its row, which a queue write never
strobes. The core port reads the table every cycle for the response tile in the word that heads its write
buffer, and a store shaped like a dequeue waits one cycle when it has just reached the head, so it always
leaves with the answer of the cycle before. NI-in reads the table in the cycle a queue write takes its
follow-on entry, which is at least a cycle before the write issues. Both use the own incarnation for the
own window. T2 writes the stamp into the follow-on record or the parked entry, and the engine sends what
the record holds. Each of the two reads has its own copy of the table in the register block, written
together with the first, so neither waits for NI-out or the APB.


Network interface
=================

Link
----

``scn_noc_if`` keeps a credit count per class for the output and an eight-flit buffer per class for the
input. Flits of the two classes may interleave on the link, and within a class a packet's flits stay
together. Packets to the own tile never leave: they loop back into the own input with the same checks.

Network input
-------------

``scn_ni_in`` takes the head of each class in turn, checks the header and the region, and executes:

- a WRITE as cut-through bank writes, then an ACK;
- a READ as bank reads, then an RDATA;
- an ACK as a counter add, or the completion of a core remote store;
- an RDATA as bank writes and a counter add, or the completion of a core remote load.

Before it issues any bank op of a request, NI-in reserves one of four job entries, a reply slot when the
request will be answered, and for a READ one of two read buffers of eight rows. Requests wait only for
these, so a request never blocks a reply. Replies need nothing but the banks, which never nack NI-in, so
they always sink. A reply lands only on SCRATCHPAD or COUNTER lines and is otherwise dropped. Replies whose
incarnation is not the tile's own are dropped before any bank op. A poisoned or malformed packet is drained
to its tail, and each packet makes at most one error report.

NI-in has one bank port, and each cycle it takes at most one op into it. Follow-on queue ops go first,
then request rows, and reply ops (RDATA rows and counter adds) take the slot when neither is offered. We
give requests the slot because a streamed WRITE that waits behind the ACK add of an earlier packet backs
up its whole link. To keep replies sinking, a reply op that has lost 10 slots in a row while it was offered
takes the next free slot ahead of everything else. A reply op therefore waits at most 10 slots in which the
port has room, and the bound checker asserts this. The region lookup is shared in the same way. An RDATA's
ack lookup goes first, and the two heads take turns, but a head asks for the lookup only while the stage
behind it is free, so a reply head that cannot move yet never takes the lookup from a request head that can.

Network output
--------------

``scn_ni_out`` serves the transfer table, notifications and core remote ops, and sends only requests. A
transfer's addresses are checked with the command owner's domain before it takes its slot. It packetizes at
256-byte boundaries of the target, reads the source rows of up to three packets ahead and frees its source
buffer row by row as flits leave, so back-to-back packets leave with no idle link cycle. It round-robins
between active transfers at packet boundaries. Requests are stamped from the incarnation table with the
incarnation of the tile that will receive the reply.

In the cache build NI-out reaches DRAM through ``scn_dma_if``, whose memory side is the miss unit's AXI
master (IDs 16 to 31). A transfer with a DRAM source leaves the round robin and goes to the burst reader
(``scn_ni_out_dma_read``). It keeps up to 16 bursts of 512 bytes in flight into a 256-row stream buffer,
one 16-row segment per burst tag, and asks for a burst whenever a segment is free, taking the lowest free
tag. For a destination on another tile a feeder passes the rows of the packet bursts, in the order they were
asked for, to a second packetizer, which sends WRITEs cut at 256-byte destination boundaries. A row shared
by two packets stays queued for the second.

DRAM data for the own scratchpad never enters the link. The direct path (``scn_ni_out_dma_direct``) looks
up the destination of each burst's first and last byte once, after the burst's first beat is in, taking
the bursts with a beat in round robin over the tags. A lookup at the read request would keep a region
that software unlocked and locked again for another owner while the read was open. The direct path then
picks any checked burst with a row in, round robin over the tags, so bursts are written in the order they
return. A picked row is read from the
stream buffer into a four-entry queue, rotated to the destination lanes and written through NI-out's own
bank port, as one write when source and destination share their lanes and as two otherwise. The feeder and
the direct path share the buffer's read port and take turns when both ask, and on the bank port the direct
writes take turns with the source rows of local transfers behind the notifier and the counter adds. Each
burst counts its writes that are still unanswered, and when the last answer is in it queues for its
counter add, which reuses the add rules of the DRAM destination. The burst's segment stays taken until its
add is made, so a tag frees out of order. The 150-cycle memory keeps about ten bursts in flight for one
beat a cycle, and a segment is held for roughly the latency, its 16 beats, the bank answer and the add,
which the 16 segments cover. Transfers with a DRAM destination are packetized as usual, and the
flits of a packet with a DRAM target are turned into one write burst (``scn_ni_out_dma_write``). After BRESP
the packet's byte count is added to the local ack counter through NI-out's bank port. In the spm build the
same packets go to the memory tile instead.

Core remote ops are non-posted. The core port keeps one per line in flight, reserves the buffer for a load's
data before the READ leaves, and completes an op that has no reply within the timeout with an error.

NI-out's completions and the miss unit's answers share one input of the reorder buffer and the write
tracker. NI-out's go first because they always sink. A miss answer that is refused stops the issue of
remote ops until it is taken, and the four line guards allow at most four remote ops in flight, so the
answer is refused in at most four cycles in a row. Holding NI-out instead would cost it a buffer of four
rows for replies that NI-in cannot hold back, while the stop costs a remote op a few cycles at issue, and
only while a miss answer waits.


Cache side
==========

A cached op compares the tags of the unlocked ways. The miss decision is taken in T2 of the op's bank,
against a view of the two MSHRs and the one write-back line that belong to that bank, so the eight pipes
never claim the same entry and no allocator is shared. The view comes straight from the miss unit's
registers, and a claim made in T2 writes those registers at the end of the same cycle, so the op in T2 one
cycle later sees it and no bypass is needed. Only the wide captures wait a cycle, as described below. A miss either merges into the bank's
MSHR already holding the line or takes a free one together with a victim, chosen by tree pseudo-LRU among
the ways that are unlocked, not EVICTING and not blocked by reconfiguration; an empty way goes first. Each
MSHR has a 64-byte line buffer with a byte mask: a store that misses merges there and completes, and the
refill writes memory data only under the bytes no store has written. A load that misses is answered from
the buffer once the refill is in, through the core port's remote return path and its reorder buffer. While
a load waits in an MSHR, younger core stores to its line are nacked (with the younger ops of the bank in X
and T1), so the load cannot return their data.

The MSHR closes in two steps. The last refill beat marks the data complete, and the open flag falls one
cycle later, once the victim is copied out. An op in T2 that still sees the MSHR open claims it at the end
of that cycle. To keep the T2 decision off the wide registers, its bytes and marks land in the line buffer
one cycle later, and a load takes its load slot one cycle later, its registered claim holding the MSHR as
a waiting load meanwhile. In the cycle the bytes land, the MSHR is not filled, flushed or answered from.
The fill op reads the buffer and the byte mask only in a cycle in which the MSHR is already closed and
every merge has landed, so it carries every merge. An op that sees it closed is nacked. The
fill writes row 0 first and row 1 second, and only the row 1 op writes the tag entry, so the way stays
EVICTING, with the victim's tag or the new one, until both rows are in. The miss checker asserts that a fill op
leaves only a closed MSHR.

The row 1 op writes the whole entry from the MSHR's tag and its dirty flag, so it does not need the entry's
old contents. When the entry has turned uncorrectable under the refill, T2 clears the way's poison flag for
that write, as it does for a walk op that rewrites a bad entry, and the line is installed with its merged
stores. Nothing else may change a way while a refill holds it (a lock or unlock op that finds the entry bad
is refused until the MSHR is free), so the MSHR's tag and the EVICTING state are the entry's true contents
until then. The tag pipe checker asserts that the row 1 fill of every refill in the MSHR view writes a good
entry with the fill's state and tag, and the miss slice checker that merged stores leave an MSHR only in a
DIRTY fill or, after a failed refill, in a write that memory has answered. Fill and copy-out ops report a
bad entry at their line's address with domain 0, because their owner field carries the fill flags.

The victim becomes EVICTING in the same T2, before anything is copied, and core ops that find an EVICTING
line are nacked until it is replaced. A dirty victim is then copied out in two row reads into the bank's
write-back line. Clean maintenance and a lock op of the reconfiguration walk that finds a DIRTY line use
the same state and the same write-back line, and end with a state-only op that makes the line CLEAN or
INVALID. The lock op's write back ends INVALID, so core stores cannot keep the line DIRTY between the walk's
retries. A refill or non-cacheable read of a line still in the write-back line waits for that write's
BRESP. The bank response flags each uncorrectable word of a row it read, and the write-back line keeps
those flags, so a bad word is sent with its eight strobes off and the rest of the line is written.

Maintenance by address also compares its tag and set with the bank's MSHRs and with the line held in the
write-back line, which the miss unit presents to T2 beside the free flag. On a match T2 answers error, and
the maintenance engine sends the op again. A clean therefore waits for a store merged into an MSHR to be
filled and then writes it back, and an invalidate cannot be followed by a fill of older data.

Refills, write-back reads, maintenance ops and the walk use the miss unit's requester, in round robin. Read
IDs 0 to 15 belong to the MSHRs and 16 to 31 to DMA bursts, which share the address channels in round robin.
The DMA path keeps at least 16 bursts of 512 bytes in flight, which covers the 150-cycle memory latency of
the streaming target.

The memory port has a reset of its own, ``mem_rst_ni``, which comes with the system reset and not with a
reset of the tile alone. ``scn_mem_isolator`` in ``scn_cache_top`` sits between the tile's AXI master and the
port and is the only logic on that reset. It holds AW, AR and W in register slices that the tile's reset
does not clear, so a VALID raised toward memory keeps its payload until memory takes it. From the cycle
``rst_ni`` is low it fills the write bursts still owed beats with zero-strobe beats up to WLAST, takes and
drops every response of the transactions issued before the reset, and keeps the tile's ready signals low
until its counters of open reads, open writes and bursts owed data are back at zero. A small FIFO of burst
lengths in address order tells it where each WLAST falls. The slices take one transfer per cycle and add
one cycle to addresses and write data. Responses pass through in the cycle they arrive.

A refill that fails with stores merged into its MSHR writes those bytes to memory under their mask, as one
line write with the bank's store ID, and keeps the MSHR until the write response, so no store answered OKAY
is lost and the line is not refilled before its bytes are in memory.

Reconfiguration
---------------

To lock a way for a region, ``scn_reconfig`` checks the shadow entry, blocks allocation into that way for
the region's sets, waits until no MSHR targets it there, walks the sets and then commits the entry as it
was checked. To unlock, it checks the active entry, removes it first, so later accesses fault, then walks
the sets and unblocks allocation. Either start is refused when the entry breaks the kind, size, alignment
or window rules of a scratchpad entry or names way 0, and only one reconfiguration runs at a time.

The miss unit matches the block against the set in T1 and registers the blocked ways for T2, so an op sees
a block one cycle after it is raised, still before the walk's first op, which passes the crossbar first.
An allocation made in that cycle is one the walk finds like any made before the block.

The walk issues one maintenance op by set and way per line through the miss unit's requester, one per cycle
when the bank keeps up. Each op carries the region's address bits above the set as its tag, so the line it
names has its address in the op, and the tag pipe reports a tag error of the line at that address. A lock op makes the line a zeroed SCRATCHPAD line. An unlock op makes a locked line
INVALID and leaves other lines alone. A COUNTER line's slot is freed by either op once the slot is idle. The
tag pipe answers error for a lock op on a DIRTY or EVICTING line and for either op on a busy counter, and the
walk keeps the line and retries it after 16 cycles. An abort stops new ops and retries, waits for the ops in
flight, and then drops BUSY, which also lifts the allocation block. That is safe because the lines already
locked are never victims, and the unlock that software runs next leaves the cache lines the lock had not
reached, DIRTY or not, as they are. A register commit in the same cycle as the walk's own commit is held for
one cycle.

An unlock's region can still have counter fires after the removal, pending ones and those of adds looked up
before it. The unit therefore keeps the entry it removed, with its index, from the removal until the next
walk starts, and an abort leaves it in place. The region table answers a counter drain with it when no
active entry matches (see Region table and error log), and the walk's op on a COUNTER line waits until the
slot is idle, so the walk ends after the last of those drains. The spm build has no walk and never holds a
removed entry.

Accesses that look a region up and reach the banks later are fenced by an epoch bit in the region table,
which every lookup takes. Each lookup port reports, per epoch, whether a read or write it looked up is still
unanswered:

- the core port counts scratchpad loads and stores from the lookup stage until the bank answers, with the
  epoch in a spare bit of the return tag;
- NI-in keeps the epoch with each job, landing and add entry, and with a head waiting in its C stage, and
  reports an entry until its ops are answered (a landing until its add is taken, the add until answered);
  READ jobs are watched like WRITE jobs;
- NI-out's direct path counts bursts per epoch from the first lookup until the burst queues for its add,
  and both add units report an add from its lookup until the crossbar takes it, then count it in flight
  with the epoch in bit 0 of the return tag until it is answered;
- NI-out's transfer table flags a local source from its lookup until the source queue takes the packet,
  the source queue keeps the epoch per packet until its last row read issues, and a count per epoch
  follows the row reads, with the epoch kept per row buffer entry, until they are answered. The notifier
  flags its counter line from the drain's lookup until both rows are back.

The counts are instances of one small module (``scn_epoch_count``), whose bound checker asserts that no
count underflows or wraps. Every commit asks the table for a flip, a register commit and the walk's own
alike, and so does the walk at the start of a lock. The table flips only while no access of the epoch it
would reuse is unanswered, at the edge that applies the commit. A request that finds that epoch busy is
kept as a pending flip, and the lookups made until it flips stay in the old epoch, so they are waited for
as well. The table's busy flag is the pending flip ORed with the earlier epoch's flags. The walk waits on
it before its first line op, and ``ART_COMMIT.DRAINING`` shows it to software, so a driver that reads
DRAINING = 0 after a commit knows that every access looked up before the commit is answered (review row
R54). A lock's walk fences only once the flag is low, so after an abort in the wait the next walk first
waits out the accesses left behind. An unlock's removal may find the flag raised by a register commit
made since its settle, and its flip then waits like any other. The table ORs three pairs of flags, so
neither the table nor the walk searches anything, and the pending flip adds one flop. A lookup's registered result gains one bit, and no stage of the lookup or bank paths
gains logic in series. The change has not been synthesized.


Region table and error log
==========================

The active entries are flops, because the three lookups read all 64 of them every cycle. For each base bit
an entry keeps two flags, set at commit from the base and the size: an address bit of 1 breaks the match,
or an address bit of 0 does. A lookup therefore needs one gate per bit and no size decode, and it returns
the winning entry's attributes with the base as matched (address bits at and above the region size, zero
below and on a miss). The shadow entries, and a copy of the active entries as committed, sit in two 64x64
register files, since only readback and commit read them. Flops per entry say which entries were written
or committed since reset, and the others read as zero.

NI-out's port has one more comparator, against the entry removed by the last unlock. The notifier marks its
lookup of a counter line as a drain's, and only such a lookup that matches no active entry is answered with
the removed entry, its owner, way and index included. Lookups of notification addresses and of every other
access never see it. The entry comes from flops of the reconfiguration unit, so its size decode is off the
address path, and the result gains one 2:1 multiplexer after the active match. When the comparator was
added, the table alone (35,168 cells then), synthesized through its layout wrapper with the layout's config
and SDC and timed before placement at the slow corner, kept +168 ps of setup slack at 360 MHz on the NI-out
result and +138 ps on the NI-in result, which has no such comparator. In the full-size ``make synth`` of
this version, the worst path of both builds is NI-in's reply path through this lookup, at +217 ps in the
cache build.

The table reads both register files at ``read_index`` every cycle and answers in the next cycle, with the
shadow write and the commit of that cycle bypassed. A commit takes its entry from the shadow write of the
cycle before when that names the same entry, and from the readback otherwise, so a commit must name the
entry written or read in the cycle before. The checker asserts this rule.

- Register commits name ``ART_INDEX``, which is also the read index, and which changes at least two cycles
  before the next access, so reads and field merges need no wait state.
- A walk commit follows its own shadow write, and a held register commit follows the walk commit.
- A write of ``RECONF_CONTROL`` with START set presents its index for one cycle, so the unit checks the
  entry in the start cycle. The unit takes the read index in that cycle, so a region table access right
  after it waits one cycle.

The error log counts every report. Each class captures its first error only from the units that raise it,
which keeps the capture multiplexers to one or a few inputs per class:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reporter
     - Classes
   * - core port
     - LOCAL_ACCESS
   * - tag pipe (eight)
     - ECC_CORRECTED, ECC_UNCORRECTED, LOCAL_ACCESS (core ops its lines refuse), SLOTS_EXHAUSTED
   * - data bank (eight)
     - ECC_CORRECTED, ECC_UNCORRECTED
   * - event unit
     - FIRE_OVERFLOW
   * - network input
     - REMOTE_ACCESS, REPLY_DROPPED, STALE_REPLY, POISON, MALFORMED
   * - network output
     - LOCAL_ACCESS (failed DRAM bursts), REMOTE_ACCESS (refused direct writes), REPLY_DROPPED (denied
       counter adds), STALE_REPLY, TIMEOUT, COMMAND_REFUSED
   * - miss unit, reads and writes (two)
     - LOCAL_ACCESS

A unit that raises a class outside this table must be added to it; the log checker flags such a report.

The miss unit reports failed reads and failed writes on separate ports, because one read and one write
response can end in the same cycle, also for the same bank. Its checker asserts that every failed read or
write is reported in the next cycle.


RAMs
====

RAMs sit behind two wrappers, ``scn_ram_1p`` (one port, no write mask, registered read) and ``scn_ram_1r1w``
(one read and one write port, a read of the word written in the same cycle returns the old word, so users
bypass). At or below 4,096 bits they are flops; above, they tile ASAP7 macros: fakeram7 256x256 and 256x32
for the one-port RAMs and fakeregfile 64x64 for the 1R1W RAMs. We write our own simulation models of the
macros.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - RAM
     - Shape
     - Full size
     - Layout size
   * - data half (two per bank)
     - sets per bank x 16 rows by 288 bits
     - 1,024 rows: four deep of 256x256 plus 256x32
     - 256 rows: one 256x256 plus one 256x32
   * - tag (one per bank)
     - sets per bank rows by 16 entries
     - 64 rows by 544 bits: nine 64x64 side by side
     - 16 rows by 576 bits: nine 64x64 side by side
   * - region table shadow and active copy
     - 64 entries by 51 bits
     - one 64x64 each
     - one 64x64 each

Tables above 4,096 bits (transfer table, MSHR and write-back data, packet buffers) also use the wrappers.
The region table asks ``scn_ram_1r1w`` for macros although its tables are smaller, so they do not become
flops with full-width selects.


Reset
=====

Every control register is reset synchronously, and nothing relies on an initial value. After ``rst_ni``
rises each tag pipe walks its sets, one per cycle, writing INVALID (cache build) or SCRATCHPAD with both data
halves zeroed (spm build), and holds its ready low until done. No op is granted before ready. The core port,
the register port and the link's credit return stay closed until every bank is ready.

The gate-level check of ``make gates`` starts every flop of the synthesized netlist at X, those without
reset included, and every word of the RAM models too. A control register left out of the reset then
stays unknown after reset and fails the check once it steers an output (see the test plan, Gate-level
checks).


Budgets
=======

A 256-byte packet is nine flits, so the link carries at most 28.4 payload bytes per cycle and the RDMA target
leaves about 36 idle flit slots in 64 KiB. The bank throughput figure holds at 0.375 grants per bank per cycle
with output FIFOs of at least four entries. The crossbar unit test measured 87.4% of the offered accesses
completed (131,159 of 150,000 over 50,000 cycles, three requesters, queues of two ops, banks never stalling,
every bank's scrubber on at the reset interval of 256 cycles and granted 1,536 checks) against the 85% target;
it runs under ``make test-slow``. The version with queues of four ops and no urgent scrub checks measured
87.2%.

Planned split of the 48-cycle remote write (cycles): last argument store through lookup, crossbar and
read-modify-write to the captured command 7; transfer start, header, two source reads and data flits onto the
link 12; network 4; input buffer, decode, region check, two bank writes and the ACK built 7; ACK onto the link
2; network 4; decode and counter add landed 8. That is 44, and only the sum is the budget.


Home agent
==========

The home agent runs in the memory tile (``scn_mem_top``) and keeps the directory of the coherent part of
DRAM that the coherence specification describes. Its RTL is built and tested at the memory tile's own
bench, and it has not been synthesized or laid out. No tile uses it yet, because the tiles' side of the
protocol (the COHERENT kind, the coherent line states, the probe engine and the third class at the link)
is not built.
READ and WRITE packets with the noncoherent bit set take a packet slot instead of transaction entries and
never reach the directory.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Unit
     - Job
     - Passes on
   * - ``scn_noc_if``
     - the link as in the tile, with the probe class added and without loopback
     - request and reply flits to ``scn_home_in``; probe and reply flits out
   * - ``scn_home_in``
     - header checks (line homed here, length, caching-tile table), one transaction entry for each line
       of a coherent request or one packet slot for a non-coherent READ or WRITE, PUTM and WRITE data
       into the rows of their entries or slot, PROBE_ACK and UNBLOCK matched to their entry by number and
       generation
     - a lookup op for each new entry; non-coherent packets to ``scn_home_nc``; answers to the entries;
       data rows to ``scn_home_rows``
   * - ``scn_home_dir``
     - the directory pipeline below
     - links, starts and ends to the entries; the probe mask, DRAM access and reply each start needs
   * - ``scn_home_tbe``
     - the 32 transaction entries with their timers
     - pending ops to the pipeline; probe, DRAM and reply requests to the units below; the lines and
       victim lines its entries name, to ``scn_home_nc``
   * - ``scn_home_nc``
     - the READ and WRITE packet slots. A packet waits while an entry names one of its lines,
       then asks for one burst, and its slot is freed when its reply has left, or at the write response
       of a WRITE that owes no reply
     - DRAM bursts to ``scn_home_mem``; replies to ``scn_home_out``
   * - ``scn_home_rows``
     - the row buffers: two 32-byte rows per entry with a byte mask per row, and the rows of both slot
       pools, in three RAMs. Each RAM takes one write and one read per cycle, in round robin among the
       units that ask
     - row data to ``scn_home_out`` and to ``scn_home_mem``
   * - ``scn_home_probe``
     - the probes of one entry at a time, one per cycle, from its probe mask
     - probe flits
   * - ``scn_home_mem``
     - 256-bit AXI4 master taking the bursts of entries and slots in turn, reads and writes of 64 to 256
       bytes, a free read or write ID per burst from pools of 32 each with a table from ID to the burst's
       owner (entry or slot), at most one access per line outstanding, and reset isolation as
       ``scn_mem_isolator`` gives the cache top
     - read beats into the rows; write responses to the entries and slots
   * - ``scn_home_out``
     - DATA, PUT_ACK, RDATA and ACK, with the payload read from the rows, taking the replies of entries
       and slots in turn at packet boundaries
     - reply flits
   * - ``scn_home_csr``
     - registers, error log, counters and interrupt
     - configuration to every unit; error reports in

``scn_home_probe`` sends each probe once, and a probe that times out is never sent again (see the
coherence specification, Timeouts).

Directory
---------

Sets and tags follow the memory tile interface (Sizes and parameters), which leaves a tag of at most 21 bits
(23 at the layout size). A way holds the tag, the 2-bit state and the 16-bit holder field under a 7-bit SECDED
code, 46 bits (48), and a set row holds eight ways and the seven bits of a tree pseudo-LRU. The pseudo-LRU
bits carry no code, because any value of them still names a legal victim.

Every directory op belongs to one transaction entry, and there are three kinds:

- a lookup is the first op of a new entry. It finds whether the line already has a transaction, as the line
  or the victim line of another entry, and either links the entry behind the youngest one or starts it;
- a start is the op of a linked entry whose turn has come, or of an entry that waited for a way;
- an end closes a transaction. It writes the line's final entry and starts the entries linked behind it.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - X
     - grant, to an entry with an end pending first, then to one with a start pending, lowest entry first,
       then to the oldest lookup; the entry's line gives the set, which drives the directory read address
   * - R
     - directory read through the macros and the row multiplexer of the tiled RAM; in parallel the chain
       lookup (the op's line against the line and the victim line of all 32 entries, each qualified by its
       tail flag) and the held ways (the ways of the op's set that other entries hold)
   * - C
     - SECDED correction of the eight ways; the writes that the read missed merged in, from the two write
       registers and from W; tag compare of the eight ways; chain lookup and held ways corrected by the op
       in W
   * - D
     - the write of the op in W merged in and the compare of its way redone; chain lookup and held ways
       corrected by that op; the decision; the entry table written at the end of the cycle
   * - W
     - SECDED encode and the masked write of one way with its pseudo-LRU bits; probes, DRAM access and
       the reply passed to their units

The read has a stage of its own because its data crosses 32 rows of macros and a wide multiplexer, and the
chain lookup has one because it compares 64 line fields of 33 bits and must yield a single hit. The
decision (state table, victim choice among the free ways, probe mask, link or start) needs the compare, so
it cannot share C, and the encode sits in W to keep it off the decision.

Only W writes the directory, and only one way and its pseudo-LRU bits, through the RAM's bit mask. An end
writes when the line's entry changes, and a lookup or start writes only a way whose read was correctable and
not replaced by a bypass. The read of an op in X returns the set as it was before that cycle's write, so it
misses the writes of the four ops ahead. C takes the oldest two from two registers that keep the last two
writes and the third from the op in W, and D takes the fourth from the op then in W. Because only one way
changes, D redoes the compare of that way alone. The entry table is written at the end of D, so the chain
lookup in R misses the two ops ahead, and C and D each correct it with the op in W. Ops on one set or one line
may follow each other in every cycle, and nothing in the pipeline stalls. An op that cannot go on leaves the
pipeline and waits in its entry, because the ends that would let it go on pass the same pipeline.

Decisions
---------

- A lookup whose line has a tail (an entry with that line and its line tail flag, or with that victim line
  and its victim tail flag) is linked behind it through the matching link, takes the line tail flag and
  waits. Otherwise it starts at once.
- A start decides from the line's entry as the coherence specification's Decisions say, and keeps the
  entry's state and holder field in its transaction entry. A hit holds the line's way. A GETS or GETM that
  misses takes the way it already holds, or else the lowest empty way that no entry holds, or else the
  pseudo-LRU victim among the valid ways that no entry holds. A victim's line becomes the victim line,
  with the victim tail flag, and its holders fill the probe mask. A PUTM, READ or WRITE that misses takes
  no way.
- A start that finds every way of its set held by other entries waits for a way. While an entry waits,
  ``scn_home_in`` takes no request to that set off its input.
- An end writes the final entry into the way it holds (INVALID where the Decisions leave no entry), which
  it computes from the kept state and holder field and the answers, so it reads nothing. The write sets
  the pseudo-LRU bits of that way, and an eviction's way is rewritten for the new line only here, so the
  victim line stays busy until the end. The end frees its entry and starts the next entry on each of its
  two links.
- The way of an end passes to the next entry on its line, so a line whose next transaction is about to
  start is never chosen as a victim. An end that frees its way instead makes every entry of the set that
  waits for a way start again, and they are granted lowest entry first.
- An end is an op like the others and takes effect in D, never when the transaction's last event arrives,
  because a lookup still in the pipeline may have found its entry as the tail.

The home pipeline model checks the pipeline and these rules on one set, and the protocol models note (Home
pipeline) lists what it leaves out and the case behind each rule.

Transaction entries
-------------------

The 32 entries are flops, because the chain lookup reads the line fields of all of them every cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Field
     - Bits
     - Holds
   * - phase
     - 4
     - free, lookup pending, linked, start pending, waiting for a way, active, end pending, and whether
       its op is in the pipeline
   * - kind
     - 3
     - GETS, GETM, PUTM, READ or WRITE
   * - line
     - 33
     - address bits 38:6
   * - requester
     - 4 + 4 + 4 + 8
     - caching-tile table index, req_tag and req_gen (the MSHR or write-back line and its generation, which
       DATA and PUT_ACK echo), and incarnation of a GETS, GETM or PUTM
   * - generation
     - 4
     - advanced at each allocation; probes and DATA carry it with the entry number
   * - way
     - 1 + 3
     - the directory way the entry holds
   * - found
     - 2 + 16
     - state and holder field of the line's entry at the start
   * - victim line
     - 1 + 33
     - the line whose way the entry took
   * - next on line, next on victim
     - 2 x (1 + 5)
     - the two chain links
   * - line tail, victim tail
     - 2
     - the entry is the youngest on its line, on its victim line
   * - probe mask
     - 16
     - caching-tile entries whose PROBE_ACK is still due
   * - probe flags
     - 3
     - PROBE_SHARE or PROBE_INV, probes for the victim line, the owner kept a shared copy
   * - progress flags
     - 7
     - DRAM read due and done, DRAM write due and done, DATA or PUT_ACK sent, UNBLOCK seen, reply sent
   * - error flags
     - 2
     - poisoned DRAM read, failed DRAM write
   * - probe timer, unblock timer
     - 2 x 32
     - cycles since the probes left and since DATA left, compared with ``PROBE_TIMEOUT`` and
       ``UNBLOCK_TIMEOUT``
   * - packet
     - 5 + 6 + 7
     - READ and WRITE: the packet's first entry, and the offset and length within the line
   * - WRITE words
     - 8 + 8
     - words of the line that the packet's written bytes cover whole, and words its bytes cover in part

An eviction probes the victim line while DATA for the new line is on its way, so the two waits overlap and
each has its own timer. A GETS, GETM or PUTM entry asks for its end op once every probe is answered or timed
out, its DRAM accesses are answered and its reply has left, and after a DATA that is not a failure, once
UNBLOCK has arrived or timed out. A coherent READ or WRITE keeps its header fields once, in the entry of its
first line. Each of its entries asks for its end op once its line's data is in and its DRAM write, if any, is
answered, and so leaves its chain, but stays allocated until the packet's reply has left, or for a WRITE that
owes no reply until its write response. The packet's lookups enter the pipeline in the order its entries were
allocated, as every lookup does, so two packets that share lines meet in the same order on each of them.

A WRITE's covered words start as those that its byte range spans whole. The input reports with the data
completion which rows of the packet its data flits wrote, and each entry then drops the words of the other
rows, because a poisoned flit or one after an early or late tail leaves the dirty answer's bytes in its row.
A bad word of the dirty answer that is not covered goes to DRAM with its strobes off, and one covered in part
also makes the ACK a failure.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 20 26 27 27

   * - RAM
     - Shape
     - Full size
     - Layout size
   * - directory
     - sets by eight ways and seven pseudo-LRU bits
     - 4,096 rows by 375 bits, 1.5 Mbit: 32 deep by 6 wide of fakeregfile 128x64, 192 macros
     - 1,024 rows by 391 bits: 8 deep by 7 wide of fakeregfile 128x64, 56 macros
   * - entry data
     - two rows of 256 bits per entry
     - 64 rows by 256 bits: four fakeregfile 64x64 side by side
     - as full size
   * - byte masks
     - 64 bits per entry
     - flops
     - flops
   * - READ slot data
     - eight rows of 256 bits per slot
     - 192 rows by 256 bits: 3 deep by 4 wide of fakeregfile 64x64, 12 macros
     - as full size
   * - WRITE slot data
     - eight rows of 256 bits per slot
     - 192 rows by 256 bits: 3 deep by 4 wide of fakeregfile 64x64, 12 macros
     - as full size
   * - WRITE slot rows written
     - one bit per row, cleared when the slot is taken, so a row that the packet left out is written
       with no strobes
     - flops
     - flops

The RAMs sit behind ``scn_ram_1r1w_mask``, the two-port wrapper with a bit write mask. The directory needs a
read and a write in every cycle, which none of the one-port fakeram7 macros (the 2048x39 included) can give,
and its end ops need the register files' bit mask, so it uses the wrapper's 128-deep tile. Its 192 macros
cover about 0.054 mm² (8.36 by 33.6 µm each). The row RAMs use the 64-deep tile, and the mask writes the
strobed bytes of a row. They are written by DRAM read beats and by data flits from the network, and read by
the reply output and the AXI write channel. The READ and WRITE slots have a RAM each, because each pool
needs close to one write and one read of a row in every cycle when its direction runs at full rate.

After reset the pipeline walks the sets, one per cycle, writing every way INVALID, and grants no op until
the walk is over.

Budgets
-------

The home takes one request header per cycle while entries are free, one entry for each line of the
request, and the pipeline runs one op per cycle without a stall. A transaction takes a lookup and an end,
and one that was linked or waited for a way also takes a start, so the pipeline ends at most one
transaction every two cycles. One class of the link carries a line in no fewer than 2.25 flits (a 256-byte
packet is nine flits for four lines), so the pipeline keeps up with lines streaming at full rate in one
direction. With lines in both directions at once (PUTM in and DATA out), it limits the two together to one
line every two cycles.

The entries limit a coherent DRAM stream through one home. A coherent READ holds an entry per line from its
header to its RDATA, about one memory latency plus the home's own stages, so 32 entries keep at most 2 KiB in
flight: about 12 B/cycle against a 150-cycle memory, where the spm build's 64 KiB stream through the
testbench's memory tile model reaches 23.3 B/cycle today (spm top ``SpmDramToScratchpad64KiB``, ``make
test``). The 12 B/cycle is arithmetic, not a measurement. Homes interleave on 4 KiB pages, so a stream
spreads over the homes only page by page. The home's 5-bit ``home_tag`` caps the entries at 32 (coherence
specification, Freedom from deadlock), which is why non-coherent READs and WRITEs bypass the entries.

A packet slot holds 256 bytes from the header to the reply, so a pool of 24 keeps 6 KiB in flight, and a
direction at 28 B/cycle needs a slot to live no longer than 219 cycles. A READ slot lives for the memory
latency, its burst of eight beats and its nine-flit RDATA, and a WRITE slot for its nine flits in, its burst
and the memory latency. Against a 150-cycle memory either leaves about 50 cycles for the home's own stages.
A 256-byte packet is nine flits, so the rate also needs packets back to back in and out of the home. The
targets are set at the memory tile's bench, with 256-byte packets offered at full rate and an AXI memory
that answers after 150 cycles:

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Traffic
     - Target
     - Measured (B/cycle)
   * - non-coherent READs alone, DRAM to the link
     - at least 28 B/cycle
     - 28.44, and 27.62 over the whole run (``BypassReadRate``)
   * - non-coherent WRITEs alone, link to DRAM
     - at least 28 B/cycle
     - 28.44 (``BypassWriteRate``)
   * - non-coherent READs and WRITEs at once
     - reported against the link's bound of 25.6 B/cycle each way
     - READ 22.02, WRITE 23.55 (``BypassBothWays``)
   * - coherent READs, and coherent WRITEs, with no holder
     - reported, limited by the entries
     - READ 10.70, WRITE 12.02 (``CoherentStreams``)
   * - coherent and non-coherent traffic mixed
     - reported
     - 16.77 of READ data, both kinds together (``BypassMixed``)

The figures were measured at the memory tile's bench under ``make test``. Each is taken over the middle
three quarters of its stream, where the stream neither fills nor drains, except the whole-run figure of
READs alone.


Synthesis and layout
====================

Both builds are synthesized at full size and timed whole (``make synth``, which prints the cells and the
worst slack of each unit of each build), with every unit kept as a block of its own so that ABC maps one
unit at a time. Flattened, the tile reaches ABC as a single network of about 475,000 gates, and that run had
not finished after half an hour.

``make pnr`` lays the units out one at a time at 128 KiB through the OpenROAD flow on ASAP7, all from
``syn/config.mk`` and ``syn/constraint.sdc``, because a whole tile at that size is far past what one run
takes. A unit with interfaces, unpacked array ports or parameters other than the tile's runs behind a top in
``syn/wrappers`` that brings them out as flat ports, and any other unit runs as its own module. RAM wrappers
are laid out with their macros. Each run has a flow folder of its own under ``build/syn``, named after the
unit and the build, and ``syn/pnr_summary.py`` prints one line per run from the flow's reports. A unit
that does not depend on the build runs once, in the cache build, and a module instantiated several times
with the same parameters is laid out once.

A unit past 40,000 cells is laid out as its submodules, or at a smaller parameter where it has one. A parent
laid out as its submodules must keep no logic of its own, or that logic would be in no layout run. The
crossbar, the event unit, the miss unit, the network input and the network output are split that way:

- The crossbar's push decode, request ready and merged FIFO pops are in ``scn_xbar_steer``, which also
  combines the banks' ready into the tile's ``init_done``. The queues of the requesters other than the core
  are ``scn_xbar_queue`` without replay, a parameter set of their own, and get a run of their own.
- The event unit's two eight-way arbiters, the busy answers to the tag pipes, the transfer-slot count and
  the command merge are in ``scn_event_claims``.
- The miss unit's bank op arbiter and answer routing are in ``scn_miss_ops``, its address arbiters, write
  data order and error reports in ``scn_miss_memory``, and its waiting loads and answer arbiter in
  ``scn_miss_answers``.
- The network input's region lookup, two-entry bank port and reply output are in ``scn_ni_in_arbiter``,
  and its error arbiter ``scn_ni_in_err`` has a run of its own.
- The network output's region lookup, bank port, flit output, error arbitration and the reset gating of its
  command and remote ports are in ``scn_ni_out_arbiter``. Its DRAM read path (``scn_ni_out_dma_read``,
  62,907 cells whole) only connects its read bursts (``scn_ni_out_dma_burst``: the job queues, the stream
  buffer, the packet cutter and the slot release), its direct path and its packetizer.

These five units, the tile body and both tops are then pure wiring. Two
synthesis-only runs, ``cache_top-cache`` and ``spm_top-spm``, take each top down to the laid-out units,
which are made black boxes after elaboration (``syn/blackbox.tcl``), and must map to nothing but those black
boxes and the two constant drivers (one TIEHI, one TIELO) of tied inputs. The flow's own
``SYNTH_BLACKBOXES`` is not used, because slang refuses it on instances with interface ports. In this
version both runs map to no other cell. ``make pnr`` fails when a module of either build's file list is in no run, when a
run has not passed, when a run's report is missing, does not parse or is older than the run's synthesis,
when a run was synthesized with other constraints than ``syn/constraint.sdc``, or when a wiring run has a
cell of its own. A module counts as
in a run when the flow's elaborated design of that run (``1_1_yosys_canonicalize.rtlil``) holds it, black
boxes left out.

Some modules differ between instances only by a constant, and one instance is laid out for all. The eight
miss slices, tag pipes and data banks differ by their bank number, which only enters the addresses and op
tags they build, and the four return arbiters differ by the requester whose rows they take. The layout runs use bank
0 and the core requester.

The cells below are counted after the flow's synthesis of this version at 128 KiB (``make pnr
PNR_STEP=synth``), in the cache build and then the spm build where they differ. The bank's count includes its
13 macros. The whole units were counted in an earlier synthesis: the crossbar had 122,565 cells
(``scn_xbar_pnr``), the event unit 41,175, the miss unit 144,282 and the core port 44,476 with its 16 reorder
slots.

.. list-table::
   :header-rows: 1
   :widths: 24 24 14 38

   * - Run
     - Size
     - Cells
     - Modules laid out in it
   * - ``xbar_steer-cache``, ``xbar_steer-spm``
     - as shipped, four and three requesters
     - 116; 90
     - ``scn_xbar_steer``
   * - ``xbar_queue-cache``
     - as shipped, the core requester's queue, with replay
     - 3,265
     - ``scn_xbar_queue``
   * - ``xbar_queue_plain-cache``
     - as shipped, the other requesters' queue, without replay
     - 3,250
     - ``scn_xbar_queue``
   * - ``xbar_arbiter-cache``, ``xbar_arbiter-spm``
     - one bank's arbiter, four and three requesters
     - 1,221; 706
     - ``scn_xbar_bank_arbiter``
   * - ``xbar_return-cache``
     - the core requester's return arbiter
     - 2,529
     - ``scn_xbar_return``
   * - ``bank-cache``, ``bank-spm``
     - one bank (bank 0) with its 13 macros
     - 39,440; 36,756
     - ``scn_tag_pipe``, ``scn_data_bank``, ``scn_tag_decode``, ``scn_queue_rule``, ``scn_miss_replace``,
       ``scn_row_encode``, ``scn_row_decode``, ``scn_bank_fifo``, ``scn_scrubber``, ``scn_secded_encode``,
       ``scn_secded_decode``, ``scn_ram_1p``
   * - ``counter_slots-cache``
     - as shipped
     - 27,569
     - ``scn_counter_slots``
   * - ``queue_follow-cache``
     - as shipped
     - 10,973
     - ``scn_queue_follow``
   * - ``event_claims-cache``
     - as shipped
     - 2,319
     - ``scn_event_claims``, ``scn_event_arbiter``
   * - ``art-cache``
     - whole, with its two 64x64 register files
     - 35,293
     - ``scn_art``, ``scn_ram_1r1w``
   * - ``csr-cache``, ``csr-spm``
     - whole
     - 22,799; 22,576
     - ``scn_csr``, ``scn_err_log``, ``scn_scrub_regs``
   * - ``reconfig-cache``
     - whole
     - 4,960
     - ``scn_reconfig``, ``scn_reconfig_walk``
   * - ``core_port-cache``, ``core_port-spm``
     - 8 reorder slots instead of 16
     - 28,132; 28,656
     - ``scn_core_port``, ``scn_core_burst``, ``scn_core_decode``, ``scn_core_rob``, ``scn_core_write``,
       ``scn_epoch_count``
   * - ``noc_if-cache``
     - whole
     - 27,762
     - ``scn_noc_if``, ``scn_noc_fifo``, ``scn_noc_in_buffer``, ``scn_noc_in_merge``,
       ``scn_noc_out_arbiter``
   * - network input: ``ni_in_request-cache``, ``ni_in_reply-cache``, ``ni_in_follow-cache``,
       ``ni_in_err-cache``, ``ni_in_arbiter-cache``
     - as shipped
     - 35,409; 9,779; 1,992; 1,404; 5,301
     - ``scn_ni_in_request``, ``scn_ni_in_align``, ``scn_ni_in_decode``, ``scn_ni_in_tracker``;
       ``scn_ni_in_reply``, ``scn_ni_in_adds``; ``scn_ni_in_follow``; ``scn_ni_in_err``;
       ``scn_ni_in_arbiter``
   * - network output: ``ni_out_table-cache``, ``ni_out_table-spm``, ``ni_out_source-cache``,
       ``ni_out_packetizer-cache``, ``ni_out_notifier-cache``, ``ni_out_core-cache``,
       ``ni_out_dma_write-cache``, ``ni_out_dma_direct-cache``, ``ni_out_dma_burst-cache``,
       ``ni_out_arbiter-cache``, ``ni_out_arbiter-spm``
     - as shipped
     - 22,887; 22,696; 12,572; 8,554; 2,766; 5,769; 9,509; 35,628; 22,006; 4,882; 4,874
     - ``scn_ni_out_table``, ``scn_ni_out_permit``; ``scn_ni_out_source``; ``scn_ni_out_packetizer``;
       ``scn_ni_out_notifier``; ``scn_ni_out_core``; ``scn_ni_out_dma_write``, ``scn_ni_out_counter_add``,
       ``scn_ni_out_tag_fifo``; ``scn_ni_out_dma_direct``; ``scn_ni_out_dma_burst``; ``scn_ni_out_arbiter``
   * - ``mem_isolator-cache``
     - whole, with its two address slices and write slice
     - 3,329
     - ``scn_mem_isolator``, ``scn_mem_slice``
   * - ``miss_slice-cache``
     - one slice (bank 0)
     - 13,048
     - ``scn_miss_slice``
   * - ``miss_ops-cache``
     - as shipped
     - 5,744
     - ``scn_miss_ops``, ``scn_miss_arbiter``
   * - ``miss_memory-cache``
     - as shipped
     - 17,539
     - ``scn_miss_memory``
   * - ``miss_answers-cache``
     - as shipped
     - 17,862
     - ``scn_miss_answers``
   * - ``miss_axi-cache``
     - as shipped
     - 2,200
     - ``scn_miss_axi``, ``scn_miss_address``
   * - ``miss_maint-cache``
     - as shipped
     - 484
     - ``scn_miss_maint``
   * - ``cache_top-cache``, synthesis only
     - the units above as black boxes
     - 0 of its own
     - ``scn_cache_top``, ``scn_tile``, ``scn_bank_xbar``, ``scn_event``, ``scn_miss``, ``scn_ni_in``,
       ``scn_ni_out``, ``scn_ni_out_dma_read``
   * - ``spm_top-spm``, synthesis only
     - the units above as black boxes
     - 0 of its own
     - ``scn_spm_top``, ``scn_tile``, ``scn_bank_xbar``, ``scn_event``, ``scn_ni_in``, ``scn_ni_out``

Every run takes the 50 ps clock uncertainty off each path it times, so the two runs on an interface charge
it twice. The budgets therefore follow one rule: the output share of a driver and the input share of each
of its loads sum to at least one cycle less one uncertainty. A flop-to-flop path across any chain of runs
then has exactly one cycle less one uncertainty, as it would have in one run. By default a data port has a
maximum delay of half of that outside its run, 1,364 ps, and a minimum of 20 ps, in and out. The delays
count from the clock at one of the unit's own flops (``-reference_pin``), not from ``clk_i``. A unit laid
out alone has a clock tree of its own, and its neighbours in the tile launch and capture at about the same
insertion delay. Counted from ``clk_i``, every input that reaches a flop would need the whole tree delay in
hold buffers, which overran the resizer's buffer limit on the crossbar queue.

Many paths pass through several runs in one cycle, and their ports take explicit shares from a table in
the constraints, by run top, direction and port. These are the region lookups (a requester's lookup
request and address, its lookup arbiter, the region table's compare and the result back at the
requester), the lookup and bank-op grants of NI-in and NI-out, NI-out's flits from the packetizers through
its shared ports to the network interface and the ready signals back, the crossbar's push, candidate,
grant and pop paths between the steering, the queues, the bank arbiters, the tag pipes and the return
arbiters, the tag pipe's claims to the event unit and the miss unit, and the miss unit's maintenance
answers to the registers. ``make budgets`` (outside CI) writes the table: it synthesizes every run, lists
each run's port-to-port, flop-to-port and port-to-flop delays at the slow corner before placement
(``syn/port_paths.tcl``), reads the tile's wiring between runs from Yosys with the laid-out units as black
boxes, and solves the shares (``syn/budgets.py``), then times every run under the new table before
placement. Each run's delays count with the uncertainty and with 25 ps for each port the path crosses,
because the flow buffers every port after synthesis (19 to 28 ps each on the crossbar's steering). The
solver raises one margin over those delays until some ports have no room left, fixes those, and repeats,
so the slack before placement is spread as evenly as the paths allow; a port on no such path keeps the
default. A tile port on such a path leaves at
least 30% of the cycle to the tile's surroundings, so ``rst_ni`` must reach the units by 30% of the cycle,
and the tops in ``make synth`` take the same budgets at the tile's ports. No run holds the wires between
units or the distribution of ``rst_ni`` from the tile's port to the units, so the sums hold for the units'
own logic alone.

Two timing exceptions apply, each with its reason beside it. The constraints make ``tile_id_i`` a false
path, because it is a strap held constant while the tile runs. The timing step of ``make synth`` before
placement also makes ``rst_ni`` a false path, because its fan-out is not buffered until placement.

Most units are placed at 35% utilization. The crossbar's arbiters, the network input's follow-on engine and
the miss unit's AXI master and maintenance walker have more ports than such a die has pin slots on its edge,
so they are placed at 5%, and the miss slice at 15%. The event unit's claims and the miss unit's bank ops are
set to 3% and the memory-port isolator to 15%. These were estimated from their port counts against the bank
arbiter's die, and so was the network input's at 5%.

The network output's notifier and shared ports take pins on M6 and M7 as well as on M4 and M5, two tracks
apart, which gives about 70 slots per micron of die side. With pins on M4 and M5 alone their dies were 83 and
128 um a side, and the notifier's lookup request and the shared ports' flit path missed setup on the wires
between ports on opposite edges. The notifier is placed at 20%, where its 1,118 ports take 38% of the 2,960
slots of a 42 um die. The shared ports are placed at 10%, where their 3,883 ports take 77% of the 5,040 slots
of a 71 um die. Their flit path runs from a source's flit through the grant decode, a buffer tree for the
select of about 260 multiplexer bits and the multiplexer to the output flit, and with port buffers it still
missed by 41 ps, about the 48 ps of its two port buffers. Their ports are therefore left unbuffered, and
setup is repaired to a margin of 30 ps, because the global route's parasitics took up to 30 ps off the slack
reached after clock tree synthesis. Unbuffered, each input port drives its first gates directly, and that load
is timed in neither the shared ports' run nor the run that drives the port.

The miss unit's memory side and answers, with 11,128 and 8,701 ports, would need dies
of 303 and 249 um a side with pins on M4 and M5 alone, and the detailed router's memory grows with the die's
area. They take pins on M6 and M7 as well. The answers keep the usual spacing of two tracks and are placed
at 8% on a die of 153 um. The memory side's pins go on every track, and it is placed at 15%, because on
the 97 um die of 20% its detailed router did not clear two shorts. The crossbar's return arbiter,
with 2,468 ports for about 2,500 cells, has one path that takes its whole share: from a bank row through the
round-robin pick and the row mux of every bit to its output, 531 ps under the budgets, of which 466 ps before
placement. Its select nets reach all 272 bits of the row, so the die's size decides the rest. Placed at 10%
and 12%, on dies of 56 and 51 um, the path missed setup by 48 and 54 ps at the slow corner. It is placed at
30%, on a die of 33 um whose edge holds its pins only with a pin on every track of M4 to M7. A hook before
pin placement (``syn/return_pins.tcl``) puts bit k of every bank row beside bit k of the output, so each
bit's mux sits at its own pins, and the arbiter's own pins in the middle third of one edge. It also gives
the clock pin a micron of the edge to itself, because with neighbours on the next tracks its wire kept two
spacing violations on M6. The ports stay unbuffered, because a buffer at each end of the path would take
50 ps of it. Hold is repaired to a margin of 10 ps, because the
crossbar queue, repaired to zero, ended 1.2 ps short at the fast corner once the routed parasitics were
extracted. The crossbar queue writes its entries straight from its ports, so about 730 of its flops need hold
buffers, about 1,600 in all (``make pnr``). That is more than the resizer's default limit of a fifth of the
instances, so the repair after clock tree synthesis runs from a hook (``syn/cts_repair.tcl``) with the
resizer's highest limit, as many buffers as instances. Other units with wide data ports pass the default
too (the network output's source buffer, and the network input's error arbiter, which took 919 buffers for
about 1,800 instances and fell short at a limit of half), so the hook applies to every unit.


Protocol models
===============

Two Murphi models, run with rumur outside CI by ``make model``, check what the RTL depends on most. The
message model covers the two classes between three tiles with a queue on one of them, parked reads, bounded
request buffers, a tile reset and the incarnation table, and checks notifications against zero crossings,
queue deliveries and freedom from deadlock. The pipeline model runs one bank cycle by cycle with the tag
bypass, data forwarding, slot rule and nack rule against a sequential reference. The protocol models note
gives their sizes, results, what they leave out and the rules they decided, and lists each counterexample
with the directed test it calls for.
