=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. Concrete cases were
worked through it (ops meeting on one line, full buffers, errors and resets in mid-operation) and its
budgets were recomputed. Each row below is a fault that could be shown, with its failing case, the fix now
in the architecture and the specification, and the test or run that covers it. A test is named by its unit
testbench and test function, its top-level test class, its protocol model or its make target. An identifier
such as MS-1 names a test of the test plan, and "not yet written" marks a test that the suite does not yet
contain.

.. list-table::
   :header-rows: 1
   :widths: 5 37 10 26 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A core 8-byte store to a row starts a read-modify-write whose write was planned two stages after its
       read. One cycle later an NI-in full-row write to the same row writes first, and the store's late write
       then puts back the old bytes: 32 acknowledged bytes are lost.
     - data corruption
     - All data writes, full or partial, happen in D3, so they retire in grant order. Reads of rows with a
       write in flight are forwarded.
     - crossbar ``slot_rule_store_then_full_write``; data bank ``test_partial_then_full_write``; cache top
       ``PartialThenFullRow``; ``scn_pipe`` model
   * - R2
     - Two enqueues with one AXI ID go to one queue. The first is nacked at T2 because the follow-on FIFO is
       full, while the second, already in T1, takes the entry freed in that cycle. Consumers see the items
       swapped.
     - wrong result
     - A T2 nack drops every core op of that bank in X and T1 as well, and the core queue is replayed from
       the nacked op.
     - tag pipe ``counter_leave_busy``, ``queue_nack_keeps_order``; crossbar ``nack_keeps_core_order``;
       ``scn_pipe`` model; cache top ``QueueOrderMixed`` (enqueues of one AXI ID in FIFO order, with no full
       follow-on FIFO forced)
   * - R3
     - A stream of stores to one missing line fills an MSHR's merge slots. The next store is nacked and,
       under the old rule, blocks the younger refill of that line, which then never lands.
     - hang
     - A nack blocks only younger core ops. Missing stores merge into a 64-byte line buffer with a byte mask,
       so no merge slot can run out.
     - miss unit ``StoreStream`` (64 back-to-back 8-byte stores to one missing line, then read back); MS-1,
       cache top ``StoresToMissingLine``
   * - R4
     - A hit read that corrected its data in D2 and returned in D3 reached RVALID at cycle 8 or later
       instead of 6.
     - target missed
     - The tag RAM address comes from the X grant, tags are corrected in T1, data is read and corrected in
       D1, and the output FIFO flows through into the R register.
     - core port ``hit_latency``; cache top ``HitLatency`` (scratchpad line), ``CachedHitLatency`` (cached
       line); ``make synth`` timing
   * - R5
     - A missing store waits in its MSHR for replay. The refill makes the line valid, a younger store with
       the same ID to the same bytes hits, and then the old store replays over it.
     - data corruption
     - Missing stores merge into the MSHR line buffer, and the refill writes memory data only under bytes no
       store wrote, so the line is valid already holding the older store.
     - miss unit ``SameBytesDuringRefill``; MS-2, cache top ``YoungerStoreWins``
   * - R6
     - A 512-entry queue holding 512 items has a 10-bit signed count that wraps to -512, so the next enqueue
       is sent to a stale parked-read address. A queue placed near the end of a 1 KiB region has its body in
       another domain's lines.
     - data corruption
     - The count has 11 bits. Entering QUEUE is refused unless descriptor and body lie in its region.
     - core port ``control_alias`` (queue past its region's end); tag pipe ``queue_fifo_wrap``; cache top
       ``QueueAtRegionEnd`` (exact fit and one line past, every size code); cache top ``QueueFull``
       (TOP-QUEUE-FULL)
   * - R7
     - Each of two tiles has a queue whose parked read answers to the other's enqueue word. Replies landing
       on enqueue words must send replies, both reply inputs fill, and replies stop sinking. An RDATA dropped
       by a full queue still credited its bytes.
     - hang, lost data
     - Replies land only on SCRATCHPAD and COUNTER lines. Anything else is dropped, logged and credits
       nothing.
     - ``scn_msg`` model; NI-in ``stale_poison_and_malformed`` (RDATA to command and enqueue words),
       ``queue_reply_on_queue_word``; tag pipe ``queue_replies_and_plain_words``; cache top
       ``ReplyToQueueWord`` (TOP-REPLY-QUEUE)
   * - R8
     - A sender resets after the head and three data flits of a WRITE, and the receiver waits forever for the
       tail, blocking its request input. A source row with an uncorrectable word is sent in a packet whose
       header has already left, and the receiver acknowledges all 256 bytes.
     - hang, bad data acknowledged
     - Every flit has a poison bit. The network closes a cut packet with a poisoned tail. A poisoned packet is
       consumed, with a failure ACK or no bytes credited.
     - NI-in ``reset_mid_packet``, ``stale_poison_and_malformed``, ``read_of_uncorrectable_rows``; four-tile
       ``SenderResetMidPacket``; TOP-ECC-RDMA not yet written
   * - R9
     - A counter crosses zero and has a pending fire. Software makes the line SCRATCHPAD before the
       notification is drained, another line takes the slot, and a notification is sent for a crossing that
       line never made.
     - wrong result
     - Leaving COUNTER waits, and so does the reconfiguration walk, while the slot has pending fires or a
       drain in progress.
     - tag pipe ``counter_leave_busy``; event ``test_busy_adds_in_flight``; reconfiguration
       ``unlock_order_and_retry``; cache top ``CounterLeaveAfterCrossing``; four-tile
       ``AckAfterLeavingCounter`` (an ACK crossing zero around a state change), ``CounterLeaveWithFullTable``
   * - R10
     - A tile resets with a remote load outstanding. Its READ survives in another tile's input, and after the
       reset a new load with the same tag receives the old data. Parked reads and late ACKs land on the new
       state the same way.
     - data corruption
     - Requests carry an incarnation that software sets after each reset, replies echo it, and a stale reply
       is dropped and logged.
     - ``scn_msg`` model; NI-in ``stale_poison_and_malformed``; NI-out ``test_incarnation``; four-tile
       ``ResetWhileOthersSend``, ``StaleIncarnationEntry`` and the resets of ``RandomSystemShort``; parked
       reads not yet (queues)
   * - R11
     - A D2 stage that corrects, adds and re-encodes in series needs about 3.5 ns against a 2.78 ns cycle.
     - timing fails
     - Correction moves to D1. D2 keeps merge or add, the zero test and re-encoding.
     - ``make synth`` timing
   * - R12
     - A T2 that reads, corrects, selects and runs the event rule in series needs about 3.3 ns.
     - timing fails
     - Tag correction of all ways in T1, with the tag RAM address from X.
     - ``make synth`` timing
   * - R13
     - With two packets of source buffering, a counter read-modify-write landing on a source bank every other
       packet costs 128 link slots in 64 KiB, giving 26.96 bytes per cycle.
     - target missed
     - The network output reads three packets ahead and frees its source buffer row by row.
     - NI-out ``test_throughput``; four-tile ``Rdma64KiB`` (28.5 bytes per cycle)
   * - R14
     - At 128 KiB a whole tile is still about 110,000 to 130,000 cells with 104 macros, far past what the
       layout flow takes.
     - layout impossible
     - ``make pnr`` runs unit by unit at 128 KiB from one config and SDC.
     - ``make pnr``
   * - R15
     - A command with a remote source and a destination on a third tile cannot acknowledge to the initiator,
       because an RDATA may credit only on the tile that receives it.
     - wrong result (minor)
     - Such a command is refused and logged unless destination and ack address share a tile.
     - NI-out ``test_transfers_random`` (refusals, remote source to a third tile); four-tile
       ``ThirdTileIncarnation`` (the refusal, then the pull with destination and ack on one tile)
   * - R16
     - All eight bank pipelines claim the last free transfer or follow-on slot in one cycle.
     - lost command (minor)
     - Shared pools are claimed through one allocator per cycle or split per bank.
     - event ``test_eight_banks_claim``, ``test_transfer_slots_and_commands``, ``test_follow_entries``
   * - R17
     - A remote store times out and frees its line guard. A newer store to that line overtakes it while the
       old one is still in the network.
     - wrong order (minor)
     - The specification states that after a timeout the line's remote order is no longer guaranteed, and
       the error log reports the timeout.
     - NI-out ``test_core_ops`` (timeouts, late replies dropped); four-tile ``RemoteFaultsAndTimeouts``
   * - R18
     - A line is not cached and memory holds 0. The core issues a load of a word and then a store of 1 to it.
       The load misses and waits for its MSHR; the store merges into the same MSHR and completes. The refill
       installs the line with 1 and the replayed load returns 1 instead of 0.
     - data corruption
     - A store that finds a load of its line waiting in the MSHR is nacked until the fill, and the nack takes
       the younger ops of the bank in X and T1 with it. The load is answered from the line buffer before the
       fill.
     - miss unit ``LoadBeforeStore``; MS-3, cache top ``LoadThenStore``
   * - R19
     - A dirty victim is copied out in two row reads. Between them a core store to row 0 still finds DIRTY,
       hits and completes; the tag is then replaced and memory receives the old row. A clean and the
       reconfiguration walk have the same gap.
     - data corruption
     - The victim becomes EVICTING in the T2 of the miss that chooses it, before its first row read, and core
       ops that find an EVICTING line are nacked until it is replaced. A clean marks its DIRTY line EVICTING
       in its own op the same way, and so does a lock op of the reconfiguration walk that finds a DIRTY line.
     - miss unit ``RandomEvictions`` (random stores racing copy-outs of dirty victims, then every line read
       back), ``Maintenance`` and ``WalkWritesBack``; MS-4, cache top
       ``StoreDuringCopyOut``
   * - R20
     - Tile A pulls data from B into C, with the ack address on C. The READ carried A's own incarnation, B
       echoes it, and C drops every RDATA because its incarnation differs. If the two happen to match after
       C resets, an old reply is taken instead.
     - lost data
     - A request carries the incarnation of the tile that receives its reply, from a per-tile table software
       writes after resets; replies echo it and parked reads keep it.
     - ``scn_msg`` model; NI-out ``test_incarnation``; four-tile ``ThirdTileIncarnation``
   * - R21
     - A tile resets with a refill read outstanding on the memory port. Memory still returns those beats, and
       a new miss that reuses the ID takes them as its line. A write burst cut after its address makes memory
       take the next burst's data as its missing beats.
     - data corruption
     - The memory port gets a reset of its own (``mem_rst_ni``), asserted only with the system reset. An
       isolator in the cache build, on that reset, holds AW, AR and W in register slices that the tile's
       reset does not clear, completes cut write bursts with zero strobes, and takes and discards old
       responses before a new address passes.
     - MS-5, cache top ``ResetMidMiss``, ``DramTransferReset``; isolator ``RandomResets``,
       ``ResetWithAddressHeld``
   * - R22
     - A counter holds -64. An ACK of 64 bytes is granted, and one cycle later a control alias store that
       makes the line SCRATCHPAD. The store is in T2 while the add is in D1, sees no pending fire and frees the
       slot; the add then fires the freed slot, so the notification is lost or sent by another counter.
     - wrong result
     - A counter op in D1 or D2 counts as busy for its slot, so a store or walk leaving COUNTER waits until the
       zero test is done.
     - ``scn_pipe`` model; event ``test_busy_adds_in_flight``; tag pipe ``counter_leave_busy``
   * - R23
     - A scratchpad word has two flipped bits. A core store of one byte of it merges with the seven bad bytes
       and is written back with valid check bits, so later loads return wrong data with OKAY and no scrub can
       find it. A counter add does the same to a counter value.
     - data corruption
     - A read-modify-write that meets an uncorrectable word answers an error and writes the word back with
       check bits that stay uncorrectable, unless the op overwrites all eight bytes. It is logged.
     - data bank ``test_ecc_double``; ``scn_pipe`` model
   * - R24
     - Maintenance by address looks only at the tags of its set. A store to a missing line merges into its MSHR
       and answers OKAY; a clean of the line finds no way with its tag and reports DONE; a DRAM transfer from
       the line then reads memory's old data. A dirty line evicted and still waiting for its write response, or
       a line whose refill is out and then invalidated, meets the same gap.
     - data corruption
     - A maintenance op by address also compares its line with the bank's two MSHRs and its write-back line in
       T2. On a match it is answered error and the maintenance engine sends it again until the fill is done or
       the write-back has its response, so DONE reflects the line as the fill left it.
     - miss unit ``MaintenanceMeetsMiss`` (three cases, writes answered 300 cycles after their data); it failed
       before the fix
   * - R25
     - T2 decides merges against a registered view of the MSHRs while the miss unit closes an MSHR on its own.
       A store that merges in the closing cycle could be lost or left CLEAN, and a load that joins then could
       never be answered.
     - data corruption, hang
     - Not a fault of the design: T2 reads the MSHR registers directly, a claim is written at the end of its
       cycle, the open flag falls one cycle after the last beat, and the fill reads the buffer only once the
       MSHR is closed. The interface states that a beat decided before the close merges or waits and one
       decided after it is retried.
     - miss unit ``MergeAroundClose`` (ops in every cycle from 14 before to 7 after the last beat); checker
       ``a_fill_closed``
   * - R26
     - The documents did not say which of the two fill ops makes the line valid. If the first did, a replayed
       load of row 1 granted between them would return the victim's row 1.
     - data corruption
     - Not a fault of the design: the fill of row 0 writes data only, and the fill of row 1 follows it through
       the same queue and alone writes the state. The interface says so.
     - miss unit ``LoadAroundFill`` (loads of row 1 in every cycle around the fill)
   * - R27
     - A DIRTY line holding an uncorrectable word is evicted and written back with all strobes, so memory takes
       the bad word as data and a later refill returns it with OKAY.
     - data corruption
     - A row whose copy-out read is uncorrectable is written with no strobes, so memory keeps its older copy of
       that row, and the bank reports the word. The rule works per row, so the good dirty words of that row are
       lost too (a known issue).
     - miss unit ``PoisonedWriteBack``; it failed before the fix
   * - R28
     - Stores miss on a line and merge into its MSHR, each answered OKAY. The refill then gets an error
       response, the line is not installed and the MSHR is freed, so the acknowledged bytes are gone.
     - data corruption
     - A refill that fails with merged stores writes them to memory under their byte mask as one line write
       with the bank's store ID, and the MSHR stays busy until its response. A write that also fails loses
       them, and only the error log shows it.
     - MS-8, cache top ``RefillErrorKeepsStores``, ``CachedRandomShort``
   * - R29
     - A lock walk meets a DIRTY line, writes it back and is refused; a core store replayed in the meantime
       makes the line DIRTY again before the walk retries, for as long as the core keeps storing, so the lock
       never ends.
     - hang
     - The write-back started by a lock op leaves the line INVALID. Allocation into the way is blocked, so the
       next store misses into another way and the retried lock op locks.
     - miss unit ``LockWhileStoring`` (stores every 8 cycles; the lock ends within 400 cycles); it failed
       before the fix
   * - R30
     - Software recovers from an aborted lock by committing the entry and unlocking it, but an unlock op was
       specified only for locked lines, and the architecture still said there was no abort.
     - data corruption
     - Not a fault of the design: an unlock op leaves a line that is not locked as it is, and the abort lifts
       the allocation block. The architecture now describes the abort and the interface states what the unlock
       does to other lines.
     - miss unit ``UnlockAfterAbort``, ``RandomEvictions``; reconfiguration ``abort_stuck_walk``
   * - R31
     - The interface and the models said beats to other lines go on while a core beat is retried, but the
       design holds every younger core beat of the bank, for about 150 cycles when the beat waits for an MSHR.
     - minor
     - The documents take the design's rule: a retried core beat holds every younger core beat of its bank. The
       models note says the model releases only the nacked line's ops.
     - miss unit ``RetryHoldsBank``
   * - R32
     - A 64 KiB DRAM transfer into the own scratchpad loops every 256-byte packet back as nine flits, and its
       ACK add competes for NI-in's one bank port, so the path's ceiling is 28.44 bytes per cycle and the
       figure falls below 28.
     - target missed
     - Request rows win NI-in's bank port, and a reply op takes it after losing 10 slots, which raised the
       figure from 25.6 to 27.3 bytes per cycle. DRAM data bound for the own scratchpad is now written from
       NI-out's read buffer through its own bank port as each burst returns, and never enters the link.
     - cache top ``DramToScratchpad64KiB`` (30.8 bytes per cycle); NI-out ``test_ni_out_dma``
   * - R33
     - The streaming figures did not say over which cycles a rate is taken, so buffered bytes could count as
       delivered.
     - minor
     - The Figures section states the window of each streaming figure, and the DRAM test also reports the rate
       from the fire to the counter read at zero.
     - four-tile ``Rdma64KiB``, cache top ``DramToScratchpad64KiB``
   * - R34
     - A DRAM-space READ sent to a tile was malformed by one rule, served by another and denied by a third, so
       an spm tile's counter might never reach zero.
     - hang
     - The memory tile is a memory-system node outside the block. A tile of either build answers a request for
       DRAM space as a denied access with a failure reply, and drops and logs a reply for DRAM space.
     - NI-in ``stale_poison_and_malformed``; spm top ``SpmDramThroughMemoryTile`` with the testbench's memory
       tile
   * - R35
     - A cache tile acting as memory tile would serve DRAM READs through NI-in's two read buffers at about 3
       bytes per cycle, with no memory IDs left for them.
     - target missed
     - Resolved with R34: the memory tile is outside the block, so its rate is the memory tile's. The spm
       build's stream through the testbench's memory tile is measured and reported, with no target.
     - spm top ``SpmDramToScratchpad64KiB`` (23.3 bytes per cycle)
   * - R36
     - With the reply output held, a queue holds an item and a delivery record waits; a core enqueue leaves a
       body write behind it; the core then makes the line SCRATCHPAD and writes its own data, and the late body
       write or delivery read meets the core's data.
     - data corruption
     - Each follow-on record names its descriptor line. A control alias store that leaves QUEUE or sets it up
       again is nacked and retried, and a walk op on the line refused and retried, while a record of the
       line waits in the bank's follow-on FIFO or in NI-in's engine, which shows it until the crossbar takes
       its body write or its read is answered.
     - cache top ``QueueLeaveWithRecordsPending``; tag pipe ``queue_leave_records_pending``; event unit
       ``test_follow_entries``; NI-in ``queue_follow_and_refusal``
   * - R37
     - The interface said both that a full queue is not logged and that refused core beats are logged, and did
       not give a core dequeue's answer at a queue full of parked reads, nor which failure value is sent.
     - minor
     - The interface states that a full queue is not logged, that a core dequeue at a queue full of parked
       reads answers OKAY, and that the failure value is word 2 as the dequeue finds it.
     - reference model; not yet written at the top level
   * - R38
     - Moving the isolator into the tile left the documents saying the opposite and did not say what
       ``mem_rst_ni`` alone does.
     - hang
     - The port table states that ``mem_rst_ni`` is asserted with the system reset together with ``rst_ni`` and
       stays high through a reset of the tile alone; the memory port and reset sections and R21 were rewritten.
     - MS-5, cache top ``ResetMidMiss``; isolator ``RandomResets``
   * - R39
     - The isolator could accept a W beat before its address; a tile reset in that cycle would leave a beat
       with no burst to complete, which memory pairs with the next write.
     - data corruption
     - The isolator takes a write beat from the tile only while it holds the address of an unfinished burst,
       and the checker asserts the WLAST count.
     - isolator ``RandomResets``, ``ResetWithAddressHeld``
   * - R40
     - A core remote dequeue needs two replies, the ACK to the core's tile and the delivery to the response
       tile, but the header has one incarnation field; a dequeue carried by a transfer has the same problem,
       because the sender cannot tell that its WRITE lands on a dequeue word.
     - data corruption, hang
     - A packet's stamp is used for a delivery only when the response is on the packet's source tile; any other
       delivery is stamped from the queue tile's incarnation table through a second read port. A remote core
       dequeue gets its ACK once it has taken effect.
     - four-tile ``QueueDequeuesAnsweringElsewhere``, ``QueueTransferDequeueToThirdTile``, ``RandomQueueFar``
   * - R41
     - The plan did not say when a dequeue stamped at the queue's tile reads its stamp. Read when the delivery
       is sent, it carries the new incarnation of a response tile that was reset and refreshed in the table
       after the dequeue, so the delivery lands in that tile's new state.
     - data corruption
     - The stamp is read as the dequeue issues: by the core port in the cycle before a local core dequeue
       leaves for its bank, and by NI-in when a dequeue packet takes its follow-on entry. It rides in the
       op's side word into the follow-on record or the parked entry, and the engine sends what the record
       holds.
     - four-tile ``QueueStampAtDequeue``; core port ``queue_stamp``; NI-in ``queue_follow_and_refusal``; tag
       pipe ``queue_dequeues_stamped_here``
   * - R42
     - The scrubber reports with source 0x1fff, a value that a miss-unit report of domain 15 on tile 127 can
       also carry.
     - minor
     - ``ERR_SOURCE`` has a SCRUB bit, bit 13. A scrubber report carries it alone (0x2000) and every other
       report has it clear, so no requester's report can carry the scrubber's source.
     - data bank ``test_scrub_source_distinct``; tag pipe ``scrub_walk``; cache top ``EccCachedScrub``
   * - R43
     - A clean writes back a DIRTY line whose row holds one uncorrectable word. The copy-out marks the whole
       row bad, the row is sent with no strobe, and the stores that made the other three words of the row
       dirty never reach memory.
     - data corruption
     - The bank response flags each uncorrectable word of the row it read. The write-back line keeps the
       flags and sends a bad word with its eight strobes off, so only that word keeps memory's older copy.
     - miss unit ``DirtyRowWithBadWord``; cache top ``EccBadWordWriteBack``, ``EccCachedLines``
   * - R44
     - Remote op completions go ahead of miss unit answers on the core port's shared return path, and each
       completion frees a place for the next remote op. NI-out answers a remote store without
       bytes in the cycle after it issues, so such stores fill the cycles between the completions of remote
       loads, and nothing bounds how long a load answered by the miss unit waits behind the train.
     - hang
     - An answer of the miss unit that was refused stops the issue of remote ops until it is taken. At most
       four remote ops are in flight, so it is refused in at most four cycles in a row, which the
       specification states and the core port checker asserts.
     - core port ``miss_answers_bounded``; cache top ``MissAnswersUnderRemoteReads``
   * - R45
     - Traffic that never leaves a bank's queues empty, for example every requester streaming to one bank,
       gives that bank's scrubber no slot, because a check took only cycles in which no queue had a head.
       The pass synchronisation then holds every bank's scrubber, and no pass completes.
     - hang
     - A scrub request that has waited 64 cycles with bank ready and a free output credit becomes urgent:
       the bank grants no queue op until the check's half is clear of writes in flight, at most three
       cycles, and then grants the check. The interface states that a request is granted within 67 such
       cycles. The queue starvation bound grows to 47 counted cycles with four requesters and 38 with three.
     - crossbar ``scrub_passes_under_saturation`` (XB-8), which failed before the fix; crossbar checker
       ``a_scrub_bound``; ``xbar_progress`` proof, task ``scrub``
   * - R46
     - Cache build, a command with a DRAM source, a destination in the own window and its ack address on
       tile 9. The checks at the fire keep the ack address on the own tile only for a DRAM destination, so the
       command is accepted. The direct path then checks each burst's add as a store to an own-window scratchpad
       region, every add fails and is logged as a dropped reply, and the counter on tile 9 never moves. The
       same command to another tile's window, or the loopback WRITEs that came before, acknowledge tile 9.
       The direct path as built lands the data, sends tile 9 nothing and logs nothing.
     - hang
     - The checks at the fire refuse a DRAM source with an own-window destination and a nonzero ack address
       on another tile, and log the ack address, as for a DRAM destination. The transfer rules of the
       specification state it.
     - cache top ``DirectAckOnAnotherTile``, which failed before the fix
   * - R47
     - A 1 KiB transfer from DRAM into a scratchpad region of domain 3 is fired against a memory that answers
       after 1,000 cycles. While its reads are open, software unlocks the region and locks the same way and
       sets for a region of domain 7 at the same address, which zeroes the lines. When the data arrives, the
       transfer's bytes land in the domain 7 region. The design before the direct path shows it through its
       looped-back WRITEs, and the direct path as built shows it too. Its text allows it, because a burst may
       look its destinations up at its read request and keeps those entries.
     - data corruption
     - A direct burst looks up its first and last destination byte after its first beat has arrived, so a
       region locked for another owner while the read was open refuses it. Bursts with a beat in take turns
       for the lookup round robin. The direct path section of the specification states it.
     - cache top ``DirectRegionReassigned``, which failed before the fix
   * - R48
     - The reset row of the direct path says that the adds made before a reset stay in the counter. The walk
       makes every line INVALID and frees every counter slot, so no counter is left, and a counter line locked
       again after the reset starts from zeroed rows.
     - minor
     - The reset row says that the walk makes destination and counter lines INVALID like every line, and
       that no add of a burst cut by the reset reaches a counter made after it.
     - cache top ``DirectResetMidTransfer``
   * - R49
     - The direct path section says that a burst's writes meet their line as a WRITE packet would, and then
       refuses every row of a QUEUE descriptor. A one-row WRITE packet lands in row 1 and in words 2 and 3 of a
       descriptor, so a transfer onto row 1 has two outcomes in the text.
     - minor
     - The direct path section states that, unlike a WRITE packet, a direct write is refused by every row of a
       QUEUE descriptor, because the direct path never enqueues or dequeues.
     - cache top ``DirectQueueDescriptorRow``
   * - R50
     - A direct burst into a region that its owner may write locally but not remotely passes the fire check,
       fails its lookup, and NI-out reports a remote access error. The error log's REMOTE_ACCESS class takes
       no report from NI-out, so the report would be counted with no address or source captured. The bound
       error log checker stops the run at the first such report, and a write that a QUEUE descriptor
       refuses does the same.
     - wrong result
     - The REMOTE_ACCESS class captures reports from NI-out, with the source {NI-out, own tile, owner domain}
       that NI-out gives. REPLY_DROPPED, which NI-out raises for a denied counter add, captures them too.
     - cache top ``DirectDeniedDestination``, ``DirectQueueDescriptorRow``, which failed before the fix
   * - R51
     - A load misses into way 0 of a set, which the miss reserves as EVICTING. While the refill is out,
       way 0's tag entry turns uncorrectable, and a reconfiguration walk unlocks way 0. The decode rewrites
       any uncorrectable entry a walk op meets, so way 0 becomes INVALID (a lock would make it SCRATCHPAD).
       A second miss in the set then takes way 0 as its empty victim, two MSHRs own one way, and each fill
       writes its line over the other's.
     - data corruption
     - The MSHR view and the write-back line tell T2 which way of which set they hold. A lock or unlock op
       that finds an uncorrectable entry on such a way is refused and retried, and rewrites the entry only
       once the miss unit has let the way go. The interface specification states it under Where requests
       meet.
     - miss unit ``PoisonedWayUnderRefill``, which failed before the fix; tag pipe ``walk_meets_held_way``;
       ``miss_ownership`` proof, task ``poison`` (5 cycles), which failed before the fix
   * - R52
     - A 1 KiB transfer from DRAM into a scratchpad region of domain 3 has its bursts checked, and the memory
       holds their later beats for 1,000 cycles. Software unlocks the region and locks the same way and sets
       for domain 7, whose walk zeroes the lines. The remaining rows of the checked bursts then land in the
       domain 7 lines. A WRITE or RDATA packet whose data flits the network holds back after its head does
       the same, as does a core store whose data the core sends late. The lookup after the first beat (R47)
       only shortens the window of a burst.
     - data corruption
     - The region table keeps an epoch, which every lookup takes. The core port, NI-in and NI-out each report
       per epoch whether a write they looked up has not yet been answered by its bank. An unlock flips the
       epoch with the removal of its entry, and a lock at its start, and the walk sends its first line op
       only once no write of the earlier epoch is unanswered. The reconfiguration section of the
       specification states the rule and its bound.
     - reconfiguration ``walk_waits_for_looked_up_writes``, ``abort_while_writes_pending``; NI-in
       ``unlanded_writes_by_epoch``; NI-out ``test_dram_direct_unlanded_by_epoch``; core port
       ``unlanded_stores_by_epoch``, all of which failed before the fix; region table ``fence_epochs``;
       reconfiguration checker ``a_no_op_over_pending_access``; cache top tests not yet written
   * - R53
     - A core load from a scratchpad region of domain 3 waits in the core port's lookup stage behind a full
       bank queue, an NI-in READ of the region waits for a read slot after its head, and an RDMA from the
       region has its next packet scheduled while the row buffer is full. Software unlocks the region and
       locks the same way and sets for domain 7, whose walk starts at once, because R52 waits for writes
       only, and software then fills the lines. The load, the READ's rows and the packet's rows then read
       the domain 7 lines and return them to domain 3 or send them to another tile.
     - data leak
     - Reads are counted like writes, per epoch from their lookup until their bank answers: core loads to a
       scratchpad region in the core port's count, READ jobs in NI-in's job table, and in NI-out each
       local source from its lookup through the source queue to its row answers and each drained counter
       line until its rows are back. The reconfiguration section of the specification states the rule for
       every access.
     - core port ``unlanded_loads_by_epoch``; NI-in ``unlanded_reads_by_epoch``; NI-out
       ``test_source_unlanded_by_epoch``, all of which failed before the fix; reconfiguration checker
       ``a_no_op_over_pending_access``; cache top tests not yet written
   * - R54
     - In the spm build, which has no walk, a peer's 256-byte WRITE into a scratchpad region of domain 3 is
       looked up at its head, and the network holds back its later data flits. Software commits the entry
       for domain 7 and zeroes the lines as domain 7. The held rows then land in the zeroed lines, and
       nothing tells software how long to wait. A core store waiting for its write data, a direct burst, or
       a transfer source reading the lines does the same in either build. A second commit while the first
       one's accesses are unanswered would flip the epoch onto them, and a register commit between an
       unlock's settle and its removal would flip it under the walk.
     - data corruption
     - Every commit asks the region table for an epoch flip. The table flips only while the other epoch
       has no unanswered access and otherwise keeps the flip pending, so the lookups made meanwhile are
       waited for too. ``ART_COMMIT.DRAINING`` reads the pending flip or an unanswered access of the earlier
       epoch, and the walk waits on the same flag. The specification gives the rule and a driver sequence
       for handing a region to a new owner.
     - spm top ``SpmHandoverMidNetworkWrite`` and region table ``fence_epochs``, ``commit_drain``, which
       failed before the fix; register block ``commit_draining``; cache top
       ``RelockCommitInWaitMidNetworkWrite``; region table checker ``a_flip_on_empty_epoch``,
       ``a_commit_flips_or_waits``; reconfiguration checker ``a_no_op_over_pending_access``
   * - R55
     - Four stores merge into an MSHR's line buffer and answer OKAY, and a load of the line waits in it.
       While the refill is out, the victim way's tag entry turns uncorrectable. The fill writes both rows and
       the DIRTY state but keeps the entry uncorrectable, and a lock walk over the way, refused until the
       MSHR is free (R51), then rewrites the entry as SCRATCHPAD. The stored bytes are then in no line and
       not in memory, and only ECC_UNCORRECTED in the error log shows it.
     - data corruption
     - The fill of row 1 writes the whole entry from the MSHR's tag, so T2 clears the way's poison flag for
       that write and the line is installed under a good entry with its merged stores. R51 keeps every other
       op from changing the way until then, so the MSHR's tag is the entry's true content. Fill and
       copy-out ops log a bad entry at their line's address. The Memory beats section of the specification
       states the rule.
     - miss unit ``StoresOverPoisonedRefill``, cache top ``EccStoresOverPoisonedRefill`` and tag pipe
       ``fill_rewrites_bad_entry``, which failed before the fix; cache top ``EccLockOverPoisonedRefill``; tag
       pipe checker ``a_fill_entry_good``; miss slice checker ``a_fill_keeps_stores``,
       ``a_release_keeps_stores``; ``miss_ownership`` proof, all tasks
   * - R56
     - A miss slice's bank op waits for the crossbar while the miss unit's requester queue for its bank is
       full. Another slice raises a request, and the round-robin bank-op arbiter, which chose again in every
       cycle, gives the grant to it. The request on the crossbar port then changes bank and payload while
       valid is high and ready low, which the crossbar takes to be a new request.
     - protocol
     - The miss unit's arbiters keep a grant that was not taken for as long as its requester still asks, and
       move past the winner only once it is taken. The bank-op, read-address, write-address and answer
       arbiters share the module.
     - cache top ``CachedRandomLong`` seeds 21 and 22 (``make test-slow``), which stopped on the crossbar
       checker's ``a_request_held`` before the fix; crossbar checker ``a_request_held``
   * - R57
     - A counter line of a scratchpad region has pending fires, or an add looked up before the unlock is
       still in flight and makes the line fire during the walk's wait. The unlock removes the active entry
       first. The notifier's drain then looks the line up, finds no active entry and reports
       COMMAND_REFUSED. The slot is freed, the walk's op on the line succeeds, and the notification of that
       zero crossing is never sent.
     - wrong result
     - The reconfiguration unit keeps the entry its unlock removed, with its index, from the removal until
       the next walk starts, an abort included, and hands it to the region table. The table compares it
       with NI-out's lookups that the notifier marks as a drain's lookup of its counter line, and when no
       active entry matches, answers with the removed entry, whose owner and way the drain then reads the
       line with. Lookups of notification addresses and of every other access never match it. The rule is
       in Reconfiguration and maintenance of the specification.
     - region table ``removed_entry_drains``, ``random_drains_over_removed``; reconfiguration
       ``removed_entry_for_drains``; network output ``test_drains_after_unlock``; region table checker
       ``a_removed_for_drains_only``, ``a_removed_drain_answered``, ``a_removed_result``; reconfiguration
       checker ``a_removed_by_unlock``, ``a_removed_until_start``, ``a_removed_ends_at_start``; cache top
       ``UnlockWaitsForFires``
   * - C1
     - Tile A holds a line MODIFIED, and the home probes it for tile B's GETM. The probe slot finds the
       write-back line empty, then a victim choice copies the line out and sends PUTM before the probe's
       op reaches T2. T2 finds the way EVICTING and answers not present. The home grants B the old DRAM
       data, A's PUTM then arrives stale, and A's stores are lost.
     - data corruption
     - The probe op compares the tag and the bank's write-back line in the same T2 cycle. A line found in
       the write-back line answers with its data and counts as dropped, and a copy-out that has not
       finished sends the op again, so a dirty line never answers not present.
     - ``scn_coh_msg`` model; COH-2 (not yet written)
   * - C2
     - The memory tile is reset alone and its directory comes back empty. Tile A then cleans a MODIFIED
       line, and its PUTM finds no entry and is dropped as stale. In another run tile B's GETS, taken in
       the first cycle after the reset, is granted E while A still holds the line MODIFIED.
     - data corruption
     - The home leaves reset in recovery mode. There GETS and GETM get a failure DATA, DMA READ and WRITE
       get failure replies, and a PUTM that finds no entry is written to DRAM. Software ends the mode once
       ``REMOTE_TIMEOUT`` has passed, every tile has cleaned and invalidated its coherent lines, and the
       home has a new incarnation.
     - memory tile bench ``RecoveryMode``, ``ResetInTraffic``; COH-9 (four-tile test not yet written)
   * - C3
     - Tile A evicts a MODIFIED line, and its PUTM waits in the request class. A is reset, and its new
       GETM of the line overtakes the PUTM and is granted M. The old PUTM then matches the entry owned by
       A, writes old data to DRAM and empties the entry, and tile B's GETS is granted E: two owners.
     - data corruption
     - An owned entry keeps the incarnation of the GETS or GETM that made it, and a PUTM counts as the
       owner's only when its incarnation matches. Any other PUTM is stale: it gets PUT_ACK and its data is
       dropped.
     - ``scn_coh_msg`` model; memory tile bench ``PutmDecisions``; home entries and directory pipeline
       ``incarnations``; COH-3 (four-tile test not yet written)
   * - C4
     - ``UNBLOCK_TIMEOUT`` set to one network latency closes a live transaction. A chained GETM probes
       tile A before A has installed its E line, gets not present, and A then stores to the line: two
       writers. In another run a probe sent again after ``PROBE_TIMEOUT`` reaches A late, after A has got
       the line back MODIFIED, and invalidates the newer data.
     - data corruption
     - Both timeouts must exceed the worst round trip: the network's worst latency both ways plus the
       tile's stated bounds from a probe to its PROBE_ACK and from DATA to UNBLOCK. Every timeout is logged
       as an error. A probe that times out counts as answered not present and is never sent again.
     - the coherence specification, Timeouts; ``scn_coh_msg`` model (a probe lost to a tile reset, and its
       case of a probe timed out early); memory tile bench ``ProbeTimeout``, ``UnblockTimeout``; COH-8
       (four-tile test not yet written)
   * - C5
     - A GETM's directory eviction makes the victim line busy, but the chain lookup compares only each
       entry's own line. Tile C's GETS of the victim line then starts beside the eviction and ends with
       the line untracked. With a single chain link, a transaction with successors on both its line and
       its victim line can start only one of them, and the other never starts.
     - data corruption, hang
     - A transaction entry has a victim-line field, which the chain lookup compares as well as its line,
       and a second chain link for the victim line.
     - ``scn_coh_pipe`` and ``scn_coh_msg`` models; memory tile bench ``RequestToVictimLine``; home
       entries and directory pipeline ``eviction_full_set``; COH-10 (four-tile test not yet written)
   * - C6
     - The home takes requests in arrival order from one input. Eight coherent 256-byte READs hold all 32
       entries, and an spm tile's non-coherent READs wait behind a ninth at the head, so the bypass runs
       at the coherent rate. When a tile reset makes probes wait for ``PROBE_TIMEOUT``, the whole input
       stalls for milliseconds.
     - throughput, stall
     - The memory tile interface states the head-of-line rule (Network): a request at the head that
       waits for entries or a slot holds every request behind it. The reply output takes entries and
       slots in turn at packet boundaries, and the timeout bounds count the slots' replies and bursts. The
       mixed rate is reported, not targeted.
     - memory tile bench ``BypassMixed``, which reports one figure over both kinds; the rest of COH-22
       (not yet written)
   * - C7
     - Both directions at 28 B/cycle at once need about 37 slots of 256 bytes in one shared table, and
       one two-port slot RAM would need nearly two row writes and two row reads per cycle. The link itself
       carries only 25.6 B/cycle each way when both run.
     - target missed
     - A READ pool and a WRITE pool of 24 slots, each with its own RAM. The target is each direction
       alone, and both at once are reported against the link's bound.
     - memory tile bench ``BypassReadRate``, ``BypassWriteRate``, ``BypassBothWays`` (COH-21)
   * - C8
     - Tile A holds X MODIFIED, and a directory eviction takes A's dirty X, whose DRAM write waits.
       Software takes X's region off COHERENT, and an spm tile's non-coherent WRITE of X is written and
       acknowledged first. The home's late write of A's older data then lands over it.
     - data corruption
     - A non-coherent packet waits before its DRAM access while a transaction entry names one of its
       lines as line or victim line, and the memory port keeps at most one access per line outstanding
       over entries and slots.
     - memory tile bench ``BypassHeldByEntry``; home packet slots ``EntryWriteFirst``, ``BusyLineHold``
       (COH-23)
   * - C9
     - An spm tile's 8 KiB transfer starts in a non-cacheable region that holds a COHERENT entry inside
       it. The transfer check passes on the first byte's region, and the packets in the COHERENT part
       bypass the directory and read stale DRAM under a cache's MODIFIED copy.
     - data corruption
     - Each DRAM packet's noncoherent bit comes from the region lookup of its own first byte.
     - COH-25 (not yet written)
   * - C10
     - A WRITE with ack address 0 and no core flag owes no reply, so a slot freed only when its reply
       has left is never freed. One transfer takes every slot, and the home's input stops for good.
     - hang
     - A slot, and the entries of a coherent WRITE, are freed at the write response when the WRITE owes
       no reply.
     - memory tile bench ``NoReplyWrites``; home packet slots ``SilentWrites``; the poisoned and refused
       WRITEs of COH-24 (not yet written)

Rows C1 to C5 come from a review of the directory coherence design, which is later work. Their fixes are
in the coherence specification. The memory tile's RTL is built and tested at its own bench, where the
home's side of C2 to C5 is covered. The tiles' side of the protocol is not built yet, so C1 has no RTL test
and none of the four-tile tests exists yet. Rows C6 to C10 come from a review of the non-coherent bypass at
the home. Their fixes are in the coherence specification, the memory tile interface and the architecture
note. C7 and C8 are covered at the memory tile's bench, and C6 and C10 in part. C9 is a rule of the tiles'
transfers and waits for the tile side.
