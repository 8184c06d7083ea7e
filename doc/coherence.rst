==================================
Stralsund-CNI directory coherence
==================================

Tiles of the cache build can cache one part of DRAM together and keep it coherent in hardware. A region of
the kind COHERENT marks that DRAM. Every coherent line has a home, one of the memory tiles, whose home agent
keeps a directory of the tiles that hold the line. A tile that misses on a coherent line asks the home over
the network, and the home probes the holders before it grants the line or serves a DMA access to it. The
other region kinds behave exactly as the interface specification says.

This is the specification of later work. None of it is in the shipped RTL.

We write it as a companion of the interface specification, whose sections we cite by title and do not
repeat. The memory tile's top, ports, register map and reset sequence are in the memory tile interface. A
reference model and the tests are written from these three documents. Where the text says the order is
free, a model must accept every order listed.


Protocol
========

The tiles keep MESI states. The home keeps, per line, the state I, S with a set of sharers, or O with one
owner, and it does not tell an EXCLUSIVE owner from a MODIFIED one. The home is blocking. It runs one
transaction per line at a time, from taking the request to the end of everything the request causes,
including the requester's UNBLOCK after it has installed the line. Every transfer of line data passes
through the home, so a line owned by another tile takes four hops. SHARED and EXCLUSIVE lines are dropped
silently, and MODIFIED lines are written back with PUTM. There is no owned state at the tiles: dirty data
that a probe returns goes to DRAM or to the new owner.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Term
     - Meaning
   * - home
     - the memory tile that a line's address maps to (see Home of an address)
   * - caching tile
     - a cache-build tile named in one of the 16 entries of a home's caching-tile table
       (``CACHING_TILE(i)``). Only these tiles may hold coherent lines of that home
   * - holder
     - a tile that the directory lists for a line: a sharer of an S entry or the owner of an O entry. A
       holder may have dropped its copy silently
   * - transaction
     - the home's work for one request on one line, held in a transaction entry
   * - busy line
     - a line that a transaction entry names as its line or as its victim line (see Transactions)
   * - non-coherent packet
     - a READ or WRITE with the noncoherent header bit set, which the home serves from a packet slot
       without the directory (see Non-coherent packets). With the bit clear the packet is a coherent READ
       or WRITE


Coherent regions and homes
==========================

The COHERENT kind
-----------------

Kind 3 of a region table entry, reserved in the interface specification, is COHERENT. The ``KIND`` field of
``ART_CONTROL`` keeps its bits and reads 3 for such an entry.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Rule
   * - address space
     - DRAM space only. A COHERENT entry that wins a tile-window address makes the access fault, as a
       cacheable entry does
   * - permissions
     - local and remote permissions, owner and lookup as for a cacheable entry; a transfer's DRAM address
       passes the transfer checks with a COHERENT entry as with a cacheable one
   * - cache build, core beats
     - cacheable: a hit is served in the bank, a miss sends GETS or GETM to the line's home (see Line states
       at the tile). The memory port is never used for a COHERENT address
   * - cache build, transfers
     - a transfer whose DRAM range lies in a COHERENT region is carried as in the spm build, by READ and
       WRITE packets to the home, with the spm build's checks and acknowledgment rules (see DRAM in the spm
       build in the interface specification)
   * - spm build
     - served as non-cacheable: core beats are remote ops and transfers are READs and WRITEs, all sent to
       the home of their address, where they are coherent with the caching tiles

The region lookup, its size rules and its priority are those of the interface specification, Region table.

Every READ and WRITE that a tile sends for DRAM space carries the noncoherent bit (see Header). The tile
sets it from the region lookup of that packet's own first byte: clear when the winning entry is COHERENT,
set for any other kind. This holds for transfer packets and for the spm build's core remote ops alike. The
range rule of transfers checks only the region of the first byte, and a COHERENT entry nested inside that
region still wins its own addresses, so one transfer can send packets of both kinds. The memory tile has
no region table and serves each packet by its bit.

Software keeps these rules, and the hardware does not check them:

- A DRAM line is reached as COHERENT by every tile that caches it or transfers it. Another kind on any tile
  (cacheable, non-cacheable, or the cache build's memory port) bypasses the directory, and the outcome of
  mixing is not specified.
- Software changes an entry's kind to or from COHERENT only after it has cleaned and invalidated the
  entry's lines on that tile (see Maintenance) and its transfers on them have been acknowledged.
- A COHERENT access that finds its line CLEAN or DIRTY (possible only when the rule above is broken) is
  served by that state as the interface specification says.

Home of an address
------------------

The memory tiles are consecutive tile numbers. Their count is a power of two, 2^n with n from 0 to 3 (one to
eight memory tiles). The home of the DRAM address A is::

    home(A) = (MEMORY_TILE.TILE + A[12 +: n]) mod 128,    n = MEMORY_TILE.COUNT_LOG2

so homes interleave on 4 KiB pages, and with n = 0 the home is ``MEMORY_TILE.TILE`` as in the interface
specification. No packet crosses a 256-byte boundary, so every packet and every line has one home. The same
function serves every packet for DRAM space that a tile sends: the coherent messages of the cache build, its
coherent transfers, and every DRAM packet and core remote op of the spm build. The cache build's non-coherent
DRAM traffic still uses its memory port.

Tile registers
--------------

``MEMORY_TILE`` (offset 0x0d0) gains a field. Its reset value stays 0, so a tile that is not told otherwise
sees one memory tile.

=======  ==========  ======  =================================================
Bits     Field       Access  Meaning
=======  ==========  ======  =================================================
[6:0]    TILE        RW      first memory tile, as before
[7]                          reserved, reads 0
[9:8]    COUNT_LOG2  RW      log2 of the number of memory tiles (0 to 3)
[31:10]                      reserved, reads 0
=======  ==========  ======  =================================================

Every tile and every memory tile of a system holds the same first tile and count (the memory tile in
``HOME_GEOMETRY``). Software changes them only while no DRAM packet is in flight and no tile holds a
coherent line. No other tile register changes. The state field of the control alias word keeps its three
bits, because only locked lines answer there and their state code is below 8.


Line states at the tile
=======================

States
------

The state field of a tag entry widens to four bits. The tag entry's payload grows by one bit, and its
SECDED code stays seven bits. Locked states are codes 4 to 7 (state[3:2] = 01), and compare and replacement
skip them as before.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - State
     - Code
     - Meaning
   * - INVALID, CLEAN, DIRTY, EVICTING
     - 0 to 3
     - as in the interface specification, Line states. EVICTING also covers coherent victims and a
       coherent line whose probe is copying it out
   * - SCRATCHPAD, COMMAND, COUNTER, QUEUE
     - 4 to 7
     - locked states, unchanged
   * - SHARED
     - 8
     - coherent line, clean, other tiles may hold it; loads hit, stores miss
   * - EXCLUSIVE
     - 9
     - coherent line, clean, no other tile holds it; loads and stores hit
   * - MODIFIED
     - 10
     - coherent line, dirty, no other tile holds it
   * - reserved
     - 11 to 15
     - never written. An entry that decodes to one of these codes is treated as an uncorrectable entry

Core beats
----------

A core beat that the region table sends to a COHERENT region meets its line in its bank as follows. The
victim rules and the MSHR rules are those of the interface specification, Memory beats, with the changes
listed after the table.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Line finds
     - Load
     - Store
   * - no way and no MSHR
     - takes a free MSHR and a victim, sends GETS, waits in the MSHR
     - takes a free MSHR and a victim, sends GETM, merges into the line buffer and waits
   * - SHARED
     - hit
     - upgrade: takes a free MSHR with the line's own way as the victim, which becomes EVICTING (the SHARED
       copy is gone from then on), sends GETM, merges and waits
   * - EXCLUSIVE
     - hit
     - hit; the line becomes MODIFIED in T2, as a store makes a CLEAN line DIRTY
   * - MODIFIED
     - hit
     - hit
   * - an open MSHR of its bank holding the line
     - waits in the MSHR
     - merges and waits; retried while a load of the line waits in the MSHR
   * - EVICTING with its tag and no open MSHR
     - retried
     - retried
   * - no way, and the bank's write-back line holding the line until its PUT_ACK
     - takes the MSHR and victim as above; the GETS is sent once the PUT_ACK has arrived
     - as the load, with GETM

A store that waits has merged its bytes, and it answers when its line is installed (see Fills). This
differs from a cacheable store, which answers OKAY as it merges. A coherent store answers only once it has
taken effect in a line that the home knows this tile to own, so every tile and transfer that reads the
line after the answer sees it, as the interface specification's Ordering asks of every store.

With no free MSHR of the bank, or no eligible victim, the beat is retried. A miss sends its GETS or GETM
through NI-out's request output, not the memory port. The victim is chosen as Memory beats says, among the
ways that are INVALID, CLEAN, SHARED or EXCLUSIVE, or DIRTY or MODIFIED while the bank's write-back line is
free, and are not locked, EVICTING or blocked by a reconfiguration. SHARED and EXCLUSIVE victims are dropped
without a message. A MODIFIED victim is copied out into the write-back line and sent as PUTM.

Fills
-----

The home answers every GETS and GETM with one DATA. Its grant decides the state that the fill installs:

======================  =================================================================================
DATA                    Fill
======================  =================================================================================
grant S (GETS only)     SHARED
grant E (GETS only)     EXCLUSIVE
grant M (GETM only)     MODIFIED, with the merged stores
failure                 nothing installed: the fill of row 1 makes the victim way INVALID, loads and stores
                        waiting in the MSHR answer SLVERR and nothing they merged is kept, and the tile
                        logs LOCAL_ACCESS at the line address with the miss unit as source
======================  =================================================================================

Data lands in the MSHR's line buffer under the bytes that no store has written, and the MSHR closes and fills
as an AXI refill does (see Memory beats in the interface specification): two fill ops, row 0 first, and only
the fill of row 1 writes the tag entry. Waiting loads are answered from the buffer, and waiting stores answer
OKAY once the fill of row 1 has passed its T2. The tile sends UNBLOCK at the same point, so a later probe of
the line finds it installed. Every DATA that arrives whole gets exactly one UNBLOCK, stale DATA included (see
Receiving), except a failure DATA. A failure DATA installs nothing and lists nobody, so the home ends its
transaction when it sends it and waits for no UNBLOCK.

A DATA with poisoned words (see Header) installs them as uncorrectable words, except a word whose eight bytes
were all written by merged stores, which is written good. Loads waiting in the MSHR that cover a poisoned word
answer SLVERR, and so do waiting stores that write part of one, their bytes merged, as for a store that meets
an uncorrectable word. Later reads meet the word as any uncorrectable word (SLVERR, ECC_UNCORRECTED with its
RAM location), and the DATA is logged once as LOCAL_ACCESS at the line address.

An MSHR that has sent its Get and has no DATA after ``REMOTE_TIMEOUT`` cycles (never, if the register is 0)
gives up as a failure DATA would, but logs TIMEOUT. A DATA that arrives after that is stale.

Write-backs
-----------

A MODIFIED line leaves the cache by PUTM: as a victim, by clean maintenance, or by a lock of the
reconfiguration walk. Its rows are copied into the bank's write-back line, as for a DIRTY line, and the PUTM
carries them with the word poison flags of the copy-out. The write-back line holds the line until its
PUT_ACK. Meanwhile a miss of that line waits to send its Get, and the probe rules of Probes at the tile
apply.

A PUT_ACK frees the write-back line. A failure PUT_ACK means the data was not written, and the tile logs
LOCAL_ACCESS at the line address. A write-back line that has no PUT_ACK after ``REMOTE_TIMEOUT`` cycles is
freed, its data is lost, and the tile logs TIMEOUT. A PUT_ACK that arrives later is stale. The bound that
``REMOTE_TIMEOUT`` must exceed is a coherence rule here and for Gets, not only a matter of progress (see
Timeouts).

Maintenance
-----------

Clean and invalidate commands act on coherent lines as below, by address and by set and way alike. The
rest of the interface specification's Reconfiguration and maintenance holds, with PUT_ACK in place of the
write response: a command by address is retried while an MSHR of the bank holds the line or the write-back
line holds it without its PUT_ACK, and ``MAINT_STATUS.DONE`` of a write back is set when the PUT_ACK has
arrived (or the write-back line has timed out).

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Line found
     - Clean
     - Invalidate
     - Both
   * - SHARED, EXCLUSIVE
     - nothing
     - INVALID
     - INVALID
   * - MODIFIED
     - PUTM, then INVALID
     - INVALID, data dropped
     - PUTM, then INVALID
   * - EVICTING
     - retried
     - retried
     - retried

A clean of a MODIFIED line ends INVALID rather than clean, because the PUTM takes the tile out of the
directory. When the clean is DONE, every coherent reader sees the stores that answered before the command
started. DRAM holds them unless another tile has taken the line since, in which case that tile's copy holds
them. An invalidate drops the data of a MODIFIED line as it drops that of a DIRTY line, and the directory
still names the tile as owner until a probe finds it not present.

Reconfiguration
---------------

The walk treats coherent lines as the interface specification's Reconfiguration and maintenance treats
cache lines. A lock op drops a SHARED or EXCLUSIVE line and locks it in the same op. A lock op that finds a
MODIFIED line starts its PUTM when the write-back line is free, is refused, and is retried until the line
is INVALID, which it locks. An unlock op leaves SHARED, EXCLUSIVE and MODIFIED lines as they are. The walk
waits until no MSHR targets the way, coherent MSHRs included, so it waits for their DATA or their timeout.


Messages
========

Opcodes and classes
-------------------

The header's opcode field has three bits, of which the interface specification uses 0 to 3. Coherence takes 4,
5 and 6, each with a sub-op in header bits [171:169]. Opcode 7 stays unused and is malformed. Each opcode has
exactly one class, and a packet in another class is malformed.

===========  ======  ======  =======  ============  ====================  ===============================
Message      Opcode  Sub-op  Class    Direction     Data flits            Purpose
===========  ======  ======  =======  ============  ====================  ===============================
GETS         4       0       request  tile to home  none                  read miss
GETM         4       1       request  tile to home  none                  store miss or upgrade
PUTM         4       2       request  tile to home  two                   write-back of a MODIFIED line
PROBE_SHARE  5       0       probe    home to tile  none                  owner keeps S, sends dirty data
PROBE_INV    5       1       probe    home to tile  none                  holder drops, sends dirty data
DATA         6       0       reply    home to tile  two, none on failure  line and grant for a Get
PUT_ACK      6       1       reply    home to tile  none                  end of a PUTM
PROBE_ACK    6       2       reply    tile to home  two when dirty        answer to a probe
UNBLOCK      6       3       reply    tile to home  none                  DATA installed or dropped
===========  ======  ======  =======  ============  ====================  ===============================

Sub-ops 3 to 7 of opcode 4, 2 to 7 of opcode 5 and 4 to 7 of opcode 6 are malformed. WRITE, READ, ACK and
RDATA keep their encodings and send the sub-op as zero.

Header
------

Existing fields keep their positions (see Header in the interface specification). The coherence fields and
the noncoherent bit take pad bits, and the pad shrinks to [255:210].

===========  =========  ==========================================================================================
Field        Bits       Meaning
===========  =========  ==========================================================================================
sub_op       [171:169]  message within its opcode
req_tag      [175:172]  requester's MSHR (GETS, GETM) or write-back line (PUTM), echoed by DATA and PUT_ACK
req_gen      [179:176]  generation of that MSHR or write-back line, advanced at every allocation; echoed
home_tag     [184:180]  home's transaction entry, sent in probes and DATA, echoed by PROBE_ACK and UNBLOCK
home_gen     [188:185]  generation of that entry, advanced at every allocation; echoed
home_inc     [196:189]  the home's ``INCARNATION``, sent in probes and DATA, echoed by PROBE_ACK and UNBLOCK
grant        [198:197]  DATA: 1 S, 2 E, 3 M; 0 in a failure DATA
kept         [199]      PROBE_ACK: 1 when the tile keeps the line SHARED, 0 when it keeps nothing
dirty        [200]      PROBE_ACK: the line's data follows in two data flits
word_poison  [208:201]  DATA, PUTM, dirty PROBE_ACK: bit w set when the 8-byte word w of the line is bad
noncoherent  [209]      READ and WRITE for DRAM space: 1 when the packet bypasses the directory, 0 when the
                        home serves it coherently (see Coherent regions and homes)
pad          [255:210]  zero
===========  =========  ==========================================================================================

The existing fields that coherence uses keep their meaning. The target is the line address: in DRAM space,
bits [5:0] zero. The incarnation field carries the requester's own ``INCARNATION`` in GETS, GETM and PUTM, and
DATA and PUT_ACK echo it, so the tile's stale reply rule applies to them as to any reply. In a PROBE_ACK it
carries the answering tile's own ``INCARNATION``, which the home compares with an owner entry. A message that
carries line data has length 63 (64 bytes) and two data flits, row 0 first, and any other coherence message
has length 0 and is a single flit. The flags error and failure are used by DATA and PUT_ACK only.

Only the home reads the noncoherent bit. It is zero in every other packet and in READs and WRITEs for tile
windows, and a tile ignores it. A sender that leaves it zero is served coherently, as before the bit
existed.

=======================  =========================================================================================
Message                  Fields used besides dest_tile, source_tile, opcode, sub_op and target
=======================  =========================================================================================
GETS, GETM               incarnation, req_tag, req_gen
PUTM                     length, incarnation, req_tag, req_gen, word_poison
PROBE_SHARE, PROBE_INV   home_tag, home_gen, home_inc
DATA                     length, incarnation, req_tag, req_gen, home_tag, home_gen, home_inc, grant,
                         word_poison, flags.error, flags.failure
PUT_ACK                  incarnation, req_tag, req_gen, flags.error, flags.failure
PROBE_ACK                length, incarnation, home_tag, home_gen, home_inc, kept, dirty, word_poison
UNBLOCK                  home_tag, home_gen, home_inc (all three copied from the DATA)
=======================  =========================================================================================

The word poison mask carries the uncorrectable words of a line at word grain. The flit's poison bit keeps the
network's meaning (a packet cut by a reset, see Receiving) and is never set by a sender of a coherence
message.

Link
----

The link carries a third class, probe (2), beside request (0) and reply (1), in both builds and at the
memory tile. The class signals widen and the credit signals gain a bit:

==========================================  =====  ============================================================
Signal                                      Width  Use
==========================================  =====  ============================================================
``noc_out_class``, ``noc_in_class``         2      0 request, 1 reply, 2 probe; 3 is never sent
``noc_out_credit``, ``noc_in_credit``       3      one credit of class c when bit c is high for a cycle
==========================================  =====  ============================================================

Each class has its own credits and its own input buffer of eight flits, and a full buffer of one class
never blocks the others. After its initialisation walk a tile returns eight credits per class, one per
cycle, as the interface specification's Link and credits says for two classes. A flit of class 3 has no
credit to be sent against, and a receiver that sees one drops it and logs MALFORMED.

A probe is one flit. Only a home sends probes, a home never sends a packet to itself, and a tile never sends
a probe, so the own-tile loopback never carries the probe class. The spm build has the probe class at its
link and drains every probe as malformed, logs it and never answers it. Homes do not probe spm tiles,
because they are never holders.

Receiving
---------

The header checks of the interface specification, Receiving errors, apply to every coherence message, with
these additions. A malformed packet is drained to its tail, dropped, logged MALFORMED and answered by
nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Receiver
     - Malformed
   * - any
     - opcode 7; a sub-op not listed; a coherence opcode in another class; a target that is not a line
       address in DRAM space; a length or data flit count other than the message's
   * - cache tile
     - GETS, GETM, PUTM, PROBE_ACK or UNBLOCK; a DATA with grant 0 and no flags.failure; a DATA that matches
       a waiting MSHR (below) with a grant that does not fit its request (S or E for a GETM, M for a GETS)
   * - spm tile
     - every coherence message
   * - home
     - PROBE_SHARE, PROBE_INV, DATA or PUT_ACK

A coherence message with a poisoned flit is dropped whole, answers nothing and is logged POISON. The network
poisons a flit only to close a packet cut by its sender's reset, so the message's transaction ends by the
timeouts (see Timeouts).

Stale messages are dropped, touch nothing and are logged STALE_REPLY by their receiver:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Message
     - Stale when
   * - DATA
     - its incarnation is not the tile's ``INCARNATION``, or req_tag names no MSHR that waits for a DATA of
       that line with that generation. The stale check comes before the grant check. The tile still sends
       the UNBLOCK unless the DATA is a failure, so the home need not wait for ``UNBLOCK_TIMEOUT``
   * - PUT_ACK
     - its incarnation is not the tile's, or req_tag names no write-back line that waits for a PUT_ACK of
       that line with that generation
   * - PROBE_ACK
     - home_inc is not the home's ``INCARNATION``, or home_tag names no entry with that generation that waits
       for a PROBE_ACK of that line from the source tile
   * - UNBLOCK
     - home_inc is not the home's, or home_tag names no entry with that generation that waits for an UNBLOCK
       of that line from the source tile

Generations have four bits, so a stale message with a matching tag is caught by its generation only while
its entry has been allocated fewer than 16 times since. While the timeouts keep their bounds, a message
becomes stale only across a reset, which the incarnation catches, and the generation is a second check.

Freedom from deadlock
---------------------

The classes depend on each other in one order, request, then probe, then reply, with no cycle:

- Replies always sink. DATA lands in the line buffer that its MSHR reserved, PUT_ACK frees a write-back
  line, and PROBE_ACK and UNBLOCK land in the home's transaction entry that waits for them, whose line buffer
  takes dirty data. The home takes one reply flit per cycle.
- A probe at a tile waits only for a probe slot, the miss unit's bank port, the banks and reply-class
  output. It never waits for an MSHR, a write-back line or request-class output, and its dirty data is
  staged in its slot's own buffer.
- A coherent request at the home waits only for free transaction entries, and a non-coherent packet only
  for a free slot of its pool. A transaction finishes on DRAM responses, PROBE_ACKs, UNBLOCK and timeouts,
  and a slot on the end of the transactions on its lines, a DRAM response and its reply. Neither ever
  waits for a request-class packet.
- The home takes a request off its input whenever it has the entries or the slot that the request needs,
  also when the line is busy, so one busy line never holds requests to other lines. The one exception is
  a set whose lines are all busy while a transaction waits for a way there (see Directory eviction).
- A transaction that waits for a directory way waits for a line of its set to stop being busy, and no
  request joins those lines' chains meanwhile. A coherent READ or WRITE, however, can hold a line until
  another of its lines is done (lines that share one DRAM burst end together), and one of those lines can
  wait behind a Get that waits for a way in the neighbouring set. A cycle of such waits needs the eight
  lines of each of two sets held by packets that each wait behind a waiting Get of their own: 16 two-line
  packets and 16 Gets, 48 entries. A home therefore has at most 32 entries, which the 5-bit home_tag also
  requires, and no such cycle can form.


Home agent
==========

Transactions
------------

The home has 32 transaction entries (a parameter of at most 32, see Freedom from deadlock). A
GETS, GETM or PUTM takes one entry, and a coherent READ or WRITE takes one entry per line it touches (one to
four, as no packet crosses a 256-byte boundary). The home takes a request header off its input only when that
many entries are free, and the request's data flits then land in its entries' line buffers. Each entry
records a line and, for a directory eviction, a victim line, with one chain link for each. Non-coherent
packets take no entry (see Non-coherent packets).

A line is busy while any entry names it as its line or as its victim line. A request whose line is busy is
chained behind the youngest entry on that line and starts when that entry has ended. The home looks the lines
of new entries up in the order it allocated the entries, so any two transactions meet in the same order on
every line they share. Requests to one line therefore run one at a time, in the order the home took them off
its input, and each one is decided against the directory as the one before it left it.

A transaction ends when all of these are done: its probes are answered or timed out, its DRAM reads have
returned, its DRAM writes have their responses, its reply has been sent, and, when the reply is a DATA that is
not a failure, its UNBLOCK has arrived or ``UNBLOCK_TIMEOUT`` has passed. An entry of a READ or WRITE ends once
its line's data is in and its DRAM write, if any, has its response, and stays allocated until the packet's
reply has left. Lines that share one DRAM burst get their response together, so a packet can hold one of its
lines until another is done. A WRITE owes no reply when flags.core is clear and its ack address is 0
(interface specification, Opcodes and classes). Such a WRITE sends nothing, not even a failure ACK, and its
entries are freed as soon as they have ended, which for a WRITE that reaches DRAM is at its write response.

A request is handled in this order, and the first step that applies decides it and its one log entry:

1. A request for a line that another home serves gets a failure reply.
2. A GETS or GETM from a tile that is not in the caching-tile table gets a failure DATA.
3. In recovery mode the request is answered as Recovery mode says.
4. A PUTM from a tile that is not in the caching-tile table gets a failure PUT_ACK.
5. Otherwise the tables of Decisions apply when the request starts. A GETS or GETM that finds no entry in
   a full set first runs a directory eviction.

The failure answers of steps 1 to 4 touch neither the directory nor DRAM, so whether they wait in their
line's chain first is free. A PUTM in recovery mode writes DRAM and chains as any request. Of these steps
only step 1 applies to a non-coherent packet.

Directory
---------

The directory is sparse and inclusive. Its sizes and set function are in the memory tile interface,
Sizes and parameters. An entry holds a tag, a 2-bit state (I, S or O) and a 16-bit holder field under
SECDED. An S entry's holder field is a sharer vector with one bit per caching-tile table entry. An O
entry's holds the owner's table index in [3:0] and the incarnation of the GETS or GETM that made it the
owner in [11:4], and [15:12] are zero. A way in state I is free, so a line with an I entry and a line with
no entry are treated alike below as "no entry". A home serves only lines homed at it (see Home of an
address and ``HOME_GEOMETRY``).

A request's tile is looked up in the caching-tile table by its source tile number, and GETS, GETM and
PUTM from a tile not in the table are refused (see Errors). A valid table entry changes only in recovery
mode (see the memory tile interface, Caching-tile table), so an index in the directory always names the
tile it named when it was written.

Decisions
---------

A transaction is decided when it starts, against the line's entry. "req" is the requesting tile, and O(req)
means an owner entry of req with the Get's own incarnation. An owner entry of req with another incarnation
counts as O(other): the home probes the owner, which is req itself, before it grants. Either the Get or the
entry is then from before a reset of the tile, and when the Get is the older one, it reached the home after a
newer Get of the tile, which may hold a newer copy than the Get asks for. Where the action probes, the probes
go out at once, the home waits for every PROBE_ACK (or its timeout), and the data source and new entry follow
from the answers. A GETS is granted E when it finds no entry or O(req), and S otherwise. A GETM is always
answered with the whole line, also when the requester was a sharer, so an upgrade needs no case of its own.

.. list-table::
   :header-rows: 1
   :widths: 9 15 30 20 8 18

   * - Request
     - Entry
     - Probes and action
     - Data in DATA
     - Grant
     - New entry
   * - GETS
     - no entry
     - takes a way (see Directory eviction)
     - DRAM
     - E
     - O(req)
   * - GETS
     - S
     - none (a req already listed dropped its copy)
     - DRAM
     - S
     - S + req
   * - GETS
     - O(req)
     - none (req dropped its E copy)
     - DRAM
     - E
     - O(req)
   * - GETS
     - O(other)
     - PROBE_SHARE to the owner
     - dirty answer: its data, also written to DRAM; else DRAM
     - S
     - S{req}, plus the owner if it kept S
   * - GETM
     - no entry
     - takes a way (see Directory eviction)
     - DRAM
     - M
     - O(req)
   * - GETM
     - S
     - PROBE_INV to every sharer but req
     - DRAM
     - M
     - O(req)
   * - GETM
     - O(req)
     - none (req dropped its E copy)
     - DRAM
     - M
     - O(req)
   * - GETM
     - O(other)
     - PROBE_INV to the owner
     - dirty answer: its data, also written to DRAM; else DRAM
     - M
     - O(req)

.. list-table::
   :header-rows: 1
   :widths: 12 22 42 24

   * - Request
     - Entry
     - Action and reply
     - New entry
   * - PUTM
     - O(req) with the PUTM's incarnation
     - DRAM write of the line, then PUT_ACK
     - none (way freed)
   * - PUTM
     - any other (no entry, S, O(other), O(req) with another incarnation)
     - stale: data dropped, PUT_ACK at once, no log. A probe has already taken the data, or the owner was
       reset since it sent the PUTM
     - unchanged
   * - READ
     - no entry, or S
     - DRAM read
     - unchanged
   * - READ
     - O
     - PROBE_SHARE to the owner; dirty answer: its data is returned and written to DRAM; else DRAM read
     - S{owner} if kept, else none
   * - WRITE
     - no entry
     - DRAM write of the packet's bytes
     - unchanged
   * - WRITE
     - S
     - PROBE_INV to every sharer, then DRAM write of the packet's bytes
     - none
   * - WRITE
     - O
     - PROBE_INV to the owner; a dirty answer is merged under the packet's bytes and the line written
       whole; else DRAM write of the packet's bytes
     - none

The READ and WRITE rows are those of coherent READs and WRITEs, the interface specification's packets, from
any tile, for DRAM-space targets. A READ or WRITE of several lines is decided per line. Its RDATA is sent when
every line's data is in, and its ACK when every line's DRAM write has its response. Each line is atomic, and
the packet as a whole is not. READ and WRITE never allocate a directory entry, and the home cannot tell
coherent lines from others, so a READ or WRITE with the noncoherent bit clear is coherent at its home
whatever region the sender found.

The data rules behind the tables:

- A dirty answer that the home takes (only from the owner, see Probes at the tile) is the newest data of
  the line. The home writes every dirty answer it takes to DRAM, also one that
  goes on to a GETM as M, and a later transaction on the line starts only after that write's response. A
  DATA can be dropped as stale (its MSHR timed out, or its tile was reset), and the line would otherwise
  be lost with it.
- A DATA is sent when its line data is in the entry, before the DRAM write of a dirty answer has its
  response.
- A PUT_ACK is sent after the DRAM write's response, so a clean of a MODIFIED line is DONE only once DRAM
  holds the line.
- Words marked in a word poison mask are written to DRAM with their strobes off, so DRAM keeps its older
  copy of them, and the mask goes on to a DATA that carries the line. A READ that meets a bad word gets a
  failure RDATA. A WRITE's bytes that cover all eight bytes of a bad word make it good. A WRITE that covers
  only part of a bad word gets a failure ACK, as it would at a tile, because DRAM keeps its older copy of
  that word and the WRITE's bytes in it are not written.
- An UNBLOCK, and the end of its wait by ``UNBLOCK_TIMEOUT``, leaves the new entry as granted, also for a
  stale DATA. The directory may then list a tile that holds nothing, which later probes find not present.

Directory eviction
------------------

A GETS or GETM with no entry takes a free way (state I) of its set. A way that a transaction holds (its
line's way, or the way it took) is not free to another, and when the transaction ends the way passes to
the next transaction on its line. When no way is free, the transaction evicts one of the S or O entries:

1. The victim is a way whose line is not busy. Which one is free (the home uses pseudo-LRU among them).
2. When every way's line is busy, the transaction waits and tries again each time a transaction of that
   set ends. Meanwhile the home takes no request off its input that touches a line of that set, so no
   request joins those lines' chains, and they drain. Which waiting transaction gets a freed way is free.
3. The victim line becomes busy (it is the entry's victim line). Requests to it chain behind this entry on
   its victim link.
4. PROBE_INV goes to every holder of the victim, and a dirty answer is written to DRAM. The request's own
   action for its line goes on at the same time, as for a free way, so its DRAM read and DATA may overlap
   the victim's probes.
5. The transaction ends when both are done. Its end writes the way for the request's line, and the victim
   line stops being busy with it, so the first request chained on the victim line then starts and finds
   no entry.

An eviction therefore costs the evicted holders their copies. A request that finds its line in the set
never evicts, nor do PUTM, READ and WRITE, which never allocate. A transaction probes either its line's
holders or, when it evicts, the victim's, never both. The input stall of step 2 holds requests to other
sets as well while the stalled request is at the head of the input, which costs throughput only when a
whole set is busy.

Non-coherent packets
--------------------

A non-coherent READ or WRITE takes no transaction entry and no directory op. It takes a slot of its own
pool, the READ pool or the WRITE pool (sizes in the memory tile interface, Sizes and parameters), and the
home takes it off its input only when that pool has a free slot. A slot holds the packet's header fields and
up to 256 bytes of data. A WRITE's data flits land in its slot, and once they are all in, its lines are
written in one DRAM burst and its ACK follows the write response. A READ reads its lines in one burst and
sends its RDATA once the last beat is in. Replies, DRAM errors and poisoned flits are handled as for a
coherent packet (see Errors). A slot is freed when the last flit of its reply has left, or at its write
response for a WRITE that owes no reply (see Transactions).

The home keeps no order among non-coherent packets, which the network delivers in any order anyway.
Between them and the transactions it keeps two rules:

- A non-coherent packet waits before its DRAM access while any transaction entry names one of its lines as
  its line or its victim line.
- The memory port keeps at most one access per line outstanding, over entries and slots together (memory
  tile interface, Memory port).

A WRITE is acknowledged only after its write response, so a READ sent after that ACK has arrived returns
the written bytes. When software takes a region off COHERENT, after every tile has cleaned and invalidated
its lines there, a DRAM write of a dirty answer or a directory victim that is still outstanding therefore
lands before any later non-coherent store to the line, never over it.

A non-coherent packet on a line that a tile holds coherently arises only when the tiles' region tables
disagree about the kind, which breaks the rules of The COHERENT kind. Its outcome at DRAM is then free. It
never changes the directory or the data of a coherent transaction, and it waits only while transactions run
on its lines.

Both kinds share the home's request input in arrival order, with the head-of-line rule of the memory tile
interface (Network). Non-coherent packets touch no directory state, so they are served in recovery mode as
in normal mode. ``HOME_CONTROL.ENABLE`` gates both kinds alike.

Probes at the tile
==================

A cache tile has two probe slots. A probe waits in the probe input buffer until a slot is free, and the
two slots work independently. A slot sends its probe to the line's bank as an op of the miss unit's
requester. The op compares the tag as a cached op does, and in the same T2 it compares the bank's
write-back line, as maintenance by address does. The answer is decided there, against both, in one cycle,
because a victim choice, a clean or the walk can move the line into the write-back line between any
earlier check and the op.

.. list-table::
   :header-rows: 1
   :widths: 32 34 34

   * - Line found in T2
     - PROBE_SHARE
     - PROBE_INV
   * - the write-back line holds the line, copy-out finished
     - dirty answer from the write-back line, kept I
     - dirty answer from the write-back line, kept I
   * - the write-back line holds the line, copy-out not finished
     - op sent again after the copy-out
     - op sent again after the copy-out
   * - SHARED or EXCLUSIVE
     - SHARED; clean answer, kept S
     - INVALID; clean answer, kept I
   * - MODIFIED
     - copied out, then SHARED; dirty answer, kept S
     - copied out, then INVALID; dirty answer, kept I
   * - EVICTING with the line's tag, write-back line not holding it (a clean victim, or the line's own way
       in an upgrade)
     - not present: clean answer, kept I
     - not present: clean answer, kept I
   * - no way matches (INVALID, another line, a locked way, or an MSHR that waits for this line's DATA)
     - not present
     - not present
   * - no good way matches and an entry of the set is uncorrectable
     - not present; ECC_UNCORRECTED logged at the line address
     - not present; ECC_UNCORRECTED logged

The write-back line counts as holding a line from the T2 that chose it as a victim or started its write back
until its PUT_ACK. A dirty line therefore never answers not present: the line is either in a way, or in the
write-back line with its copy-out finished, or the op waits for the copy-out. Only an uncorrectable tag entry,
which loses its line anyway, can hide one. Locked ways never match, because compare skips them, and a probe
never changes a locked line. A line answered from the write-back line counts as dropped, and the PUTM that
follows it is stale at the home. A write-back line answers every probe of its line with its data until its
PUT_ACK, also after its PUTM was written or a probe took its data. The Decisions rule for a Get of another
incarnation can list the tile again in that time, and its data may then be older than DRAM's. The home
therefore takes the data of a dirty answer only when the line's entry is O(answering tile) with the
PROBE_ACK's incarnation, and takes any other dirty answer as a clean one with kept I.

A MODIFIED line is copied out in two ops. The probe op marks the line EVICTING and reads row 0 into the
slot's buffer, and a second op reads row 1 and writes the final state, SHARED or INVALID. Core beats to the
line are retried in between, so the answer holds the line exactly as of the probe's T2. Uncorrectable words
of the copy go into the answer's word poison mask and are logged by the bank as any read reports them.

The PROBE_ACK leaves only after the op that writes the line's final state has passed its T2, so a later
probe of the line finds that state. It leaves through NI-in's reply output at a packet boundary.

A probe never meets its line's DATA. The home sends a probe for a line only while a transaction of that
line runs, and every probe of a transaction is answered before the transaction ends. The next transaction
on the line sends its DATA only after that, and the one after it probes only after the UNBLOCK, which the
tile sends once the fill has passed T2. A probe that timed out at the home was lost to a reset of its tile
when the timeouts keep their bound (see Timeouts), so it never arrives late. With a timeout below the
bound the tile still answers by the state it finds, and the outcome is not specified.


Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - two Gets of one line from different tiles
     - the home runs them in the order it took them off its input, which is free. The second is decided
       against the entry the first left, and probes the first requester when the first made it an owner
   * - a Get and a PUTM of one line from different tiles
     - the order is free. PUTM first: DRAM is written, the entry is freed, and the Get is decided on no
       entry. Get first: its probe finds the line in the owner's write-back line and takes the data from
       there, and the PUTM is then stale and acknowledged without a write
   * - a Get and a PUTM of one line from one tile
     - within one incarnation they cannot meet, because the tile sends its Get only after the PUTM's
       PUT_ACK. Across a reset of the tile, see Reset of a caching tile alone
   * - a probe and a victim choice, clean, invalidate or walk op on its line
     - bank order in T2, which is free. Probe first: the other op finds the state the probe left. The other
       op first: the probe finds the line in the write-back line (answered from it, or sent again until its
       copy-out is done), or EVICTING as a clean victim, or INVALID after an invalidate
   * - a probe and a core store to an EXCLUSIVE or SHARED line
     - bank order in T2. Store first: the line is MODIFIED (dirty answer) or EVICTING in its upgrade (not
       present). Probe first: the store finds the probe's final state and hits or misses on it
   * - a probe and its line's DATA
     - cannot meet while the timeouts keep their bound (see Probes at the tile)
   * - a probe and an MSHR that waits for the line's DATA
     - the probe answers not present and the MSHR is untouched. Its Get is chained at the home or still in
       the network, and it is decided after the probing transaction
   * - two tiles storing to one SHARED line in the same cycle
     - both upgrade and send GETM. The home takes one first (free), which invalidates the other's copy
       (already EVICTING, so not present) and is granted M. The second GETM probes the first owner,
       receives its dirty line and merges its own stores over it. The second tile ends MODIFIED holding both
       stores, its bytes winning where they overlap
   * - a PUTM and a PROBE_SHARE or PROBE_INV of its line
     - the probe meets the line in the write-back line: dirty answer, kept I, and the PUTM is stale at the
       home. A PUTM that reaches the home before the probing transaction starts is written and frees the
       entry, and then no probe is sent
   * - a coherent READ or WRITE and a line held by a tile
     - the home probes as in Decisions. A READ returns the newest data, a WRITE lands over the newest data,
       and the holders' copies stay coherent. This holds for a transfer or spm core op from any tile,
       including the holder itself
   * - a core store and a transfer of the same tile on one coherent line
     - the transfer's READ or WRITE probes the tile like any other holder, so it sees every store that has
       answered before the command fired, without maintenance. A WRITE leaves the tile's copy invalid, and
       a later load misses and reads the written bytes. This replaces the cleaning that the interface
       specification asks for before a transfer on cached DRAM
   * - two coherent READs or WRITEs that share lines
     - they run on every shared line in the order the home took them, and each line is atomic
   * - two non-coherent packets that share lines
     - the order is free. Their bursts on a shared line never overlap, and a READ sent after a WRITE's ACK
       has arrived returns the WRITE's bytes
   * - a non-coherent packet and a transaction on one of its lines
     - the packet's DRAM access waits until no entry names the line. A transaction that starts on the line
       after that access has left issues its own access only after the response, so it finds the line as
       that access left it
   * - a coherent request and a non-coherent packet at the home's input
     - taken in arrival order. Either one, waiting at the head for entries or a slot, holds the other (see
       the memory tile interface, Network)
   * - a directory eviction and a request to its victim line
     - the request chains on the victim link and starts after the eviction, finding no entry. The victim's
       holders have lost their copies
   * - a Get and a directory eviction in the same set for another line
     - a busy line is never a victim. A set whose lines are all busy makes the evicting transaction wait,
       and the home holds back requests to that set until it has its way
   * - a core beat and a DATA of its line
     - the line changes state only with the fill of row 1, as for an AXI refill
   * - a stale DATA and a new MSHR of the same index
     - the generation differs, so the DATA is dropped and its UNBLOCK sent; the new MSHR waits for its own
       DATA


Errors, resets and timeouts
===========================

Errors
------

Home classes are those of the memory tile interface, Error log, and tile classes those of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 32 46 22

   * - Case
     - Outcome
     - Logged
   * - DRAM read error for a GETS or GETM
     - the DATA is granted as usual with flags.error set and the words of the failed beats marked in
       word_poison; the tile installs them as uncorrectable (see Fills)
     - home DRAM_READ; tile LOCAL_ACCESS
   * - DRAM write error of a PUTM
     - the data is lost; PUT_ACK with flags.error and flags.failure
     - home DRAM_WRITE; tile LOCAL_ACCESS
   * - DRAM write error of a dirty answer or a dirty victim
     - DRAM keeps its older data; a copy that the transaction sent keeps the new data until it is dropped
     - home DRAM_WRITE
   * - DRAM read error for a READ, or a bad word in the dirty answer it returns
     - failure RDATA with no data flit
     - home DRAM_READ for a DRAM error
   * - DRAM write error for a WRITE
     - failure ACK
     - home DRAM_WRITE
   * - GETS or GETM from a tile not in the caching-tile table
     - failure DATA with flags.error and flags.failure; no directory change
     - home UNKNOWN_TILE
   * - PUTM from a tile not in the caching-tile table, in normal mode
     - data dropped; PUT_ACK with flags.error and flags.failure
     - home UNKNOWN_TILE; tile LOCAL_ACCESS
   * - a request for a line that another home serves
     - a failure reply of its kind (DATA, PUT_ACK, RDATA or ACK) with both flags
     - home NOT_HOMED
   * - correctable directory entry
     - corrected; the op writes it back
     - home DIR_CORRECTED
   * - uncorrectable directory entry
     - the way is freed. Its line's holders are no longer known, so coherence of that line is lost. Only a
       reset of the memory tile and its recovery bring it back
     - home DIR_UNCORRECTED
   * - stale PROBE_ACK or UNBLOCK
     - dropped (see Receiving)
     - home STALE_REPLY
   * - stale DATA or PUT_ACK
     - dropped; a DATA that is not a failure still gets its UNBLOCK
     - tile STALE_REPLY
   * - malformed coherence message, probe at an spm tile
     - drained, dropped, no answer
     - MALFORMED
   * - coherence message with a poisoned flit
     - dropped whole, no answer
     - POISON
   * - probe without PROBE_ACK for ``PROBE_TIMEOUT`` cycles
     - counts as a clean answer with kept I; never sent again
     - home PROBE_TIMEOUT
   * - DATA without UNBLOCK for ``UNBLOCK_TIMEOUT`` cycles
     - the transaction ends with the entry as granted
     - home UNBLOCK_TIMEOUT
   * - Get without DATA, or PUTM without PUT_ACK, for ``REMOTE_TIMEOUT`` cycles
     - waiting loads and stores SLVERR, or write-back data lost; MSHR or write-back line freed
     - tile TIMEOUT
   * - uncorrectable word in a MODIFIED line sent by PUTM or a probe
     - sent in the word poison mask; DRAM keeps its older copy of that word
     - tile ECC_UNCORRECTED (the copy-out read)

A stale PUTM is part of normal operation and is only counted (``COUNT_PUTM_STALE``). Timeouts are logged
as errors because a timeout below its bound can break coherence.

Reset of a caching tile alone
-----------------------------

A tile reset is the interface specification's Reset of one tile alone, and its coherent lines go with it:

- The walk makes every line INVALID, so SHARED and EXCLUSIVE copies are dropped and MODIFIED data is lost.
  DRAM keeps the last value written back.
- The network discards the probes and DATAs addressed to the tile during the reset and its walk. Those
  probes time out at the home and count as not present, and those DATAs end by ``UNBLOCK_TIMEOUT``. A
  PROBE_ACK or PUTM cut by the reset arrives poisoned and is dropped.
- The directory keeps naming the tile. Later probes find nothing and answer not present. A Get from the
  tile with its new incarnation finds the old owner entry as O(other), probes the tile, finds nothing and
  takes the line from DRAM, and the entry then records the new incarnation.
- Requests that the tile sent before its reset can still reach the home after it, and the network may
  order them after the tile's new ones. An old Get that finds the entry of the tile's new incarnation
  probes the tile first (see Decisions), so a newer copy is written to DRAM or kept SHARED before the old
  Get is granted. Software gives the tile a new ``INCARNATION`` before it writes any COHERENT region entry
  into the tile.
- A PUTM from before the reset is written when it finds the entry that the tile owned before the reset.
  Once the tile has taken the line again, the entry holds the new incarnation and an old PUTM is stale.
- DATA and PUT_ACK that arrive after the walk carry the old incarnation and are stale. Such a DATA still
  gets its UNBLOCK. A dirty answer that such a DATA carried is in DRAM already, because the home writes
  every dirty answer there, so a requester's reset never takes another tile's stores with it.

Reset of a memory tile alone
----------------------------

A memory tile's reset loses its directory and its transactions. The memory tile interface, Reset of the
memory tile alone, gives what its ports and the network do. For the protocol:

- Tiles keep their coherent lines and go on hitting them. An EXCLUSIVE line still becomes MODIFIED on a
  store.
- MSHRs and write-back lines that waited on the home time out. Their loads and stores fail, and the
  data of the write-back lines is lost. A DATA cut by the reset arrives poisoned and is dropped.
- PROBE_ACKs and UNBLOCKs of old transactions find no entry and are stale. The data of a dirty PROBE_ACK
  that the reset discards, or that arrives stale, is lost, and no tile logs it. A SHARED copy that the
  probe left holds it until the recovery below invalidates it.
- The home leaves the reset in recovery mode.

Recovery mode
-------------

A home leaves every reset in recovery mode (``HOME_CONTROL.RECOVERY`` set), with its directory empty. It
then sends no probe, allocates no directory entry and waits for no UNBLOCK:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Answer in recovery mode
   * - GETS, GETM
     - failure DATA (flags.error and flags.failure, grant 0, no data flit), logged RECOVERY
   * - PUTM
     - DRAM write of the line, then PUT_ACK, from any tile
   * - coherent READ, WRITE
     - failure RDATA with no data flit, or failure ACK, logged RECOVERY
   * - non-coherent READ, WRITE
     - served as in normal mode

Recovery mode fails every Get and every coherent READ and WRITE at that home. Chains and busy lines work
as in normal mode, so the PUTMs of one line are written in the order the home takes them, and a
non-coherent packet still waits for the transactions on its lines. Software ends recovery mode once these
conditions hold, in this order:

1. ``REMOTE_TIMEOUT`` cycles (the largest of the tiles') have passed since the memory tile's reset ended.
   Every write-back line that waited at the reset has then had its PUT_ACK or timed out, so no PUTM from
   before the reset can still reach the home. Such a PUTM may carry data that a probe had already passed
   to another tile, and it must land before that tile's write-back of newer data.
2. Every caching tile has cleaned and invalidated all its coherent lines (at least those homed at this
   memory tile) by set and way, and every command is DONE. Their PUTMs have been written to DRAM.
3. The memory tile has a new ``INCARNATION``, so PROBE_ACKs and UNBLOCKs that echo an earlier incarnation
   cannot match an entry.

Software then writes 0 to ``HOME_CONTROL.RECOVERY`` (see the memory tile interface, Bring-up and
recovery mode). After a power-on every tile is reset as well and holds no coherent line, so the
conditions hold at once.

Timeouts
--------

A timeout closes a wait that a reset has made endless. It must never close a wait that is only slow. A probe
that timed out could otherwise reach its tile after the tile has the line back and invalidate newer data, an
UNBLOCK timeout could let a chained probe find the line not yet installed and give two writers, and a PUT_ACK
timeout could let the tile's next Get overtake its own PUTM. Each timeout must therefore exceed the worst time
of the wait it closes. ``PROBE_TIMEOUT`` counts from the cycle the last probe of the transaction leaves the
home, and every probe still unanswered when it expires counts as not present. ``UNBLOCK_TIMEOUT`` counts from
the cycle the DATA's last flit leaves the home, and the tile's timeouts from the cycle the Get's or PUTM's
last flit leaves the tile. The memory tile interface refuses a zero ``PROBE_TIMEOUT`` or ``UNBLOCK_TIMEOUT``
in normal mode.

.. list-table::
   :header-rows: 1
   :widths: 10 62 28

   * - Symbol
     - Meaning
     - Value
   * - L
     - the network's worst one-way latency of a packet, from its head leaving the sender to its tail in the
       receiver's input buffer, not counting waits for the receiver's credits
     - the network's
   * - M
     - DRAM's worst latency for a line read or write, from its address to its response
     - the memory's
   * - E
     - transaction entries of a home
     - 32
   * - S
     - packet slots in each of the home's two pools
     - 24
   * - N_P
     - probes that can be in flight to one tile: the entries of all homes
     - 32 per home, at most 256
   * - Q_H
     - requests that can wait for one home's request credits ahead of a given one
     - the system's
   * - G
     - a bank queue head's wait for its grant: 47 cycles in which the bank has a free output credit, and such
       a cycle comes at least once in eight, because every requester takes its rows and its return arbiter
       visits each bank within eight cycles
     - 376
   * - O
     - one bank op of the miss unit, from its offer to its answer: the unit's round-robin port of twelve
       requesters (eight slices, the walk, maintenance and two probe slots), each holding the port until
       its bank queue has room (11G), room in its own queue and the op ahead granted (2G), its own grant
       (G), X to D1 (4) and six answers ahead in the output FIFO, each popped within eight cycles (48)
     - 14G + 52 = 5,316
   * - R
     - the reply output, which takes its sources in turn at packet boundaries: at most one packet of each
       other source ahead (NI-in's RDATA 9, a queue delivery 2, each other probe slot's PROBE_ACK 3, the
       UNBLOCK 1), then its own flits
     - 17 + own flits
   * - S_P
     - a probe from taking its slot to its PROBE_ACK's last flit leaving the tile: the probe op (O), a
       copy-out of the write-back line to wait for (2O), the op sent again (O), and R with three flits. A
       MODIFIED line takes two ops, which is less
     - 4O + 20 = 21,284
   * - S_I
     - the tile's reply input ahead of a DATA or PUT_ACK: seven flits, each a bank op of NI-in that waits
       at most ten port slots with room and one more for itself, each slot within G
     - 77G = 28,952
   * - S_D
     - a DATA from its last flit entering the reply input to the UNBLOCK leaving: S_I, the victim's
       copy-out that the MSHR close waits for (2O), the two fill ops (2O) and R with one flit
     - S_I + 4O + 18 = 50,234
   * - H_R
     - a reply's wait at the home's reply input, which takes one flit per cycle: per entry at most 16
       PROBE_ACKs, one of them dirty, and an UNBLOCK
     - 19E = 608
   * - D_H
     - the home's own time in one transaction, not counting waits for probes, UNBLOCK and DRAM: directory
       ops and chain start (E² + 4: an op waits for at most two grants of every other entry and one retry of
       a way-waiting entry per end, then five stages), probe output (16E), reply output (18E: a reply of
       nine flits from every other entry, and one from a slot before each of those and before its own,
       because the output takes entries and slots in turn at packet boundaries)
     - E² + 34E + 4 = 2,116
   * - W_M
     - one DRAM access of a transaction, from its request at the memory port to its address leaving. The
       port keeps the accesses of the entries in request order and takes them and the slots' bursts in
       turn, so at most 3E accesses of other entries go first, each with at most one slot burst before it.
       An access waits for a free ID of its channel and for the accesses outstanding on its lines to
       answer. The slots hold at most S IDs of a channel, fewer than its 32, so each entry access ahead,
       and then its own, leaves within 2M + 16 of the one before: M for an ID or a line, M more when a
       slot burst on the same line takes the turn first, and eight beats of its own and of one slot burst
     - (3E + 1)(2M + 16) = 194M + 1,552

The bounds, with every term at its worst:

.. code-block:: text

    PROBE_TIMEOUT   >  2L + ceil(N_P / 2) * S_P + H_R
    UNBLOCK_TIMEOUT >  2L + S_D + H_R
    T_tx            =  PROBE_TIMEOUT + UNBLOCK_TIMEOUT + 3(M + W_M) + D_H
    REMOTE_TIMEOUT  >  2L + 36 + (Q_H + 3E + 32) * T_tx + S_I

T_tx bounds one transaction from its start: one step of probes (the line's holders, or a victim's), three DRAM
accesses (the victim's write, the line's read or write, a dirty answer's write), each with its wait at the
memory port, and the UNBLOCK. A request waits at the home for the Q_H requests ahead of it, for the entries
held when it arrives and those taken by the requests ahead of it in the input buffer (E + 32), for its own
chain (E, as chains run in allocation order), and for a directory way (E, as the set's chains drain).
Non-coherent packets ahead of it are among those requests. One that waits at the head for a slot waits until
the transactions on the lines of some slot's packet have ended (they hold entries counted above), then for
that slot's DRAM access and reply, which takes far less than T_tx. The 36 is NI-out's request output, where a
Get or PUTM waits for a packet of each other source. The ``REMOTE_TIMEOUT`` bound also covers core remote ops
and spm DRAM traffic to a home. A Get or PUTM that times out early can break coherence, not only fail. The
home may still decide such a Get and list the tile as owner of a line that the tile no longer waits for, and a
PUTM of the tile can then match that entry and write older data over newer. The bound is therefore a coherence
rule for both.

The bounds assume a network that lets the packets waiting for one receiver's credits in, in the order
they began to wait. With the worst-case figures of the table, L = 0 and M = 150, ``PROBE_TIMEOUT`` must
exceed 2,724,960 cycles and ``UNBLOCK_TIMEOUT`` 50,842, T_tx is about 2.9 million cycles, and the
``REMOTE_TIMEOUT`` bound fits its 32-bit register only while Q_H stays below about 1,370. The Gets and PUTMs
of a home's 16 caching tiles are at most 384 (16 MSHRs and eight write-back lines each), so the system
keeps the transfer packets and remote ops that the network can hold for one home below the rest. Where it
does not, a Get or PUTM that times out can break coherence. The register is shared, so every remote op of a
caching tile waits that long before it fails.

A tile that has COHERENT entries must have a nonzero ``REMOTE_TIMEOUT``. At 0, an MSHR or write-back line
that waits on a reset memory tile never ends, and a walk or maintenance command that waits for it hangs.

These figures are the worst case of any traffic. A test that bounds its own traffic (fewer homes, entries
in use or requesters) may set the timeouts from the same formulas with the figures of that traffic, and
says so. The tile's figures S_P and S_D are bounds that the RTL must keep, and its bound checkers assert
them.


Bringing up a system
====================

Each memory tile is brought up as the memory tile interface, Bring-up and recovery mode, describes. Each
tile then gets ``MEMORY_TILE`` with the same first tile and count, a nonzero ``REMOTE_TIMEOUT`` from
Timeouts and its ``INCARNATION``, and only then the COHERENT region entries of the tiles that use them.
