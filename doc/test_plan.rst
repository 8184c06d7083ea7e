=========
Test plan
=========

We verify against the interface specification. One Python transaction-level model of a tile, joined with a
network model that reorders packets within a class at a set latency, gives every expected value; the tests
never take an expected value from the RTL. Tests run in cocotb with pyuvm on Verilator with assertions on.
cocotbext-axi drives the core and memory ports and cocotbext-apb the registers. Random tests use fixed
seeds, start from a random initial RAM state where the specification allows it, and apply backpressure on
every ready the testbench owns. Only the crossbar, the tag pipe with its data bank, the miss unit and the
event unit get a testbench of their own; the other units are covered at their tops and at the top level.

Every test below is planned. A test that exists and passes is marked so when it lands, and a test that
fails stays in the suite and in the known-issues list.


Unit tests
==========

Region table and registers
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - ART-1
     - lookup on all three ports: lowest index wins, size_log2 from 10 to 39, base bits below the size
       ignored, size_log2 below 10 read as 10, invalid entries never match
     - random
     - planned
   * - ART-2
     - commit in the same cycle as lookups: every lookup sees the whole old or the whole new entry
     - directed
     - planned
   * - REG-1
     - reset value of every register, PSLVERR for unmapped and unaligned offsets and for writes to
       read-only registers, byte strobes honoured, reserved bits read 0
     - directed
     - planned
   * - REG-2
     - register header against the package: offsets, encodings, field widths and positions
     - static
     - planned
   * - REG-3
     - error log: sticky bits, write 1 to clear, first error captured until the bit is cleared, counts
       saturate at their maximum, first class with its valid bit, several classes in one cycle, interrupt
       enables
     - directed
     - planned
   * - REG-4
     - incarnation table read and write while the network output reads it every cycle
     - directed
     - planned
   * - REG-5
     - reconfiguration and maintenance starts are refused while the units are absent, and STATUS says so
     - directed
     - planned

Crossbar
--------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - XB-1
     - grant is oldest first among the heads, ties in the fixed requester order
     - random
     - planned
   * - XB-2
     - slot rule per half: no D1 read granted two cycles after a D3 write of the same half; ops touching
       both rows
     - random, assertion
     - planned
   * - XB-3
     - output credits: never more than six responses outstanding per bank, credits returned by pops and
       by nacked and dropped core ops
     - random, assertion
     - planned
   * - XB-4
     - nack replay: the core issue pointer rewinds to the nacked op and the core order of each bank is kept
     - random
     - planned
   * - XB-5
     - starvation bound: a read held by the slot rule against a stream of full writes to its half is
       granted within the bound
     - directed
     - planned
   * - XB-6
     - no grant while the bank is not ready
     - directed
     - planned
   * - XB-THRU
     - bank throughput target at the requester ports (three requesters, random banks, 50,000 cycles)
     - target
     - planned

Bank pipeline (tag pipe and data bank)
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - BP-1
     - a core partial store and, one cycle later, a full-row write of another requester to the same row:
       the row ends with the full write's data over the store's bytes in grant order
     - directed
     - planned
   * - BP-2
     - forwarding from D2 and D3 to a D1 read of the same half row, and the tag bypass for back-to-back ops
       on one set
     - random
     - planned
   * - BP-3
     - a nack in T2 with core ops of the same bank in T1 and X: all are dropped and replayed in order, other
       requesters' ops pass
     - directed
     - planned
   * - BP-4
     - an ACK that takes a counter to zero granted one cycle before a control alias store that leaves
       COUNTER: the store waits, the fire lands on the right slot, the slot is freed after
     - directed
     - planned
   * - BP-5
     - a double error in a word, then a one-byte store, a counter add and a command argument into it: each
       answers uncorrectable, the word stays uncorrectable on reread, and a full 8-byte store cleans it
     - directed
     - planned
   * - BP-6
     - a correctable tag error on a locked counter line: the add and the fire use the corrected slot, the
       entry is written back, the corrected count rises
     - directed
     - planned
   * - BP-7
     - control alias: every locked-to-locked state change, zeroing on entering SCRATCHPAD, flags clear on
       COMMAND, slot claim and exhaustion on COUNTER, refusal of states below 4, of partial control stores
       and of alias access to unlocked lines
     - directed
     - planned
   * - BP-8
     - command line: arguments in every order, four in one 32-byte store, partial argument stores, a store
       again after the fire, fire with no transfer slot (nack and retry)
     - directed
     - planned
   * - BP-9
     - counter line: value adds with wrap, set without fire, value and set in one store refused, partial
       value store refused, fire exactly on each crossing to zero
     - random
     - planned
   * - BP-10
     - initialisation walk in both builds: every set written, ready low until done
     - directed
     - planned
   * - BP-11
     - random single and double errors in data and tags under random traffic against the model
     - random
     - planned

Event unit
----------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - EV-CLAIM
     - all eight banks claim the last transfer slot and the last counter slot in one cycle: exactly as many
       grants as free slots
     - directed
     - planned
   * - EV-2
     - counter slots: claim, free, busy while pending fires, drain or an add in D1 or D2
     - random
     - planned
   * - EV-3
     - pending-fire count saturation and the overflow report
     - directed
     - planned

Core port
---------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - CP-1
     - INCR bursts of 1 to 256 beats, WRAP of 2, 4, 8 and 16, every AxSIZE, unaligned starts, sparse strobes
     - random
     - planned
   * - CP-2
     - FIXED bursts, 4 KiB crossings, illegal WRAP and AxSIZE answer SLVERR with no effect; exclusive
       reads answer OKAY, exclusive writes OKAY with no effect
     - directed
     - planned
   * - CP-3
     - per-ID response order across banks, same-line order across IDs and channels, write visible to a
       later read
     - random
     - planned
   * - CP-4
     - permission matrix: privileged and unprivileged, owner match and mismatch, read and write bits, kinds,
       own-window rule, no match
     - random
     - planned
   * - CA-QUEUE-END
     - entering QUEUE with a body that ends exactly at the region end is accepted, one entry more is refused
     - directed
     - planned

Network interface
-----------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - NOC-1
     - credits: output starts at zero, never sends without credit, eight credits per class returned after
       reset, classes independent
     - directed, assertion
     - planned
   * - NOC-2
     - own-tile loopback with the same checks as received packets
     - directed
     - planned
   * - NI-1
     - every malformed case of the specification is drained to its tail, dropped and logged, with the
       next packet served normally
     - directed
     - planned
   * - NI-2
     - poison on the head, on one data flit and on a network-made tail: failure ACK, no credit for RDATA,
       log
     - directed
     - planned
   * - NI-3
     - stale incarnation on ACK and RDATA, late core reply after a timeout
     - directed
     - planned
   * - NI-4
     - reply landing rules: replies to COMMAND or QUEUE lines, to no region and to a denied region are
       dropped and credit nothing
     - directed
     - planned
   * - NI-REFUSE
     - command refusal: remote source with destination and ack on different tiles, DRAM to DRAM, remote to
       DRAM, size 0, bits above a field, failed checks
     - directed
     - planned
   * - NI-5
     - packetizing: byte-granular transfers at every alignment, no packet crosses a 256-byte boundary, bytes
       acknowledged exactly once
     - random
     - planned

Miss unit and reconfiguration (cache build)
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - MS-1
     - 64 back-to-back 8-byte stores to one missing line, then read back
     - directed
     - planned
   * - MS-2
     - a store miss, then a same-ID store to the same bytes during the refill: the younger data wins
     - directed
     - planned
   * - MS-3
     - a load miss, then a younger store to the same word: the load returns the memory value, a later load
       the stored one
     - directed
     - planned
   * - MS-4
     - a core store to a dirty victim between its two row reads, and during a clean and a reconfiguration
       walk: the store reaches memory
     - directed
     - planned
   * - MS-5
     - tile reset with refill reads and a cut write burst outstanding; memory not reset: no old beat is taken
       as new data, memory sees a completed burst with zero strobes
     - directed
     - planned
   * - MS-6
     - pseudo-LRU never picks a locked, reserved or blocked way; secondary misses merge
     - random
     - planned
   * - MS-7
     - maintenance by address and by set and way: clean, invalidate, both; locked lines untouched
     - directed
     - planned
   * - RC-1
     - converting a way to scratchpad while a refill targets it: the walk waits, no dirty data lost, the
       region faults until the commit
     - directed
     - planned
   * - RC-2
     - scratchpad to cache with counter lines holding pending fires: fires drain before the slots are freed
     - directed
     - planned


Top-level tests
===============

Top-level tests run four tiles of the cache build, and the spm build once it lands, over the network model.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Id
     - Test
     - Kind
     - Status
   * - TOP-HIT
     - core-port hit latency on scratchpad and on cached lines
     - target
     - planned
   * - TOP-LATENCY
     - 64-byte remote write over a 4-cycle network, last argument store to the ACK landing
     - target
     - planned
   * - TOP-RDMA
     - 64 KiB between two tiles over a 20-cycle network, with acknowledgments landing on the source banks;
       the source counter reaches zero
     - target
     - planned
   * - TOP-DRAM
     - DRAM to scratchpad against a 150-cycle AXI memory
     - target
     - planned
   * - TOP-REMOTE
     - core remote loads and stores, non-posted, one per line in flight, across four tiles
     - random
     - planned
   * - TOP-TIMEOUT
     - a remote op with no reply times out with SLVERR, its late reply is dropped, and the log shows both
     - directed
     - planned
   * - TOP-THIRD-TILE
     - tile A pulls from B into C with the ack on C, with A, B and C at different incarnations; and the same
       after C is reset with an old reply still in flight
     - directed
     - planned
   * - TOP-QUEUE-ORDER
     - several producers and consumers on one queue, core and network, same AXI ID: FIFO order on both sides
     - random
     - planned
   * - TOP-QUEUE-FULL
     - fill a 512-entry queue, fail one more enqueue, drain it; park 512 reads, fail one more dequeue
     - directed
     - planned
   * - TOP-QUEUE-WRAP
     - reads arriving before any write while the body wraps, at every size code
     - random
     - planned
   * - TOP-REPLY-QUEUE
     - an RDATA and a queue delivery aimed at a queue word are dropped, logged and credit nothing
     - directed
     - planned
   * - TOP-COUNTER-LEAVE
     - a zero crossing while the transfer table is full, then an immediate state change of the counter line
     - directed
     - planned
   * - TOP-ACK-STORE
     - an ACK and a core store reaching one counter in the same cycle, with values chosen so that both
       orders fire exactly once
     - directed
     - planned
   * - TOP-RESET-PACKET
     - sender reset after the head and three data flits of a WRITE: poisoned tail, failure ACK, receiver
       serves the next packet
     - directed
     - planned
   * - TOP-RESET-TRAFFIC
     - reset of one tile in mid-traffic among four, with remote loads, parked reads and ACKs outstanding; the
       other tiles keep running; stale replies dropped once the incarnation advances
     - random
     - planned
   * - TOP-RESET-FIRST
     - an access on each port in the first cycle it opens after a reset
     - directed
     - planned
   * - TOP-RESET-PORTS
     - during reset and the walk no AXI ready, no PREADY and no credit is given
     - assertion
     - planned
   * - TOP-ECC-RDMA
     - an uncorrectable word in an RDMA source row: poisoned flit, failure ACK, counter does not reach zero,
       sticky error set
     - directed
     - planned
   * - TOP-RANDOM
     - random mixes of every op on four tiles against the model, with backpressure and error injection
     - random
     - planned


Requirements corner cases
=========================

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner case
     - Tests
   * - command arguments stored in reverse order, and one stored again after firing
     - BP-8
   * - an acknowledgment and a core store reaching the same counter in the same cycle
     - TOP-ACK-STORE
   * - queue reads arriving before any write while the queue body wraps
     - TOP-QUEUE-WRAP
   * - converting a way to scratchpad while a refill targets it
     - RC-1
   * - a correctable tag error on a locked counter line
     - BP-6


Invariants
==========

These are checked by scoreboards in every top-level test and, where they are local to a unit, by assertions
in its bound checker.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Invariant
     - Where
   * - every acknowledged byte lands exactly once, and acknowledgment totals match
     - top-level scoreboard; message model
   * - locked lines are never victims, and no dirty data is lost across reconfiguration
     - miss unit checker; RC-1, MS-4
   * - queues match reads and writes in FIFO order
     - top-level scoreboard; message model
   * - counters fire once per zero crossing
     - event unit checker; top-level scoreboard; message model
   * - one response per surviving op, and output credits never below zero or above six
     - crossbar checker
   * - no D1 read and D3 write of one half in the same cycle
     - data bank checker
   * - no flit sent without a credit of its class; packets contiguous within a class
     - link checker


Cover points
============

- every line state change through the control alias, from every locked state to every locked state
- slot rule holding a grant; the starvation bound reached
- a nack with core ops in both T1 and X; nacks for each cause
- output FIFO full and credits at zero; flow-through from an empty FIFO
- forwarding from D2 and from D3; tag bypass from T2 and from D1
- every burst type, length class and AxSIZE; zero-strobe beats; narrow beats at every lane
- every error class logged; two classes in one cycle
- every opcode in both directions, with and without the core flag; failure replies
- poison on the head, on a middle flit and on the tail
- queue count at N, -N, 0, and the head wrapping; each size code
- counter crossing by ACK, by store, by both in one cycle; pending-fire saturation
- all 64 counter slots and all 64 transfer slots in use
- every one of the 128 incarnation table entries used as a stamp


Design review rows
==================

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Row
     - Covered by
   * - R1
     - BP-1, pipeline model
   * - R2
     - BP-3, TOP-QUEUE-ORDER
   * - R3
     - MS-1
   * - R4
     - TOP-HIT, synthesis timing
   * - R5
     - MS-2
   * - R6
     - TOP-QUEUE-FULL, CA-QUEUE-END
   * - R7
     - message model, TOP-REPLY-QUEUE
   * - R8
     - TOP-RESET-PACKET, TOP-ECC-RDMA
   * - R9
     - TOP-COUNTER-LEAVE
   * - R10
     - message model, TOP-RESET-TRAFFIC
   * - R11, R12
     - synthesis timing
   * - R13
     - TOP-RDMA
   * - R14
     - layout run
   * - R15
     - NI-REFUSE
   * - R16
     - EV-CLAIM
   * - R17
     - TOP-TIMEOUT
   * - R18
     - MS-3
   * - R19
     - MS-4
   * - R20
     - message model, TOP-THIRD-TILE
   * - R21
     - MS-5
   * - R22
     - BP-4
   * - R23
     - BP-5


Formal
======

SymbiYosys proves at small sizes, with each property also written as concurrent SVA for Verilator:

- crossbar: no op lost or duplicated, per-requester per-bank order, grant within the starvation bound;
- bank pipeline: slot rule, one response per op, nack replay keeps core order;
- event unit: claims never exceed free slots, one fire per crossing;
- link: credit counts stay within their bounds.

A bounded proof states its depth.
