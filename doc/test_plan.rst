=========
Test plan
=========

We verify against the interface specification. One Python transaction-level model of a tile, joined with a
network model that reorders packets within a class at a set latency, gives every expected value; the tests
never take an expected value from the RTL. Tests run in cocotb with pyuvm on Verilator with assertions on.
cocotbext-axi drives the core and memory ports and cocotbext-apb the registers. Random tests use fixed
seeds, start from a random initial RAM state where the specification allows it, and apply backpressure on
every ready the testbench owns. The crossbar, the tag pipe, the data bank, the event unit, the core port,
the network input, the network output, the link, the region table, the registers, the reconfiguration
unit and the memory-port isolator each have a unit testbench under ``dv/unit``. The reference model and the network model have pytest
checks of their own (``dv/model/test_model.py``, ``dv/model/test_cached.py``, ``dv/model/test_link_tile.py``,
``dv/net/test_network.py``).

A test marked "exists" is in the suite, in the file and test function or class given; the others are
planned. "Exists" does not say that it passes: a test that fails stays in the suite and in the
known-issues list.


Unit tests
==========

Region table and registers
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - ART-1
     - lookup on all three ports: lowest index wins, size_log2 from 10 to 39, base bits below the size
       ignored, size_log2 below 10 read as 10, invalid entries never match
     - random
     - exists, ``dv/unit/art/tb_art.py`` ``random_lookups``
   * - ART-2
     - commit in the same cycle as lookups: every lookup sees the whole old or the whole new entry
     - directed
     - exists, ``dv/unit/art/tb_art.py`` ``commit_atomicity``
   * - REG-1
     - reset value of every register, PSLVERR for unmapped and unaligned offsets and for writes to
       read-only registers, byte strobes honoured, reserved bits read 0
     - directed
     - exists, ``dv/unit/csr/tb_csr.py`` ``register_map``
   * - REG-2
     - register header against the package: offsets, encodings, field widths and positions
     - static
     - exists, ``dv/unit/regs/test_regs_header.py``
   * - REG-3
     - error log: sticky bits, write 1 to clear, first error captured until the bit is cleared, counts
       saturate at their maximum, first class with its valid bit, several classes in one cycle, interrupt
       enables
     - directed
     - exists, ``dv/unit/csr/tb_csr.py`` ``error_log``
   * - REG-4
     - incarnation table read and write while the network output reads it every cycle, and the queue
       follow-on port beside it, both seeing a write of the same cycle
     - directed
     - exists, ``dv/unit/csr/tb_csr.py`` ``incarnation_table``
   * - REG-6
     - reset of the region table and of the registers under traffic, and an access in the first cycle after
     - directed
     - exists, ``dv/unit/art/tb_art.py`` ``reset_mid_traffic``; ``dv/unit/csr/tb_csr.py``
       ``reset_mid_traffic``
   * - REG-5
     - maintenance starts are refused while the miss unit is absent, reconfiguration starts in the spm
       build, and STATUS says so
     - directed
     - exists for the spm build, ``dv/top/tb_spm_top.py`` ``SpmAbsentUnits``
   * - REG-7
     - scrub registers: control out to every bank, rows and passes from the banks' checks and parked
       flags, finding counts from tag and data reports of one cycle, saturation, clear on any write
     - random
     - exists, ``dv/unit/csr/tb_csr.py`` ``scrub_registers``

Crossbar
--------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - XB-1
     - grant is oldest first among the heads, ties in the fixed requester order
     - random
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``random_traffic``
   * - XB-2
     - slot rule per half: no read granted three cycles after a D3 write of the same half; ops touching
       both rows
     - random, assertion
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``slot_rule_store_then_full_write``; crossbar checker
   * - XB-3
     - output credits: never more than six responses outstanding per bank, credits returned by pops and
       by nacked and dropped core ops
     - random, assertion
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``hot_bank``; crossbar checker
   * - XB-4
     - nack replay: the core issue pointer rewinds to the nacked op and the core order of each bank is kept
     - random
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``nack_keeps_core_order``
   * - XB-5
     - starvation bound: a read held by the slot rule against a stream of full writes to its half is
       granted within the architecture's bound, counted in cycles with bank ready and credit (47 with four
       requesters, 38 with three); a replayed core op is aged from its nack
     - directed
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``starvation_by_writers``; crossbar checker
   * - XB-6
     - no grant while the bank is not ready
     - directed
     - exists, crossbar checker; ``dv/unit/xbar/tb_xbar.py`` ``reset_in_traffic``
   * - XB-7
     - scrub checks asked for in every cycle take only cycles with no queue head, or an urgent slot, never
       one with a grant, and their rows count as written for the slot rule
     - random
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``scrub_yields``
   * - XB-8
     - scrub slot bound: every requester offers an op every cycle to one bank, which moves on every 1,000
       cycles, so that bank's queues never empty; every scrub request is granted within 67 counted cycles
       (checked by a scrubber model in the testbench), three passes complete at 16 sets, and the heads stay
       within their bound
     - directed
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``scrub_passes_under_saturation``; crossbar checker
       ``a_scrub_bound``
   * - XB-9
     - worst case for the starvation bound: a read behind older writers of its half from every other
       requester, core nacks and urgent scrub checks of the same half
     - directed
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``starvation_worst_case``; crossbar checker
       ``c_starvation_bound`` (CV-3)
   * - XB-THRU
     - bank throughput target at the requester ports (three requesters, random banks, 50,000 cycles)
     - target
     - exists, ``dv/unit/xbar/tb_xbar.py`` ``bank_throughput``, 50,000 cycles under ``make test-slow``
       and 10,000 under ``make test``, with every bank's scrubber on at the reset interval; measured 87.4% of
       the offered accesses completed

Bank pipeline (tag pipe and data bank)
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - BP-1
     - a core partial store and, one cycle later, a full-row write of another requester to the same row:
       the row ends with the full write's data over the store's bytes in grant order
     - directed
     - exists, ``dv/unit/data_bank/tb_data_bank.py`` ``test_partial_then_full_write``;
       ``dv/top/tb_cache_top.py`` ``PartialThenFullRow``
   * - BP-2
     - forwarding from D2 and D3 to a D1 read of the same half row, and the tag bypass for back-to-back ops
       on one set
     - random
     - exists, ``dv/unit/data_bank/tb_data_bank.py`` ``test_random_ops``; ``dv/unit/tag_pipe/tb_tag_pipe.py``
       ``back_to_back_bypass``
   * - BP-3
     - a nack in T2 with core ops of the same bank in T1 and X: all are dropped and replayed in order, other
       requesters' ops pass
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``counter_leave_busy``
   * - BP-4
     - an ACK that takes a counter to zero granted one cycle before a control alias store that leaves
       COUNTER: the store waits, the fire lands on the right slot, the slot is freed after
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``counter_leave_busy``; ``dv/unit/event/tb_event.py``
       ``test_busy_adds_in_flight``
   * - BP-5
     - a double error in a word, then a one-byte store, a counter add and a command argument into it: each
       answers uncorrectable, an add neither adds nor fires, the word stays uncorrectable on reread, and a
       full 8-byte store cleans it; a single error is returned corrected by a read without write-back and
       written back by a read-modify-write; one report per op at the word's RAM location
     - directed
     - exists, ``dv/unit/data_bank/tb_data_bank.py`` ``test_ecc_double``
   * - BP-6
     - a correctable tag error on a locked counter line: the add and the fire use the corrected slot, the
       entry is written back, the corrected count rises
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``tag_ecc_counter``
   * - BP-7
     - control alias: every locked-to-locked state change, zeroing on entering SCRATCHPAD (also from
       SCRATCHPAD), flags clear on COMMAND (also from COMMAND), COUNTER to COUNTER answered OKAY with no
       change, slot claim, a claim lost to another bank and retried, and exhaustion on COUNTER, refusal of
       states below 4, of size code 7, of stores that do not strobe exactly one whole word and of alias
       access to unlocked lines
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``alias_transitions``, ``queue_size_code_refused``;
       ``dv/unit/core_port/tb_core_port.py`` ``alias_queue_size_code``; ``dv/top/tb_cache_top.py``
       ``ControlAlias``, ``AliasQueueCodeSeven``; ``dv/top/tb_spm_top.py`` ``SpmAliasQueueCodeSeven``
   * - BP-8
     - command line: arguments in every order, four in one 32-byte store, partial argument stores, a store
       again after the fire, fire with no transfer slot (nack and retry)
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``command_reverse``; ``dv/unit/data_bank/tb_data_bank.py``
       ``test_command_capture``; ``dv/top/tb_cache_top.py`` ``CommandArguments``
   * - BP-9
     - counter line: value adds with wrap, set without fire, value and set in one store refused, partial
       value store refused, fire exactly on each crossing to zero, by a core store, by an ACK and by either
       added right behind the other
     - random
     - exists, ``dv/unit/data_bank/tb_data_bank.py`` ``test_counter_zero_crossing``,
       ``test_crossing_by_requester``; ``dv/top/tb_cache_top.py`` ``CounterRules``
   * - BP-10
     - initialisation walk in both builds: every set written, ready low until done
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``init_walk``; ``dv/unit/data_bank/tb_data_bank.py``
       ``test_zero_walk``
   * - BP-11
     - random single and double errors in data and tags under random traffic against the model
     - random
     - exists for tag entries with scrub checks, ``dv/unit/tag_pipe/tb_tag_pipe.py``
       ``scrub_random_traffic``, and for data rows, ``dv/unit/data_bank/tb_data_bank.py``
       ``test_scrub_under_traffic``
   * - BP-12
     - scrub walk of an idle bank: every row visited in order, each correctable tag entry rewritten and
       reported once, a poisoned entry reported once a pass and left uncorrectable, the interval kept,
       nothing asked for while disabled
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``scrub_walk``, ``scrub_interval``; scrubber checker
   * - BP-13
     - scrub checks in the data bank: a corrected row written back and restored bit for bit, a row with an
       uncorrectable word left as it is, a row with both written back with the bad word still bad, no
       response pushed, reports with the scrubber's source; on tile 127 a miss-unit read of domain 15
       and a scrub check report sources that differ in the scrub bit alone
     - directed
     - exists, ``dv/unit/data_bank/tb_data_bank.py`` ``test_scrub_repairs``, ``test_scrub_keeps_poison``,
       ``test_scrub_source_distinct``; data bank checker
   * - BP-14
     - core ops refused at their line (both queue words in one store, part of a queue word, a dequeue
       answering to DRAM space, a control alias store naming a state below 4 or leaving QUEUE with reads
       parked): one local access report each at the beat's address with the access's domain, also for a
       privileged access of another domain whose first strobe lies above its beat address; a full queue and
       a nacked op that retries report nothing; slot exhaustion reported at the beat's alias address
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``refusals_logged``, ``slots_exhausted_at_beat``;
       ``dv/top/tb_queue_top.py`` ``QueueWordRules``, ``QueueLeave``; ``dv/top/tb_cache_top.py``
       ``SlotsExhaustedAtBeat``; ``dv/top/tb_spm_top.py`` ``SpmSlotsExhaustedAtBeat``
   * - BP-15
     - dequeue stamps: a local core dequeue answering to another tile and core remote dequeues answering to
       their source, to another tile and to the queue's tile park with the stamp the Queue section names;
       a core remote dequeue with an ack address is refused
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``queue_dequeues_stamped_here``
   * - BP-16
     - lock and unlock ops on uncorrectable tag entries: in the cache build a way that an MSHR or the
       write-back line holds in its set is refused and stays uncorrectable, every other way is rewritten
       (SCRATCHPAD or INVALID); in the spm build every way is rewritten
     - directed
     - exists, ``dv/unit/tag_pipe/tb_tag_pipe.py`` ``walk_meets_held_way``

Event unit
----------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - EV-CLAIM
     - all eight banks claim the last transfer slot and the last counter slot in one cycle: exactly as many
       grants as free slots
     - directed
     - exists, ``dv/unit/event/tb_event.py`` ``test_eight_banks_claim``, ``test_transfer_slots_and_commands``
   * - EV-2
     - counter slots: claim, free, busy while pending fires, drain or an add in D1 or D2
     - random
     - exists, ``dv/unit/event/tb_event.py`` ``test_busy_adds_in_flight``, ``test_fires_one_slot``,
       ``test_random_with_reset``
   * - EV-3
     - pending-fire count saturation and the overflow report
     - directed
     - exists, ``dv/unit/event/tb_event.py`` ``test_fire_overflow``; at the top, TOP-FIRE-OVERFLOW
   * - EV-4
     - pending slots drained in rotating order, one notification drain per fire
     - directed
     - exists, ``dv/unit/event/tb_event.py`` ``test_drain_order``

Core port
---------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - CP-1
     - INCR bursts of 1 to 256 beats, WRAP of 2, 4, 8 and 16, every AxSIZE, unaligned starts, sparse strobes,
       write beats with no strobe set
     - random
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``sizes_and_strobes``, ``wrap_bursts``,
       ``longest_bursts_and_empty_strobes``;
       ``dv/top/tb_cache_top.py`` ``ScratchpadSizesAndBursts``, ``NarrowWrapAndStrobes``
   * - CP-2
     - FIXED bursts, 4 KiB crossings, illegal WRAP and AxSIZE answer SLVERR with no effect and are logged,
       also to a non-cacheable DRAM region; exclusive reads answer OKAY, exclusive writes OKAY with no effect
     - directed
     - exists for the refused bursts, ``dv/unit/core_port/tb_core_port.py`` ``burst_errors``,
       ``refused_bursts_uncached_dram``, ``dv/unit/core_port/tb_core_port_spm.py``
       ``refused_bursts_uncached_dram_spm``;
       ``dv/top/tb_cache_top.py`` ``FixedAndIllegalBursts``; ``dv/top/tb_cache_memory.py``
       ``IllegalBurstsToDram``; for exclusive accesses at the top,
       ``dv/top/tb_cache_top.py`` ``ScratchpadSizesAndBursts`` (one exclusive write and read of a row)
   * - CP-3
     - per-ID response order across banks; bursts issued in address handshake order across both channels,
       a write first when both handshake in one cycle, a write burst waiting for its data holding later
       bursts; write visible to a later read
     - random
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``id_order_random``, ``read_after_write_order``;
       ``dv/top/tb_cache_top.py`` ``ManyIdsInFlight``, ``SameLineOrder``
   * - CP-4
     - permission matrix: privileged and unprivileged, owner match and mismatch, read and write bits, kinds,
       own-window rule, no match
     - random
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``protection``; ``dv/top/tb_cache_top.py``
       ``ProtectionFaults``
   * - CP-5
     - hit latency at the port, accesses held through reset and taken in the first cycle after, reset with
       bursts in flight
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``hit_latency``, ``first_cycle_after_init``,
       ``reset_in_traffic``
   * - CP-6
     - paths by matched entry: remote window beats to the network output, cached DRAM beats issued,
       non-cacheable DRAM beats refused; a remote beat without a ready network output holds later beats
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``remote_and_dram``, ``remote_waits_without_ni``
   * - CP-7
     - region table commits while a beat waits for its bank: its request stays valid and it completes
       under the entry it matched, the next beat sees the new entry (removed: SLVERR, logged, no bank op;
       moved: the new way), and commits during a burst change nothing for a region they leave alone
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``table_change_while_waiting``
   * - CP-8
     - remote op completions on the shared return path in every cycle while loads wait for the miss unit:
       each miss unit answer is refused in at most four cycles in a row, every load returns its data; at the
       top, held RDATAs and remote stores without bytes make a train of completions that meets a refill's
       answers at every phase
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``miss_answers_bounded``; ``dv/top/tb_return_path.py``
       ``MissAnswersUnderRemoteReads``; the core port checker asserts the bound
   * - CP-SPM
     - spm build: cacheable and non-cacheable DRAM beats become remote ops, one a line, and DRAM without a
       region or permission answers SLVERR with a log entry
     - directed
     - exists, ``dv/unit/core_port/tb_core_port_spm.py`` ``dram_beats_to_ni_out``, ``dram_faults``
   * - CA-QUEUE-END
     - entering QUEUE with a body that ends exactly at the region end is accepted, one line later is refused,
       at every size code
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``control_alias`` (refused case);
       ``dv/top/tb_queue_top.py`` ``QueueAtRegionEnd``

Network interface
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - NOC-1
     - credits: output starts at zero, never sends without credit, eight credits per class returned after
       reset, classes independent
     - directed, assertion
     - exists, ``dv/unit/noc_if/tb_noc_if.py`` ``test_credits_after_reset``, ``test_class_independence``
   * - NOC-2
     - own-tile loopback with the same checks as received packets
     - directed
     - exists, ``dv/unit/noc_if/tb_noc_if.py`` ``test_random_traffic``, ``test_class_independence``
   * - NOC-3
     - one flit a cycle each way; resets cutting packets on all four streams and a flit in the first open
       cycle
     - directed
     - exists, ``dv/unit/noc_if/tb_noc_if.py`` ``test_link_rate``, ``test_reset_mid_packet``
   * - NI-1
     - every malformed case of the specification is drained to its tail, dropped and logged, with the
       next packet served normally
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``stale_poison_and_malformed``
   * - NI-2
     - poison on the head, on one data flit and on a network-made tail: failure ACK, no credit for RDATA,
       log
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``stale_poison_and_malformed``, ``reset_mid_packet``
   * - NI-3
     - stale incarnation on ACK and RDATA, late core reply after a timeout, also thousands of cycles late
       behind more than 32 later ops of its guard, and an op refused while every generation of its guard
       waits for a late reply; late replies reordered, repeated and lost over several guards, across a reset
       of the own tile or of the memory tile, and with ``REMOTE_TIMEOUT`` changed between ops and while an
       op waits
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``stale_poison_and_malformed``; ``dv/unit/ni_out/tb_ni_out.py``
       ``test_core_ops``, ``test_core_replies_far_late``, ``test_core_timeout_changed``,
       ``test_core_timer_stops``; ``dv/top/tb_remote_timeouts.py``
       ``CacheLateReadsAfterTimeout``, ``CacheLateAcksAfterTimeout``, ``CacheRepliesAfterAllOps`` and their
       spm forms; ``dv/top/tb_late_replies.py`` ``CacheGuardsRunOutAndFreed``,
       ``CacheLateRepliesAcrossOwnReset``, ``CacheTimeoutLoweredWhileWaiting``,
       ``SpmDramMixedLateness``, ``SpmDramMemoryTileResetAndTimeouts``, ``SpmDramReplyMeetsTimeout``;
       ``dv/top/tb_timeout_writes.py``, register lowered, raised and zeroed while ops wait, both builds
   * - NI-4
     - reply landing rules: replies to COMMAND or QUEUE lines, to no region and to a denied region are
       dropped and credit nothing
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``stale_poison_and_malformed``
   * - NI-REFUSE
     - command refusal: remote source with destination and ack on different tiles, DRAM to DRAM, remote to
       DRAM, size 0, bits above a field, failed checks
     - directed
     - exists, ``dv/unit/ni_out/tb_ni_out.py`` ``test_transfers_random``
   * - NI-5
     - packetizing: byte-granular transfers at every alignment, no packet crosses a 256-byte boundary, bytes
       acknowledged exactly once
     - random
     - exists, ``dv/unit/ni_out/tb_ni_out.py`` ``test_transfers_random``
   * - NI-6
     - WRITEs at every alignment with and without ack and core flag, READs waiting for reply space while
       replies land, ACKs, failure ACKs and RDATAs into counters, core replies, random mixes
     - random
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``write_cut_through_and_ack``,
       ``read_reply_space_under_backpressure``, ``counters_and_rdata``, ``core_replies``, ``random_mix``
   * - NI-7
     - flit count mismatch, a head bit inside a packet, a non-head flit where a head is expected, a poisoned
       head, a failure RDATA with a wrong flit count; one report per packet in the stated precedence
     - directed
     - exists at the link of a tile among four, ``dv/system/tb_network_paths.py``
       ``MalformedAndPoisonedPackets`` (ten malformed kinds, a failure RDATA with a wrong flit count among
       them, a poisoned head and a poisoned data flit) and ``LinkFramingErrors`` (a flit without a head, a
       head inside a packet)
   * - NI-8
     - a READ of uncorrectable rows poisons exactly the flits that hold their bytes; a WRITE over an
       uncorrectable word gets a failure ACK
     - directed
     - exists for the READ, ``dv/unit/ni_in/tb_ni_in.py`` ``read_of_uncorrectable_rows``, and for the WRITE
       at the top level, TOP-ECC-WRITE
   * - NI-9
     - network input reset with packets half taken, and a packet in the first cycle after; network output
       reset cutting transfers, and a command in the first cycle after
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``reset_mid_packet``; ``dv/unit/ni_out/tb_ni_out.py``
       ``test_reset_mid_transfer``
   * - NI-10
     - network output: all 64 transfer slots busy with round robin at packet boundaries, notifications with
       zero to four addresses, core remote ops with timeouts, incarnation stamps
     - random
     - exists, ``dv/unit/ni_out/tb_ni_out.py`` ``test_all_slots``, ``test_notifications``,
       ``test_core_ops``, ``test_incarnation``
   * - NI-11
     - unit shares of the link rate and latency targets: back-to-back 256-byte WRITEs land one flit a
       cycle, a 64 KiB local source leaves with no idle cycle, cycles of each direction's part of the
       remote write
     - target
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``write_at_link_rate``, ``remote_write_latency``;
       ``dv/unit/ni_out/tb_ni_out.py`` ``test_throughput``, ``test_latency``
   * - NI-12
     - queue follow-on work: body writes and deliveries, entries and deliveries stamped here from the own
       incarnation or from the table, the side word of a queue write (source tile, core flag, ack address,
       incarnation)
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``queue_follow_and_refusal``
   * - NI-DMA-1
     - DRAM sources and destinations of the cache build against a memory on the burst interface with
       150-cycle reads and random ready on AR, AW and W, mixed with local transfers and every DRAM refusal;
       bursts end at 512-byte boundaries, write strobes cover exactly each packet, counter adds after BRESP
     - random
     - exists, ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_random``
   * - NI-DMA-2
     - error responses on read beats and write bursts, uncorrectable source rows of DRAM writes: poisoned
       flits, failure adds, one log entry per failed burst
     - directed
     - exists, ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_errors``
   * - NI-DMA-3
     - sixteen 512-byte read bursts in flight, and the unit share of the DRAM-to-scratchpad figure (payload
       bytes per cycle on the request output from a 150-cycle memory)
     - target
     - exists, ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_bursts_in_flight``,
       ``test_dram_to_scratchpad_rate``; measured 28.3 bytes per cycle
   * - NI-DMA-4
     - reset with read and write bursts outstanding, then new DRAM transfers
     - directed
     - exists, ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_reset_mid_transfer``
   * - NI-DMA-5
     - five DRAM-source transfers, more than the burst reader takes, and a local transfer behind them that
       finishes before the first DRAM one
     - directed
     - exists, ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_jobs_wait_alone``
   * - NI-SPM-1
     - spm build: DRAM sources pulled from and DRAM destinations written to the memory tile, refusals, core
       DRAM ops sent to the memory tile
     - random
     - exists, ``dv/unit/ni_out/tb_ni_out_spm.py`` ``test_spm_dram_transfers``, ``test_spm_core_dram_ops``

Miss unit and reconfiguration (cache build)
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 46 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - MS-1
     - 64 back-to-back 8-byte stores to one missing line, then read back; one refill of the line
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``StoreStream``; ``dv/top/tb_cache_memory.py`` ``StoresToMissingLine``
   * - MS-2
     - a store miss, then a same-ID store to the same bytes during the refill: the younger data wins
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``SameBytesDuringRefill``; ``dv/top/tb_cache_memory.py``
       ``YoungerStoreWins``
   * - MS-3
     - a load miss, then a younger store to the same word: the load returns the memory value, a later load
       the stored one
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``LoadBeforeStore``; ``dv/top/tb_cache_memory.py`` ``LoadThenStore``
   * - MS-4
     - a core store to a dirty victim between its two row reads, and during a clean and a reconfiguration
       walk: the store reaches memory
     - directed
     - exists, ``dv/top/tb_cache_memory.py`` ``StoreDuringCopyOut``; stores stream through the copy-out,
       whose row reads the port does not show, and memory is compared after a flush
   * - MS-5
     - tile reset with refill reads and a cut write burst outstanding; memory not reset: no old beat is taken
       as new data, memory sees a completed burst with zero strobes, an offered address or beat stays up
       with its payload
     - directed, random
     - exists, ``dv/top/tb_cache_memory.py`` ``ResetMidMiss`` (dirty victims evicted under held write data,
       so write-back bursts are open at the reset), ``ResetOfOneCycleUnderLoads`` (a reset of one cycle
       while non-cacheable loads wait on the memory port and a core request waits at the crossbar),
       ``DramTransferReset``;
       ``dv/unit/mem_isolator/tb_mem_isolator.py`` ``RandomResets``, ``ResetWithAddressHeld``,
       ``SliceCost``; the port monitor checks the AXI rules across every reset
   * - MS-6
     - pseudo-LRU never picks a locked, reserved or blocked way; secondary misses merge; a miss whose only
       clean way is blocked retries while the write-back line is busy
     - random
     - exists, ``dv/unit/miss/tb_miss.py`` ``RandomEvictions``, ``WalkWritesBack``, ``BlockedWayAllocation``;
       ``dv/top/tb_cache_memory.py`` ``SecondaryMisses``, ``CachedRandomShort`` (scratchpad
       contents kept under cached traffic), ``LockUnderRefill`` (blocked way)
   * - MS-7
     - maintenance by address and by set and way: clean, invalidate, both; locked lines untouched
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``Maintenance`` (without locked lines);
       ``dv/top/tb_cache_memory.py`` ``Maintenance``
   * - MS-8
     - memory responses SLVERR and DECERR on refills and non-cacheable beats: SLVERR to every waiting beat, a
       local access error logged, nothing installed, the next access refills again; stores merged into a
       failed refill reach memory under their strobes; one error logged per failed transaction, also when a
       bank's refill and write-back fail in the same cycle
     - directed
     - exists, ``dv/top/tb_cache_memory.py`` ``MemoryErrors``, ``RefillErrorKeepsStores``;
       ``dv/unit/miss/tb_miss.py`` ``MemoryErrors``, ``ReadAndWriteErrorMeet``
   * - MS-9
     - three times as many misses in flight as MSHRs: at most 16 refills outstanding, every beat answered
       right; non-cacheable stores of eight IDs to one bank, one held at a time, each landing once
     - directed
     - exists, ``dv/top/tb_cache_memory.py`` ``MshrExhaustion``, ``UncachedStoresOneBank``
   * - MS-10
     - stores and loads to a missing line reach T2 in every cycle around its last refill beat, stores alone,
       loads alone and mixed; then every line is cleaned, invalidated and reloaded: memory holds every store
       that answered OKAY, and every load returns the bytes stored before it
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``MergeAroundClose``
   * - MS-11
     - loads of row 1 of a missing line replayed in every cycle around its two fill ops, with a CLEAN victim
       that keeps its old tag: every load returns the refilled row, never the victim's
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``LoadAroundFill``
   * - MS-12
     - maintenance by address against a line in flight, with writes answered 300 cycles after their data: a
       clean of a line whose store merged into an MSHR, a clean of a line whose write-back awaits its
       response, and an invalidate during a refill followed by a DRAM write; memory and DRAM reads checked
       at DONE and a reload returns the DRAM write
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``MaintenanceMeetsMiss``
   * - MS-13
     - a DIRTY line with an uncorrectable word in row 0 is cleaned and invalidated: the word goes out with no
       strobe and memory keeps its older copy, every other byte is written, and a reload returns exactly
       that
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``PoisonedWriteBack``
   * - MS-14
     - both MSHRs of bank 0 busy, a third miss of bank 0 retried, then a hit of bank 0 and hits of two other
       banks: the hit of bank 0 answers only after the third miss takes its MSHR, the others at once
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``RetryHoldsBank``
   * - MS-15
     - DIRTY lines of four banks, each with one uncorrectable word in row 0 or row 1, cleaned: every other
       byte reaches memory, memory keeps its older copy of the bad word, and each copy-out reports the word
       once at its RAM location
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``DirtyRowWithBadWord``
   * - RC-1
     - converting a way to scratchpad while a refill targets it: the walk waits, no dirty data lost, the
       region faults until the commit
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``WalkWritesBack``; ``dv/top/tb_cache_memory.py`` ``LockUnderRefill``
   * - RC-2
     - scratchpad to cache with counter lines holding pending fires: fires drain before the slots are freed
     - directed
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``unlock_order_and_retry``; at the top, TOP-WALK-FIRES
   * - RC-3
     - random regions locked and unlocked under backpressure, delays, refusals and register traffic
     - random
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``lock_unlock_random``
   * - RC-4
     - refused starts: way 0, invalid or wrong kind, size, alignment and window rules, shadow checked for a
       lock and active for an unlock, a start while a walk runs
     - directed
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``refused_starts``
   * - RC-5
     - a register commit in the cycle of the walk's commit is held one cycle; a shadow write to the walked
       index does not reach the commit
     - directed
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``commit_collision``, ``shadow_written_during_walk``; the
       shadow write at the top, TOP-WALK-SHADOW
   * - RC-6
     - reset in mid-walk, then a start in the first cycle after
     - directed
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``reset_in_walk``
   * - RC-7
     - one walk op per cycle while the bank keeps up
     - target
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``walk_throughput``
   * - RC-8
     - a lock walk with a line refused for good is aborted: ops in flight answered, ABORTED without DONE, the
       entry not committed, and a new walk accepted afterwards
     - directed
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``abort_stuck_walk``; at the top, TOP-WALK-ABORT
   * - RC-9
     - a lock of a way whose line is DIRTY while the core stores to that line every 8 cycles and the walk
       retries 16 cycles after each refusal: the lock ends within 400 cycles, and every store is read back
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``LockWhileStoring``
   * - RC-10
     - a lock of one way aborted after half of its sets, all full of DIRTY lines, the block lifted, then an
       unlock of the way in every set: every unlock op answers okay, every line reads back and reaches
       memory after a clean
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``UnlockAfterAbort``
   * - RC-11
     - writes looked up before an unlock's removal or a lock's start, answered up to 900 cycles later, with
       random writes before and after: no line op before the last of them is answered, BUSY high, the
       entry removed during the wait; an abort in the wait sends no op, and the next walk still waits for
       the writes left behind
     - directed, random
     - exists, ``dv/unit/reconfig/tb_reconfig.py`` ``walk_waits_for_looked_up_writes``,
       ``abort_while_writes_pending``
   * - RC-12
     - a WRITE and an RDATA whose data flits are held after their heads, a direct burst whose beats trickle
       in, and a core store whose write data comes late, across an epoch change: each is reported in the
       epoch of its lookup until its last row and counter add are answered, and writes looked up after the
       change in the new epoch
     - directed
     - exists, ``dv/unit/ni_in/tb_ni_in.py`` ``unlanded_writes_by_epoch``;
       ``dv/unit/ni_out/tb_ni_out_dma.py`` ``test_dram_direct_unlanded_by_epoch``;
       ``dv/unit/core_port/tb_core_port.py`` ``unlanded_stores_by_epoch``; the table's epoch and busy flag,
       ``dv/unit/art/tb_art.py`` ``fence_epochs``
   * - RC-13
     - a load misses into way 0 of an empty set and way 0's tag entry turns uncorrectable while the refill is
       out; an unlock of way 0 is refused and retried until the MSHR has let the way go, and then finds the
       line that the fill wrote under a good entry and leaves it; a second line of the set missing right after
       takes a way that no MSHR holds, and both lines read back
     - directed
     - exists, ``dv/unit/miss_meet/tb_miss_meet.py`` ``PoisonedWayUnderRefill``; it failed before the fix
       (tag pipe checker ``a_refill_way_reserved``)
   * - RC-14
     - a core load held first by a bank queue and then by a 40-cycle bank answer, a READ held first by the
       banks and then by a 50-cycle answer, and a two-packet local-source transfer held the same way,
       across an epoch change: each is reported in the epoch of its lookup until its last row is answered,
       and accesses looked up after the change in the new epoch
     - directed
     - exists, ``dv/unit/core_port/tb_core_port.py`` ``unlanded_loads_by_epoch``;
       ``dv/unit/ni_in/tb_ni_in.py`` ``unlanded_reads_by_epoch``; ``dv/unit/ni_out/tb_ni_out.py``
       ``test_source_unlanded_by_epoch``
   * - RC-15
     - register commits and walk fences at random while the three ports report accesses of both epochs: a
       commit flips the epoch only while the other epoch is empty and otherwise leaves a pending flip, the
       table stays busy in the cycle after a commit that has an unanswered access looked up before it, and
       whenever it is not busy every access looked up up to the last commit is answered.
       ``ART_COMMIT.DRAINING`` reads the table's flag, also for a second commit while the first drains. In
       the spm top, a peer's WRITE is held after two data flits for 1,500 cycles while software commits its
       region to another domain, reads DRAINING until 0 and zeroes the lines: DRAINING falls only after the
       last flit arrived, the new owner reads zero, and the peer gets one ACK of the packet's length. In the
       cache top, a commit of an unrelated entry while an unlock waits for a held WRITE reads DRAINING = 1
       and does not shorten the walk's wait
     - directed, random
     - exists, ``dv/unit/art/tb_art.py`` ``fence_epochs``, ``commit_drain``; ``dv/unit/csr/tb_csr.py``
       ``commit_draining``; ``dv/top/tb_spm_top.py`` ``SpmHandoverMidNetworkWrite``;
       ``dv/top/tb_relock.py`` ``RelockCommitInWaitMidNetworkWrite``
   * - RC-16
     - stores to both rows merge into a refill of way 0 of an empty set and a load of row 1 waits behind them;
       way 0's tag entry turns uncorrectable while the refill is out, and a lock of way 0 follows at once: the
       load returns the merged bytes over memory data, the lock waits for the MSHR, writes the line back and
       then locks the way, memory holds every merged byte, the line reads back from memory, and a fill op
       reports the bad entry at the line's address. At the top, the same with a clean in place of the lock,
       the line found DIRTY under a good entry and the error log's first ECC_UNCORRECTED at the line with
       the miss unit as source
     - directed
     - exists, ``dv/unit/miss/tb_miss.py`` ``StoresOverPoisonedRefill``; ``dv/top/tb_ecc_top.py``
       ``EccStoresOverPoisonedRefill``; the entry rewrite alone, ``dv/unit/tag_pipe/tb_tag_pipe.py``
       ``fill_rewrites_bad_entry``; all three failed before the fix
   * - RC-17
     - counter lines of a region whose unlock has removed its entry: twelve fires held at the output drain
       under the removed entry once it flows; an RDATA whose head was looked up before the removal and whose
       data flits the network holds crosses zero during the walk's wait; an unlock aborted while its fires
       wait. Every fire sends its notification as the model does, no refused command is logged, the walk
       ends DONE (or ABORTED), and after an abort software commits the entry again and unlocks it to DONE
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``UnlockWaitsForFires``, ``UnlockCrossingInWait``,
       ``UnlockAbortedWithFires``; the model's own checks in ``dv/model/test_link_tile.py``. Before review row
       R57 all three failed: 5 of the 12 fires notified and 7 were logged as refused commands, and the RDATA's
       fire was refused. With it all three pass
   * - RC-18
     - status registers around a start refused while BUSY: a lock held by a busy COUNTER slot and a clean
       waiting on its write back each take a second start, which reads BUSY and REFUSED and leaves the
       running command alone. REFUSED stays beside ABORTED after an abort and beside DONE when the command
       ends. The next start clears it, a refused one also clearing ABORTED and an accepted one DONE. In the
       spm build every start reads REFUSED with BUSY and DONE clear from the first read after it
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``RefusedStartStaysSet``; ``dv/top/tb_cache_memory.py``
       ``MaintenanceRefusedStaysSet``; ``dv/top/tb_spm_top.py`` ``SpmStartsRefused``; the model's own checks
       in ``dv/model/test_link_tile.py`` and ``dv/model/test_cached.py``


Top-level tests
===============

Top-level tests run four tiles over the network model (``dv/system``), either all of the cache build or
with tiles 2 and 3 of the spm build. The bench takes the choice as a parameter set per Verilator build, and
in the mixed build the spm tiles reach DRAM through the memory tile model that the network carries at tile
8. Single-tile tests of the cache top and of the spm top (``dv/top``) check core-port traffic against the
model. Behind the memory port of the cache top we place a memory that answers after 150 cycles,
in any order across IDs, with random backpressure on every channel. It and the port's own reset
(``mem_rst_ni``) are reset once at power-on, so every later reset in these tests is a reset of the tile
alone. A monitor checks each handshake of the port against the memory port rules, the reset rules included,
and after a flush by set and way the memory must hold the model's value of every line. The memory side
and the monitor have a self-test of their own against a plain AXI master (``dv/top/tb_memory_side.py``).

In the queue, busy-slot, cut-packet and spm tests the tile's link is joined to the network model, and three peer tiles and a memory
tile are played by the testbench. They send packets built from the specification's header layout, and every
packet the tile sends must match one that the model expects. Bytes that a reply or a looped-back packet may
still be changing are left out of the core-port checks until a poll reads them as the model has them. The
spm top is simulated at the full size, so that its bring-up test reads the whole 512 KiB.

.. list-table::
   :header-rows: 1
   :widths: 18 40 10 32

   * - Id
     - Test
     - Kind
     - Status
   * - TOP-HIT
     - core-port hit latency on scratchpad and on cached lines
     - target
     - exists, ``dv/top/tb_cache_top.py`` ``HitLatency``; ``dv/top/tb_cache_memory.py`` ``CachedHitLatency``
   * - TOP-LATENCY
     - 64-byte remote write over a 4-cycle network, last argument store to the ACK landing
     - target
     - exists, ``dv/system/tb_four_tile.py`` ``RemoteWriteLatency``; measured 41 cycles
   * - TOP-RDMA
     - 64 KiB between two tiles over a 20-cycle network, with acknowledgments landing on the source banks;
       the source counter reaches zero
     - target
     - exists, ``dv/system/tb_four_tile.py`` ``Rdma64KiB``; measured 28.5 bytes per cycle
   * - TOP-DRAM
     - DRAM to scratchpad against a 150-cycle AXI memory: 64 KiB, bytes per cycle from the first to the last
       R beat of the transfer at the memory port, and from the fire to the counter read at zero
     - target
     - exists, ``dv/top/tb_cache_memory.py`` ``DramToScratchpad64KiB``; measured 30.8 bytes per cycle at the
       memory port and 27.7 from the fire
   * - TOP-DRAM-2
     - DRAM to scratchpad, scratchpad to DRAM and DRAM to another tile at odd sizes and alignments under
       random backpressure on every memory channel; a tile reset in mid-transfer; a memory error in
       mid-transfer (failure acknowledgment, log entry, the failed part not credited)
     - directed
     - exists, ``dv/top/tb_cache_memory.py`` ``DramTransfersBackpressure``, ``DramTransferReset``,
       ``DramTransferMemoryError``
   * - TOP-DRAM-WRITE
     - scratchpad to DRAM against the 150-cycle memory: 64 KiB, bytes per cycle from the first to the last
       write beat at the memory port, and from the fire to the counter read at zero; reported, no target
     - figure
     - exists, ``dv/top/tb_cache_memory.py`` ``ScratchpadToDram64KiB``; measured 24.7 bytes per cycle at the
       memory port and 23.1 from the fire
   * - TOP-BANK
     - bank throughput through the cache top: the core stores and loads random rows of one region, peers send
       256-byte WRITEs back to back into random packet slots of another, and local transfers of a third go to a
       peer, with the scrubbers on at their reset interval. Completed accesses are counted at the crossbar's
       requester ports as in ``bank_throughput``; core reads, every packet the tile sends and a sample of the
       rows the WRITEs landed in are checked against the model
     - target
     - exists, ``dv/top/tb_tile_throughput.py`` ``BankThroughput`` (50,000 cycles, ``make test-slow``) and
       ``BankThroughputShort`` (5,000 cycles, ``make test``); measured 87.9% and 87.8% of the offered accesses
       completed
   * - TOP-DIRECT
     - DRAM source to the own scratchpad: a tile reset with bursts open, a failed row inside a burst with
       source and destination not agreeing in bits [4:0], core stores and peer WRITEs to destination rows,
       peer ACKs on the ack counter with one notification, the ack counter made SCRATCHPAD before the data,
       a destination closed to packets, a QUEUE descriptor row as destination, an ack address on another
       tile, and the destination region given to another domain while the reads are open
     - directed
     - exists, ``dv/top/tb_direct_dram.py``
   * - TOP-RELOCK
     - a write looked up under its region's owner and then stalled: an own-tile DRAM burst of 16 rows whose
       memory holds back its R beats after the fifth, and a peer's 256-byte WRITE whose link holds back its
       flits after the second data flit, each for 3,000 cycles. Inside the stall the region is unlocked, and
       once the walk ends it is locked again for another domain; in a second pair of runs the entry is
       removed by a commit and the lock for the other domain starts at once. ``RECONF_STATUS.BUSY`` must stay
       high through the stall and fall only after the write's last beat or flit has arrived, the new owner
       reads zero, and the write ends whole or refused (the ack counter at zero, or unchanged with its sticky
       error set; one ACK of the packet's length to the peer)
     - directed
     - exists, ``dv/top/tb_relock.py`` ``RelockMidDramBurst``, ``RelockMidNetworkWrite``,
       ``RelockByCommitMidDramBurst``, ``RelockByCommitMidNetworkWrite``,
       ``RelockCommitInWaitMidNetworkWrite`` (see RC-15)
   * - TOP-REMOTE
     - core remote loads and stores, non-posted, one per line in flight, across four tiles
     - random
     - exists, ``dv/system/tb_four_tile.py`` ``RemoteStoreLoad``; ``dv/system/tb_network_paths.py``
       ``RemoteSameLineOrder`` (back-to-back ops on one line with several IDs over a reordering network)
   * - TOP-REMOTE-STROBES
     - remote store beats to a peer's window with one run of strobes (whole row, middle, first and last
       lanes), with none, and with holes: a run sends one WRITE of exactly its bytes, none sends nothing and
       answers OKAY, a hole answers SLVERR and sends nothing; the peer's row compared byte by byte and read
       back through the core; a refused beat logged as a local access error
     - directed
     - exists, ``dv/top/tb_return_path.py`` ``RemoteStoreStrobes``, ``RemoteStrobeHolesLogged`` (the log)
   * - TOP-TIMEOUT
     - a remote op with no reply times out with SLVERR, its late reply is dropped, and the log shows both;
       remote ops to a region closed to packets, to no region and to a control alias address answer SLVERR
       and are logged at the target
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``RemoteFaultsAndTimeouts``
   * - TOP-FAILED-TRANSFER
     - a pull from and a push into a region closed to packets: failure replies with the error flag, nothing
       written or credited, the counters' sticky errors set, one log entry per refused request
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``TransfersIntoClosedRegions``
   * - TOP-PULL-COPY
     - a remote pull and a local copy through the loopback at once, unaligned, with notifications
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``RemotePullAndLocalCopy``
   * - TOP-THIRD-TILE
     - tile A pulls from B into C with the ack on C, with A, B and C at different incarnations; and the same
       after C is reset with an old reply still in flight
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``ThirdTileIncarnation`` (with a stale table entry on A and
       the refusal of a remote source whose ack is on another tile than its destination)
   * - TOP-QUEUE-ORDER
     - several producers and consumers on one queue, core and network, same AXI ID: FIFO order on both sides.
       The order of the agents is free, so the check is that one order of the matched pairs keeps every
       agent's items and every agent's reads in program order, and that each item and read is matched once
     - random
     - exists, ``dv/top/tb_queue_top.py`` ``QueueOrderMixed``; across four tiles with a reordering network,
       the queue tile's core, two remote cores and 8-byte transfers from the other tiles,
       ``dv/system/tb_queue_system.py`` ``QueueOrderOnSpmTile``, ``QueueOrderOnCacheTile``
   * - TOP-QUEUE-FULL
     - fill a 512-entry queue, fail one more enqueue from the core and from a peer, drain it; park 512 reads,
       fail one more dequeue from each, then match them; nothing logged
     - directed
     - exists, ``dv/top/tb_queue_top.py`` ``QueueFull``; across four tiles on an 8-entry queue of an spm tile,
       refused from the core, a remote core and a transfer (failure ACK, sticky error), with deliveries to
       all four tiles, ``dv/system/tb_queue_system.py`` ``QueueFullAcrossTiles``; among other traffic in the
       queue_full kind of TOP-RANDOM
   * - TOP-QUEUE-WRAP
     - reads arriving before any write while the body wraps, at every size code, from local and network
       readers and writers, deliveries to local slots and to peers
     - random
     - exists, ``dv/top/tb_queue_top.py`` ``QueueWrap``; across four tiles with transfer dequeues and remote
       core enqueues, ``dv/system/tb_queue_system.py`` ``QueueWrapSmallAcrossTiles`` (size codes 0 to 3) and
       ``QueueWrapLargeAcrossTiles`` (codes 4 to 6, slow)
   * - TOP-REPLY-QUEUE
     - an RDATA and a queue delivery aimed at a queue or command word are dropped, logged and credit nothing;
       a delivery with a stale incarnation lands nowhere
     - directed
     - exists, ``dv/top/tb_queue_top.py`` ``ReplyToQueueWord``; across four tiles (a delivery to another
       tile's queue word, a pull's RDATA into a command word, a delivery to a tile that took a new
       incarnation while its read was parked),
       ``dv/system/tb_queue_system.py`` ``QueueRepliesMisdirected``
   * - TOP-QUEUE-ELSEWHERE
     - local core dequeues answering to another tile, core remote dequeues answering to their own tile and
       to a third tile, parked and met by items, with each stamp the Queue section gives; a core remote
       dequeue answering outside the tile windows refused; a dequeue carried by a transfer answering to a
       third tile
     - directed
     - exists, ``dv/system/tb_queue_system.py`` ``QueueDequeuesAnsweringElsewhere``,
       ``QueueTransferDequeueToThirdTile``
   * - TOP-QUEUE-STAMP
     - local core dequeues answering to tile 0 while the queue tile's reply output gets no credit, so their
       records wait; tile 0 reset at a new incarnation and the table entry refreshed before the deliveries
       leave: each held delivery of a dequeue issued before the refresh reaches tile 0 with the old stamp and
       is dropped as stale, and one issued after the refresh lands
     - directed
     - exists, ``dv/system/tb_queue_system.py`` ``QueueStampAtDequeue``; the core port's stamp also in
       ``dv/unit/core_port/tb_core_port.py`` ``queue_stamp``
   * - TOP-QUEUE-STAMP-PORT
     - a peer's core-flagged enqueues and dequeues on a 32-entry queue, responses on a second peer, mixed with
       plain WRITEs without an ack address at about one packet in two cycles, while the second peer sends ACKs
       to a COUNTER line in the descriptor's bank at a like rate, so queue writes wait behind replies at
       NI-in's bank port: every item reaches exactly one response address with the table's stamp for the
       second peer, every core op is acknowledged and the counter sums every ACK
     - random
     - exists, ``dv/top/tb_queue_top.py`` ``QueueStampsUnderReplies``
   * - TOP-QUEUE-WORDS
     - descriptor writes: exactly one whole enqueue or dequeue word, else SLVERR from the core and a failure
       ACK to a peer; other words plain data; a dequeue packet with an ack address, and a response address
       outside the tile windows, refused; bits 2:0 of a response address ignored
     - directed
     - exists, ``dv/top/tb_queue_top.py`` ``QueueWordRules``
   * - TOP-QUEUE-LEAVE
     - leaving QUEUE refused while reads are parked, the parked reads still answered in order, a set-up again
       forgetting them, and leaving with items waiting, which stay in the body as plain data
     - directed
     - exists, ``dv/top/tb_queue_top.py`` ``QueueLeave``
   * - TOP-QUEUE-LEAVE-PENDING
     - with the reply output given no credit, a delivery read and an enqueue's body write wait behind a held
       delivery; a control alias store to SCRATCHPAD waits until they are done, then the core's own data
       over the body stays and the deliveries carry the items
     - directed
     - exists, ``dv/top/tb_queue_top.py`` ``QueueLeaveWithRecordsPending``; in the tag pipe
       ``queue_leave_records_pending``, in the event unit ``test_follow_entries`` (pending queries), in
       NI-in ``queue_follow_and_refusal`` (the engine's line)
   * - TOP-COUNTER-LEAVE
     - a zero crossing while the transfer table is full, then an immediate state change of the counter line
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``CounterLeaveWithFullTable`` (64 transfers fired while the
       network returns no credit to the tile; whether the table is full is not seen at the ports)
   * - TOP-ACK-STORE
     - an ACK and a core store reaching one counter in the same cycle, with values chosen so that both
       orders fire exactly once
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``AckAndStoreSameCycle``; the ACK's entry into the tile is
       swept from about ten cycles before to ten cycles after the store's address handshake
   * - TOP-COMMAND
     - command arguments stored in reverse order, and the destination stored again right after the fire
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``CommandReverseAndRestore``
   * - TOP-RESET-PACKET
     - sender reset after the head and three data flits of a WRITE: poisoned tail, failure ACK, receiver
       serves the next packet
     - directed
     - exists, ``dv/system/tb_network_paths.py`` ``SenderResetMidPacket``
   * - TOP-CUT-PACKETS
     - in both builds, WRITEs, the RDATA of a pull from a peer, enqueues and dequeues, each closed by the
       network's poisoned tail after the head or after data flits, one flit short or long, or with a poisoned
       data flit, at lengths of 256, 100, 72, 32 and 8 bytes, aligned and not, with and without an ack address
       or the core flag, and failure replies to the pull with no data and with their data. Zones hold random
       bytes and are read whole: only the data flits that the receiving rules let land may change a byte. Each
       bad packet is followed by a good one of another tile into rows of the same kind, after it (into another
       zone or its own), right behind it, in the other class while it stalls (a reply must land during the
       stall), or right behind it once core stores have overwritten its zone during such a stall, so that a
       row its later flits never carry shows the core's bytes. Replies, counters, notifications, queue
       deliveries and the log follow the model
     - directed
     - exists, ``dv/top/tb_cut_packets.py`` ``CacheCutWrites``, ``SpmCutWrites``, ``CacheCutPullReplies``,
       ``SpmCutPullReplies``, ``CacheCutQueueOps``, ``SpmCutQueueOps``
   * - TOP-DEQUEUE-RESET
     - tile 2's core dequeues from a queue on tile 1 while tile 1's output gets no credit, so the dequeue
       waits in tile 1's request input behind a 256-byte READ. Tile 1 is reset: the store completes with
       SLVERR between ``REMOTE_TIMEOUT`` and 300 cycles after it, one TIMEOUT is logged at the dequeue word
       with the core's source, and after tile 1 is brought back at a new incarnation the same dequeue parks
       and receives its item, and remote stores and loads to tile 1 work
     - directed
     - exists, ``dv/system/tb_queue_system.py`` ``QueueDequeueLostToReset``, on four cache tiles
   * - TOP-RESET-TRAFFIC
     - reset of one tile in mid-traffic among four, with remote loads, parked reads and ACKs outstanding; the
       other tiles keep running; stale replies dropped once the incarnation advances
     - random
     - exists without parked reads: ``dv/system/tb_four_tile.py`` ``ResetOneTileInTraffic`` (no network
       traffic), ``dv/system/tb_network_paths.py`` ``ResetWhileOthersSend`` (three tiles send remote ops and a
       transfer to the tile while it is reset, and the replies to its own old requests are dropped as stale),
       and the resets of TOP-RANDOM
   * - TOP-RESET-FIRST
     - an access on each port in the first cycle it opens after a reset
     - directed
     - exists for the core port, ``dv/top/tb_cache_top.py`` ``ResetInTraffic``, for the memory port,
       ``dv/top/tb_cache_memory.py`` ``ResetMidMiss``, and for the core port, registers and link of the spm
       build, ``dv/top/tb_spm_top.py`` ``SpmResetInTraffic``
   * - TOP-RESET-PORTS
     - during reset and the walk no AXI ready, no PREADY and no credit is given
     - assertion
     - exists, ``dv/top/tb_cache_top.py`` ``BringUp``, ``PortsClosedThroughWalk``;
       ``dv/system/tb_four_tile.py`` ``LinkBringUpAndReset``
   * - TOP-ECC-RDMA
     - an uncorrectable word in an RDMA source row: poisoned flit, failure ACK, counter does not reach zero,
       sticky error set
     - directed
     - exists for a local copy through the own-tile loopback, ``dv/top/tb_ecc_top.py`` ``EccRdmaSource``, and
       between two tiles, ``dv/system/tb_ecc_system.py`` ``EccRdmaBetweenTiles`` (a push with a correctable
       and then an uncorrectable source word, and a pull whose READ meets an uncorrectable word, checked
       flit by flit)
   * - TOP-ECC-DATA
     - single flips in scratchpad data rows under core traffic rewritten by the scrubber and logged once
       each with the scrubber's source; a double flip answers SLVERR to reads and partial stores, is
       reported once a pass by the scrubber, stays uncorrectable, and a full-row store cleans it
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccDataRows``
   * - TOP-ECC-TAG
     - single flips in the tag entries of scratchpad, command and counter lines rewritten by the scrubber
       with state and metadata kept; a double flip fails the line's accesses and stays
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccTagEntries``
   * - TOP-ECC-COUNTER-SLOT
     - a COUNTER line's tag entry made uncorrectable, the way unlocked and locked again: the walk rewrites the
       entry, the line has left COUNTER and its slot is free, so 64 other lines of the region each take a slot
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccCounterEntryRelocked``; ``dv/top/tb_slot_drops.py``, bad COUNTER
       lines dropped by unlock, lock over and shrink, several in one walk, with fires or an add pending, after
       maintenance ops and across a reset, then every slot claimed
   * - TOP-ECC-LOCK
     - a store miss takes the last INVALID way of a set, and that way's tag entry is made uncorrectable while
       its refill is open (memory answering after 600 cycles). A lock walk over the way starts at once and a
       second store miss to the set follows, which may fail on the bad entry until the walk has rewritten it.
       After the walk the locked line reads zero and keeps a store of its owner through 16 more misses to the
       set, and the way stays locked in the tag RAM. The fill writes the entry good, so the lock writes the
       first store back and memory holds its bytes; after a flush memory holds every other stored byte
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccLockOverPoisonedRefill``
   * - TOP-ECC-WALK-REPORT
     - a lock or unlock walk of a region anywhere in the own window, of any size, meets an uncorrectable tag
       entry of one of its lines (SCRATCHPAD, written, COUNTER or COMMAND before): the entry is rewritten
       INVALID or SCRATCHPAD and the first ECC_UNCORRECTED report is at that line's address; a clean or
       invalidate by set and way over such an entry of a locked way reports at the region's line
     - directed and random
     - exists, ``dv/top/tb_slot_drops.py`` ``WalkReportAtLine``, ``LockWalkReportAtLine`` and
       ``MaintSetWayReportAtLine`` (known issue); ``dv/top/tb_walk_reports.py`` ``WalkReportsRandom`` on four
       seeds; the tag pipe bench's ``walk_tag_error_at_line`` and ``walk_tag_keeps_effects``
   * - TOP-ECC-TAG-SOURCES
     - an uncorrectable tag entry of a SCRATCHPAD or COUNTER line of a region far from window offset 0 met by
       each requester: core loads and stores, control alias loads and stores, WRITE, READ, ACK and RDATA
       packets, a local transfer's source and destination, a notification drain, a DRAM-source direct write
       and a clean or invalidate by address; each report's address and source as the Error log gives them,
       and a READ's failure reply
     - directed
     - exists, ``dv/top/tb_tag_report_addresses.py``, both builds; the READ's reply is a known issue
   * - TOP-WALK-FAR
     - walks of 1 KiB, half-way and whole-way regions far up the own window: an unlock with notifications
       pending and an RDATA add looked up before the removal, lock and unlock over a QUEUE line with parked
       reads or deliveries held, a lock over DIRTY lines of the way, and lock, unlock and lock of two regions
       on one way beside a third region's counters
     - directed
     - exists, ``dv/top/tb_walk_offsets.py``
   * - TOP-ECC-CACHED
     - single and double flips in the data rows and tag entries of clean and dirty cached lines: corrected
       hits without a refill, a clean writing back the corrected bytes, SLVERR for a row with an
       uncorrectable word until the line is invalidated, evicted or its row stored whole, the write back of
       such a line, a bad tag entry failing its line's load and store with no refill
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccCachedLines``, and ``EccBadWordWriteBack`` for the write back
       of a dirty line with one uncorrectable word, by a clean and by an eviction, with the error log
       holding exactly the copy-out's report
   * - TOP-ECC-QUEUE
     - flips in a queue's descriptor entry, descriptor row and body rows: correctable ones change no outcome
       and are logged; an item read from a body row with an uncorrectable word is delivered with its data
       flit poisoned and used up; a parked read whose entry is uncorrectable is lost and its item used up; an
       uncorrectable descriptor entry fails core enqueues, alias reads and a peer's enqueue (failure ACK)
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccQueueLines``
   * - TOP-ECC-WRITE
     - a peer's WRITE over an uncorrectable word it does not rewrite whole gets a failure ACK and is logged
       by the bank; a WRITE that rewrites the word whole is acknowledged and leaves the row good
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccPacketWrite``
   * - TOP-ECC-SCRUB
     - under random core traffic to other sets, one scrub pass rewrites single flips in the data rows and tag
       entries of clean and dirty cached lines and of scratchpad, command and counter lines, each counted and
       logged once, with states, ways and data kept; an uncorrectable word of a cached line is reported once
       a pass and stays
     - random
     - exists, ``dv/top/tb_ecc_top.py`` ``EccCachedScrub``; queue lines in ``EccQueueLines``
   * - TOP-ECC-SPM
     - the spm build: single flips in the data rows and tag entries of scratchpad, command, counter and
       queue lines used corrected by reads and a counter add and rewritten by one scrub pass, the queue's
       items then delivered in order; double flips in a
       scratchpad row, a counter row and a counter entry failing their ops and reported once a pass
     - directed
     - exists, ``dv/top/tb_spm_ecc.py`` ``SpmEccLines``
   * - TOP-ECC-COUNTER
     - a correctable flip in a counter line's tag entry while an acknowledgment and a core store land on the
       counter within a few cycles of each other, in both orders, and the scrubber runs: value, slot and
       state kept, one fire per crossing seen through a notification into a second counter
     - directed
     - exists, ``dv/top/tb_ecc_top.py`` ``EccCounterUnderScrub``
   * - TOP-RANDOM
     - random mixes of every op on four tiles against the model, with backpressure and error injection
     - random
     - exists for one tile's core traffic, ``dv/top/tb_cache_top.py`` ``RandomShort``, ``RandomLong``, and
       its cached traffic, ``dv/top/tb_cache_memory.py`` ``CachedRandomShort``, ``CachedRandomLong``; on four
       tiles, with malformed, poisoned and stale packets among the operations, ``dv/system/tb_random.py``
       ``RandomSystemShort`` (three seeds on four cache tiles, two seeds on two cache and two spm tiles),
       ``RandomSystemLong`` (slow, four seeds on four cache tiles, two on two cache and two spm tiles),
       ``RandomQueueFar`` (two seeds) and ``RandomMemoryErrors`` (the memory error kinds with local traffic,
       seeds 8 and 15)
   * - TOP-REGION
     - region table over APB, and a permission change committed while reads and writes run
     - directed
     - exists, ``dv/top/tb_cache_top.py`` ``RegionTable``, ``CommitUnderTraffic``
   * - TOP-REGION-RULES
     - entries committed against the placement rules: size_log2 below 10 matching as 1 KiB, a base bit
       below the size ignored, a scratchpad entry of twice one way's span sharing the lines of its two
       halves, scratchpad entries over way 0 and over a way no lock reached, and one in DRAM space,
       faulting and logged
     - directed
     - exists, ``dv/top/tb_cache_top.py`` ``RegionRuleBreaks``
   * - TOP-WALK-ABORT
     - a lock walk held by a COUNTER line whose slot has fires the network does not take: BUSY stays
       high, the region faults, a second start is refused (BUSY and REFUSED), an abort ends the walk with
       ABORTED and nothing committed, the counter line keeps its state; once the fires leave, each as its
       notification, the same lock runs to DONE; an abort with no walk running changes nothing
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``AbortStuckLock``
   * - TOP-WALK-SHADOW
     - a shadow write to the index of a lock held as in TOP-WALK-ABORT: the walk commits the entry it
       checked, and the shadow reads back that entry
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``ShadowRewrittenByLock``
   * - TOP-WALK-FIRES
     - an unlock over a COUNTER line with twelve fires held: the entry is removed at once, BUSY stays high
       while the fires wait, and once the output flows every fire drains under the removed entry and sends
       its notification as the model does, no refused command is logged, then DONE; the way locked again
       reads zero (see RC-17)
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``UnlockWaitsForFires``
   * - TOP-FIRE-OVERFLOW
     - 100 zero crossings of one counter while the network takes no notification: FIRE_OVERFLOW logged at
       the counter line, lost fires and notifications add up to the crossings, at least 63 notifications
       (the saturated pending count) leave once the output flows, each as the model sends it, and the
       counter then notifies once per crossing again
     - directed
     - exists, ``dv/top/tb_busy_slots.py`` ``FireOverflow``; 67 notifications and 33 lost fires
   * - TOP-MAINT-BUSY
     - a clean of a DIRTY line is BUSY until its write response (at least the memory's 150 cycles); an
       invalidate of another DIRTY line started meanwhile is refused and writes nothing; memory holds both
       lines after a flush
     - directed
     - exists, ``dv/top/tb_cache_memory.py`` ``MaintenanceWhileBusy``
   * - TOP-SMOKE
     - region tables over APB and scratchpad traffic on all four tiles at once
     - directed
     - exists, ``dv/system/tb_four_tile.py`` ``Smoke``, on both four-tile builds
   * - TOP-MIXED-RDMA
     - command-buffer transfers between cache and spm tiles, all in flight at once: pushes cache to spm, spm
       to cache and spm to spm, pulls each way, a push to a third tile with its ACK on another and a pull
       into a third tile; acknowledgments of two transfers into one counter; every counter reaches zero and
       notifies once
     - directed
     - exists, ``dv/system/tb_mixed.py`` ``MixedTransfers``
   * - TOP-MIXED-DRAM
     - core loads and stores of both spm tiles to DRAM through the memory tile, of every size from one byte
       to 256, while the cache tiles run local traffic and a transfer
     - directed
     - exists, ``dv/system/tb_mixed.py`` ``SpmDramWithFourTiles``; among other traffic, and against DRAM
       transfers of the same tile, in the core_dram kind of TOP-RANDOM
   * - TOP-MIXED-DRAM-SOURCE
     - a DRAM-source transfer of a cache tile through its memory port into an spm tile, DRAM-source
       transfers of an spm tile through the memory tile into a cache tile and into itself, and an spm
       tile's transfer to DRAM acknowledged by the memory tile
     - directed
     - exists, ``dv/system/tb_mixed.py`` ``DramSourceTransfers``
   * - TOP-MIXED-RESET
     - reset of an spm tile among four with its core traffic, a push and remote loads in flight; a load and
       a store presented during the walk are taken in the first cycle the core port opens; the tile back in
       service with a new incarnation
     - directed
     - exists, ``dv/system/tb_mixed.py`` ``SpmTileResetInTraffic``; ``dv/system/tb_four_tile.py``
       ``ResetOneTileInTraffic`` on the mixed build
   * - TOP-SPM-UP
     - spm build bring-up: registers and credits after reset, all 512 KiB read zero after the walk, 26 lines
       of every way SCRATCHPAD at the alias, one line of every way made each event line and back
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmBringUp``
   * - TOP-SPM-TRAFFIC
     - spm build scratchpad and counter traffic of every burst kind with random R and B ready
     - random
     - exists, ``dv/top/tb_spm_top.py`` ``SpmRandomShort``, ``SpmRandomLong``
   * - TOP-SPM-EVENT
     - spm build command buffers whose transfers loop back through the own tile, acknowledgments into a
       counter, zero crossings notifying a peer and an own-tile address, ACKs from a peer (failure and stale
       ones included), core adds that cross zero
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmEventLines``
   * - TOP-SPM-RECOMMIT
     - spm build: a region entry committed again with another way over a COUNTER line; the same address in
       the new way becomes COUNTER with a slot of its own, the first way's counter keeps slot and value when
       the entry names it again, a COUNTER line made COUNTER again keeps its slot, and freed slots are taken
       again lowest first on either side
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmCounterLineRecommitted``
   * - TOP-SPM-RESET
     - spm build reset with core bursts, a loopback transfer and peer packets in flight; an access on the
       core port, the registers and the link in the first cycle each opens; the array zero again
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmResetInTraffic``
   * - TOP-SPM-DRAM
     - spm build core beats to DRAM space become remote ops to the memory tile in ``MEMORY_TILE``, for
       non-cacheable and cacheable entries, single beats, bursts and narrow beats
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmDramThroughMemoryTile``
   * - TOP-SPM-STREAM
     - spm build: 64 KiB from DRAM through the memory tile into the scratchpad over a 20-cycle network, the
       memory tile answering each READ after 150 cycles; the READs, the bytes and the ack counter checked,
       bytes per cycle from the first to the last reply flit at the link input and from the fire to the
       counter read at zero
     - directed
     - exists, ``dv/top/tb_spm_top.py`` ``SpmDramToScratchpad64KiB``; measured 23.3 and 21.5 bytes per cycle
   * - TOP-REFUSE-ALIAS
     - both builds: control alias stores of every new state and queue size code, with bits [63:6] set, at
       every word, into SCRATCHPAD, COMMAND, COUNTER and QUEUE lines (empty, with items, with a parked read)
       and, in the cache build, an unlocked line; size code 7 in a region with room for its body; other
       AWSIZE, unaligned beats, partial and empty strobes, an exclusive store, another domain; bursts of
       alias words refused and accepted beat by beat. Response, state, data and each log entry (class,
       count, address, source, first class) against the model
     - directed
     - exists, ``dv/top/tb_refusals.py`` ``CacheRefusalAliasSweep``, ``SpmRefusalAliasSweep``
   * - TOP-REFUSE-LOG
     - both builds: refused core beats logged at the address their class gives, LOCAL_ACCESS at the beat
       (beats leaving a region, other domains, first strobe above the beat's address, counter and queue
       word rules, a full queue unlogged, spm DRAM stores whose strobes are not one run), SLOTS_EXHAUSTED at
       the beat's alias address within bursts, ECC_UNCORRECTED at the line for a bad tag entry and at the
       RAM location for a bad data word
     - directed
     - exists, ``dv/top/tb_refusals.py`` ``CacheRefusalBeatClasses``, ``SpmRefusalBeatClasses``
   * - TOP-REFUSE-MEMORY
     - cache build: refills and non-cacheable loads and stores that memory answers with SLVERR or DECERR,
       logged by the miss unit at the line's address with domain 0; CLEAN and DIRTY lines in way 0 under a
       scratchpad entry that names way 0, whose alias and plain beats are refused at the beat's address and
       leave both lines as they were
     - directed
     - exists, ``dv/top/tb_refusals.py`` ``CacheRefusalMemoryLines``
   * - TOP-REFUSE-WORDS
     - both builds: rows with two uncorrectable words met by loads of every word and by a one-byte store,
       each logged once at the lower bad word's RAM location
     - directed
     - exists, ``dv/top/tb_refusals.py`` ``CacheRefusalDataWords``, ``SpmRefusalDataWords``
   * - TOP-ERROR-SOURCES
     - both builds: every pair of flipped words in a row, mixed kinds and single words, met by core loads and
       stores of every size, by privileged accesses of another domain, by network-input READ and WRITE and by
       transfer reads: one report a bank op, the lowest word of the kind reported, the access's domain
     - directed and random
     - exists, ``dv/top/tb_error_sources.py`` ``DataReportsCore``, ``DataReportsPrivileged``,
       ``DataReportsNetwork``, ``DataReportsRandom``, each in both builds
   * - TOP-REFUSE-BURSTS
     - both builds: FIXED, 4 KiB crossings, WRAP of three beats, unaligned WRAP and AxSIZE 6 and 7, read and
       written, to a scratchpad region, its control alias, cacheable and non-cacheable DRAM, another tile's
       window and addresses with no region: SLVERR on every beat, no byte changed, nothing at the memory
       port or on the link, a local access error at the burst's address
     - directed
     - exists, ``dv/top/tb_refusals.py`` ``CacheRefusalIllegalBursts``, ``SpmRefusalIllegalBursts``


Four-tile random test
---------------------

In TOP-RANDOM every tile runs three workers at once, and each worker draws operations from a weighted mix.
The data region of a tile is cut into 256-byte zones, and a zone belongs to one operation at a time (whose
agents may share it byte by byte), so the model knows the order of the ops on every byte. Transfers read from source zones that are written only at
start-up and after a reset. Command and counter lines come from the event region, and every notification
address is an 8-byte slot of a mailbox zone. The seed also draws the network latency (2 to 16 cycles),
the extra delay per packet that reorders each class (up to 24 cycles), the chance that the network's input
from a tile stalls, which holds back credits (up to 0.3), pauses on the core port's R and B channels, and
the backpressure of the memory side on all five channels of each memory port (up to 0.3). The memory side
answers every burst 150 cycles after its address or last data beat, in any order across IDs.

Each tile also owns DRAM space behind its own memory port: 64 cached zones of 256 bytes, one way's span
apart, so that all of them fall in sets 0 to 3 and evict each other, and a non-cacheable area of 16 KiB
whose first kilobyte is the source of DRAM transfers and whose other zones are their destinations. Both are
written into memory at start-up and after a reset of the tile, when its cache holds nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Operation
   * - local
     - core loads and stores of every size and alignment in an own zone
   * - counter
     - a counter set through its set word, then one to four core adds that take it to zero; like the
       counters of transfers it notifies one to four addresses, of which some may fail the counter tile's
       own check (skipped and logged as refused commands)
   * - remote
     - core remote loads and stores in a zone of another tile
   * - shared
     - the target tile's own core loads and stores on one side of a random byte split of a zone, and at once
       on the other side remote loads and stores of another tile or a push it fires, so both write the same
       rows
   * - copy, push, pull, third
     - a command-buffer transfer of 1 to 1,024 bytes at any alignment, arguments stored in a random order:
       within the tile, to another tile (ack on the source or the destination), from another tile, and
       from a second tile into a third with the ack on the third; its counter may also get a core add
   * - refused
     - a command that breaks a transfer rule (size 0, bits above a field, an ack address outside the tile
       windows, a remote source whose ack is on another tile): nothing sent, its counter unchanged
   * - fault, remote_fault
     - protection faults at the core port, and remote ops to a region closed to packets
   * - timeout
     - a remote load whose RDATA the network holds past ``REMOTE_TIMEOUT``, then releases
   * - commit
     - a commit of the data region's own entry while its zones carry traffic, or a flip of a probe region's
       write permission followed by a store and a load
   * - cached
     - core loads and stores of every size and alignment on one to four cached zones, so that lines miss,
       merge and are evicted dirty; then, in three operations of ten, a clean of each of their lines by
       address, with or without invalidate, after which memory must hold the line as the model has it
   * - dram
     - a transfer from the DRAM source area into a zone of the own or another tile (ack on either), or from
       the own scratchpad into the DRAM area with the ack on the own tile, checked in memory byte by byte
       including the rest of its zones
   * - queue
     - a queue of 8 or 16 entries on the own tile with an enqueue stream and a dequeue stream running at
       once, each from the own core, another tile's core (enqueues only) and commands of other tiles that
       send 8-byte WRITEs; each stream waits for its last op to take effect, and neither has more ops than
       the body has entries, so the k-th dequeue must receive the k-th item; the descriptor must then read
       count 0 and the expected head. A dequeue packet names a slot on its own sender for its delivery
   * - queue_far
     - as queue, but a dequeue packet may name a slot on the queue's tile or on a third tile; it runs in
       ``RandomQueueFar`` only
   * - queue_full
     - a queue of 8 or 16 entries on the own tile, walked one op at a time to full and to full of parked
       reads, in a random order, and back to empty. Each op comes from the own core, another tile's core or
       a command of another tile. At full one or two more enqueues are refused (SLVERR, or a failure ACK
       that adds nothing and sets the sticky error), and at full of reads one or two more dequeues get the
       failure value, written anew before each. In half the operations an enqueue and a dequeue are then
       issued at once at the limit, and their order is read from the enqueue's answer or from the count.
       The queue model predicts every answer, every delivery with its stamp, domain and flags, and the
       descriptor after each op, and nothing may be logged
   * - core_dram
     - core loads and stores of every size and alignment in zones of the own DRAM area: non-cacheable beats
       on the memory port of a cache tile, remote ops to the memory tile from an spm tile. They run alone,
       as stores that a DRAM-source transfer must then carry, after a transfer into their zones whose bytes
       the loads must return, or at once with a transfer into the other bytes of the same zone
   * - walk
     - a lock of a random way 5 to 15 over sets 0 to 15 while the cached zones carry traffic, the new lines
       read zero, are written and read back after up to 2,000 cycles, then the unlock, after which the
       region faults
   * - malformed
     - a testbench packet to a random tile that breaks one rule of Receiving errors: an unknown opcode, an
       opcode in the wrong class, another tile's dest_tile, a payload across 256 bytes, a target or ack
       address outside the windows, an early or late tail, a length over 256 bytes, a READ returning outside
       the windows or acknowledged on another tile than its return, flits without a head, a failure RDATA
       with a partial payload; no reply, one MALFORMED at the receiver, and nothing written except the data
       flits ahead of a flit whose tail bit disagrees with the length, which may land
   * - poisoned
     - a WRITE, READ, RDATA or ACK with a poisoned head, a WRITE or RDATA with poisoned data flits, or one
       closed after some of its data flits by a poisoned tail as the network closes a packet at its sender's
       reset; one POISON at the receiver, a failure ACK with the WRITE's length for a WRITE with a good head,
       the ack counter's sticky error for an RDATA with a good head, no poisoned flit written
   * - stale
     - an ACK, failure ACK, RDATA or core reply with an incarnation the receiving tile no longer has, and a
       WRITE or READ stamped with such an incarnation for its ack tile, sent to any tile: the request is
       served, the reply is dropped at its tile and logged as stale, no byte lands and the counter is neither
       credited nor marked
   * - refill_error
     - cached loads and stores on lines whose refill reads fail on one or both rows, some loads waiting in
       one MSHR together: loads of those lines answer SLVERR, stores OKAY, and memory then holds the stores,
       or keeps its older copy when the line's writes fail too; the lines are read again once memory answers
   * - writeback_error
     - stores to lines whose writes fail, then an eviction, a clean (with or without invalidate) or a lock
       walk writes them back: memory keeps its older copy, which a later load returns
   * - dram_error
     - a transfer from own non-cacheable zones with failing source rows into a zone of the own or another
       tile: exactly the packets holding a byte of a failed row are poisoned and answered by failure ACKs, one
       local access error per failed burst, the counter short by those packets' bytes with its sticky error;
       or a transfer into own non-cacheable zones whose write bursts over failing rows fail, store nothing
       and credit nothing
   * - uncached_error
     - non-cacheable loads and stores of every size in a zone with failing rows: exactly the beats of those
       rows answer SLVERR, are logged and change nothing, the other beats take effect

The four error kinds give the memory side an error map over DRAM their op owns, and take it away before
the op ends. A row of the map answers SLVERR or DECERR on every read beat of it and on every write burst
that covers it, and a failed write stores nothing. Where the specification leaves the count of failed
transactions to timing (refills that stores merge into, evictions), the op counts the errors the memory
side answered and expects exactly that many local access errors. With one worker per tile, a diagnosis
setting, each of these ops also compares the tile's local access error count with its own errors as it ends.

In the run with two spm tiles (tiles 2 and 3) the spm tiles run every kind but cached, walk and the four
error kinds, and
their DRAM transfers reach the memory tile model on the network: a DRAM source sends READs there, whose
RDATAs credit the ack counter on the destination tile, and a DRAM destination sends WRITEs acknowledged
after the memory tile has stored them.

At random times one tile is reset as software would do it: requests to it stop and drain, its own
operations are cut in mid-flight, and after the walk it gets its regions back, a new incarnation, and its
entry in every other tile's table. Zones and mailbox slots that its cut operations wrote on other tiles drop
out of the compare. A packet that the network closes with a poisoned tail at the reset counts as one POISON
at its receiver.

Every malformed, poisoned and stale operation owns a zone of its receiver and a counter line, set to minus
the size of a good packet that follows the bad one into the same zone. Before the good packet the counter
must hold its value and the replies on the network must be exactly those predicted. The good packet must
land and take the counter to zero, so the receiver's link is seen to serve packets after the error. Where
the specification lets a data flit land or not, the zone must hold either the flit's bytes or the model's.

Checks: every load and every transfer's bytes against the model; per transfer, every byte landed once and
the acknowledgments total its size; exactly one notification per counter crossing; every queue delivery
that crosses the link matched to its item in FIFO order by the queue scoreboard; locked lines unchanged
under cached traffic; the memory port's protocol. At the end we require a quiet network with every credit
home and no flit sent for 300 cycles, no memory transaction open and no walk or maintenance busy, a compare
of every tile's data and probe regions, every cached zone read through the core, then every written cached
line cleaned and invalidated and all cached zones and the DRAM area compared in memory, and the error counts
of local and remote access faults, timeouts, refused commands, poisoned and malformed packets against the
operations that made them. Stale replies are counted as a lower bound, because resets and timeouts add
replies that arrive late by an amount the testbench does not know.
MSHRs, parked reads and transfer slots are not visible at the ports, so quiescence is judged from the
network, the memory port, the walk and maintenance status and the queue descriptors.


Directory coherence
===================

The memory tile's RTL is built and runs at its own bench (``dv/home/tb_mem_top.py``). The bench runs
``scn_mem_top`` alone, with agents that play caching tiles and DMA sources at its link and a memory behind
its AXI port that answers after 150 cycles, and the home's reference model (``dv/model/home.py``) gives
every expected value. The home's units also have unit benches under ``dv/unit``: the transaction
entries and directory pipeline (``home_core``), the packet slots (``home_nc``), the input, the row buffers,
the memory port, the reply output, the probe sender, the link and the registers. The tiles do not have
their side of the protocol yet (the COHERENT kind, the coherent line states, the probe engine and the third
class at the link), so no four-tile test below is written.

The tests below come from the coherence specification and the memory tile interface. They run four tiles
of the cache build, or two cache and two spm tiles where the test says so, with ``scn_mem_top`` at tile 8
in place of the memory tile model and the same memory behind it. The network model reorders each of the
three classes. A bench test runs at the memory tile's bench instead. Where a bench test already covers a
four-tile test's part at the home, the status names it, and the rest waits for the tile side. The
reference model gains the coherent line states of the tile, and it gives every expected value. Each
test sets ``PROBE_TIMEOUT``, ``UNBLOCK_TIMEOUT`` and ``REMOTE_TIMEOUT`` from the formulas of the coherence
specification, Timeouts, with the figures of its own traffic, and names those figures.

Every test checks that there is one order of the stores to each coherent line that agrees with every load
of it, from any tile, and with the DMA reads. At the end every tile cleans and invalidates its coherent
lines, and DRAM must then hold the model's value of every line that no reset or error has made unknown.
The error logs of the tiles and of the home must hold exactly the entries that the test caused, and the
home must have every transaction entry and packet slot free.

.. list-table::
   :header-rows: 1
   :widths: 12 56 10 22

   * - Id
     - Test
     - Kind
     - Status
   * - COH-1
     - Tile A's GETS of a line with no holder is granted E while the network holds the DATA back for 500
       cycles. Tile B's GETM of the line, sent meanwhile, waits at the home until A's UNBLOCK, so its
       PROBE_INV reaches A only after the fill. A's PROBE_ACK drops the line, and B's store and A's next
       load agree on one order
     - directed
     - home's part exists (a Get waits for the UNBLOCK ahead of it), unit bench of the entries and directory
       pipeline ``unblock_timeout``; four-tile test not yet written
   * - COH-2
     - A PROBE_SHARE and, in a second run, a PROBE_INV reach a MODIFIED line of tile A in the cycles
       around a victim choice of that line, a clean of it by address, and a reconfiguration walk over its
       way. The probe's arrival is swept from ten cycles before to ten cycles after the op that moves the
       line, so the probe op meets the line in the bank, in the write-back line during its copy-out, and
       copied out with its PUTM sent. Every PROBE_ACK carries the line's last stores, and a PUTM sent after
       the line was copied out is stale at the home
     - directed
     - not yet written
   * - COH-3
     - Tile A evicts a MODIFIED line while the network holds its PUTM. A is reset and brought back at a
       new incarnation, and its GETM of the line overtakes the PUTM. The home probes A, which answers not
       present, and grants M from DRAM. The old PUTM gets PUT_ACK with its data dropped, the home keeps A
       as owner, and tile B's GETS then receives A's new stores
     - directed
     - home's part exists, memory tile bench ``PutmDecisions`` and unit bench of the entries and directory
       pipeline ``incarnations``; four-tile test not yet written
   * - COH-4
     - Tile A evicts a MODIFIED line while the home probes it, with PROBE_SHARE for tile B's GETS and, in
       a second run, PROBE_INV for B's GETM. A answers from the write-back line with the data and counts
       as dropped, B receives A's stores, and A's PUTM arrives stale and gets PUT_ACK
     - directed
     - home's part exists, memory tile bench ``GetMeetsPutm`` (the PROBE_INV run) and ``PutmCrossesProbe``
       (the same crossing with the probes of a READ and a WRITE); four-tile test not yet written
   * - COH-5
     - Tiles A and B hold a line SHARED, with tile C as a third sharer, and A and B store to it in the
       same cycle. Both send GETM, and the one served second loses its copy to a PROBE_INV first. Both
       stores land, every later load sees them in one order, and C's copy is invalidated once
     - directed
     - home's part with two sharers and no third exists, memory tile bench ``GetsMeetGets``; four-tile test
       not yet written
   * - COH-6
     - Eight lines of one directory set are held, and a GETS to a ninth line of the set evicts a victim
       entry. In one run the victim is MODIFIED in one tile, whose data reaches DRAM, and in another it is
       SHARED by three tiles, which are all invalidated. The victim's holders then miss on it and read
       the value DRAM holds
     - directed
     - home's part exists, memory tile bench ``DirectoryEviction`` and unit bench of the entries and directory
       pipeline ``eviction_full_set``; four-tile test not yet written
   * - COH-7
     - Transfers whose DRAM side lies in a COHERENT region, from an spm tile and from a cache tile, read
       and write lines that another tile holds MODIFIED: whole lines, single bytes at a line's start,
       middle and end, and packets across two lines. A READ sees the cached stores and leaves the holder
       SHARED or INVALID as it kept; a WRITE invalidates every holder and lands over the written-back
       data
     - directed
     - home's part exists, memory tile bench ``ReadDecisions`` and ``WriteDecisions``; the transfers of the
       tiles are not yet written
   * - COH-8
     - A cache tile is reset while it holds coherent lines in S, E and M, has GETMs of its own in flight,
       and has a probe for another tile's GETM in its probe input. The probe's ``PROBE_TIMEOUT`` fires
       once and is logged, the probe is never sent again, and the other tile's GETM completes. A DATA that
       the network discards in the reset ends by ``UNBLOCK_TIMEOUT``, logged, and one that arrives after
       the walk is stale and still gets its UNBLOCK. One old GETM reaches the home only after the tile has
       taken its line again, and the home probes the tile before it grants the old GETM, so the tile's
       new stores reach DRAM. The tile's dirty lines from before the reset are lost. Software gives the
       tile a new incarnation and then its COHERENT entries, and the tile's GETS and GETM of those lines
       are served. An access on each of its ports in the first cycle it opens after the reset
     - directed
     - home's part exists (both timeouts, and an owner entry of an older incarnation probed), memory tile
       bench ``ProbeTimeout``, ``UnblockTimeout`` and ``GetsDecisions``; four-tile test not yet written
   * - COH-9
     - The memory tile is reset alone under coherent and DMA traffic. Waiting MSHRs and write-back lines of
       the tiles end after ``REMOTE_TIMEOUT`` with SLVERR and a log entry, and a dirty PROBE_ACK that the
       reset discards loses its line. In recovery mode GETS and GETM get a failure DATA, coherent DMA READ
       and WRITE get failure replies, non-coherent READ and WRITE are served as in normal mode, and a PUTM
       that finds no entry is written to DRAM. Software waits, cleans and invalidates every tile's coherent
       lines, gives the home a new incarnation and ends the mode, and coherent traffic then runs as before.
       A GETS, a PUTM and a READ reach the memory tile in the first cycle its link opens, and its AXI port
       keeps the AXI rules through the reset
     - directed
     - home's part exists, memory tile bench ``ResetInTraffic`` (only a READ in the first cycle),
       ``RecoveryMode`` and ``ResetInStream``; the tiles' timeouts and the four-tile test are not yet written
   * - COH-10
     - A GETM's directory eviction makes its victim line busy while the network holds the PROBE_INV to the
       victim's holder. A GETS of the victim line from another tile and a second request to the GETM's own
       line both wait, and each starts only after the eviction has rewritten the way. The victim line then
       has a new entry with the GETS tile as its only holder
     - directed
     - victim line part exists, memory tile bench ``RequestToVictimLine`` and unit bench of the entries and
       directory pipeline ``eviction_full_set``; the second request to the evicting Get's own line and the
       four-tile test are not yet written
   * - COH-11
     - The memory answers SLVERR to the DRAM read of a GETM whose MSHR holds merged stores. The line is
       installed MODIFIED with the stores, a word that the stores wrote whole is good, loads of the other
       words of the failed beat and stores that write part of them fail with SLVERR, and the home and the
       tile each log the error once. A failed DRAM write of a PUTM gets a failure PUT_ACK, and one of dirty
       data from a PROBE_ACK leaves DRAM with the older data; both are logged at the home
     - directed
     - home's part exists, memory tile bench ``DramReadErrors`` and ``DramWriteErrors`` and unit bench of the
       entries and directory pipeline ``dram_errors``; four-tile test not yet written
   * - COH-12
     - A single and a double flip in directory entries. The correctable entry is corrected, written back
       and logged, and its line's requests are served as before. The uncorrectable entry is logged as
       fatal and dropped, and the home keeps serving the other lines of the set
     - directed
     - exists, unit bench of the entries and directory pipeline ``directory_errors``, which serves the dropped
       way's line again but no other line of its set
   * - COH-13
     - A lock walk converts a way to scratchpad while a coherent refill targets that way, and in a second
       run while a probe for a MODIFIED line of that way is in flight. The walk waits out the refill, then
       drops the line if it is SHARED or EXCLUSIVE and sends PUTM if it is MODIFIED. The probe is answered
       from the bank or the write-back line, wherever its op meets the line, and no dirty data is lost
     - directed
     - not yet written
   * - COH-14
     - Two memory tiles, at tiles 8 and 9, set in every tile's ``MEMORY_TILE`` and in each home's
       ``HOME_GEOMETRY``. Coherent misses, PUTMs and DMA packets go to the home of their 4 KiB page, and a
       request for a line homed at the other memory tile is refused there and logged
     - directed
     - home's part exists, memory tile bench ``NotHomed`` and ``ManyRefusals``; four-tile test not yet written
   * - COH-15
     - The DRAM tests of the mixed build (TOP-MIXED-DRAM, TOP-MIXED-DRAM-SOURCE) against ``scn_mem_top``
       instead of the memory tile model: READ and WRITE packets of transfers and core remote ops to
       non-coherent DRAM, sent with the noncoherent bit set and served from packet slots, with the same
       packets and acknowledgments
     - directed
     - not yet written
   * - COH-16
     - Header errors at the home and at the tiles: a GETS from a tile that is not in the caching-tile
       table gets a failure DATA and is logged; a coherence opcode in the wrong class, a probe sent to an
       spm tile, and a PROBE_ACK or UNBLOCK that matches no waiting entry are dropped and logged; a DATA
       and a PUT_ACK from before their tile's reset are dropped as stale, and the DATA still gets its
       UNBLOCK
     - directed
     - home's part exists, memory tile bench ``UnknownTile``, ``MalformedPackets`` and ``StaleReplies``; the
       tiles' part is not yet written
   * - COH-17
     - Every line of one directory set is held busy by a running transaction, and a GETM that needs a way
       in that set waits. Requests to lines of that set, and the requests behind them, wait at the home's
       input until the GETM has its way, then run. Two GETMs waiting in one set both get a way, in either
       order
     - directed
     - exists with a GETS waiting, memory tile bench ``WaitForWay`` and unit bench of the entries and
       directory pipeline ``wait_for_way``; two waiting in one set not yet written
   * - COH-18
     - Latency of a coherent load that misses to a line with no holder, over a 4-cycle network with the
       memory answering after 150 cycles, from the load's AR handshake at the core port to its R beat;
       reported, no target
     - figure
     - not yet written
   * - COH-19
     - As COH-18, with the line held MODIFIED in another tile, so the data is probed out of that tile and
       passes through the home; reported, no target
     - figure
     - not yet written
   * - COH-20
     - An spm tile moves 64 KiB from a COHERENT region of DRAM into its scratchpad through the home agent
       over a 20-cycle network, the memory answering after 150 cycles and no line of the source held in
       a cache. Bytes per cycle from the first to the last reply flit at the link input and from the fire
       to the counter read at zero, as TOP-SPM-STREAM measures them; reported, no target
     - figure
     - not yet written
   * - COH-21
     - Bench test of the non-coherent targets of the architecture note (Home agent, Budgets): 64 KiB of
       non-coherent 256-byte READs offered at full rate, measured from the first to the last RDATA flit
       leaving the link, then the same of WRITEs, measured from the first to the last write beat on the
       memory port, then both at once. Coherent READ and WRITE streams with no holder are reported the
       same way. The bench's AXI monitor checks that no two outstanding reads, nor two writes, share an
       ID, and that no two outstanding accesses share a line
     - target
     - exists, memory tile bench ``BypassReadRate``, ``BypassWriteRate``, ``BypassBothWays`` and
       ``CoherentStreams``; figures in the architecture note, Home agent, Budgets
   * - COH-22
     - Bench test. Eight coherent 256-byte READs hold every entry while the memory holds their data back,
       and a ninth waits at the head of the input with non-coherent READs and WRITEs behind it. They are
       taken only in arrival order once entries free, and the same holds behind a non-coherent READ that
       waits for a slot. While ``HOME_CONTROL.ENABLE`` is clear neither kind is taken. A mixed run of
       coherent and non-coherent streams then reports bytes per cycle of each kind, and the reply output
       takes entries and slots in turn at packet boundaries; reported, no target
     - figure
     - mixed figure exists over both kinds together, memory tile bench ``BypassMixed``, and ENABLE cleared
       under traffic in ``EnableCleared``; the order test with every entry held not yet written
   * - COH-23
     - Bench test. A GETM's directory eviction takes a dirty answer for line X, and the memory holds back
       the response of its DRAM write. A non-coherent WRITE of X then waits, issues its write only after
       the eviction has ended, and is acknowledged after its own response, and DRAM ends with the WRITE's
       bytes. In a second run a non-coherent READ of X waits behind a PUTM of X and returns the PUTM's data
     - directed
     - first run exists, with a GETS's eviction, memory tile bench ``BypassHeldByEntry``; the second run's
       rule exists at the unit bench of the packet slots, ``EntryWriteFirst``, with an entry's write in place
       of the PUTM
   * - COH-24
     - Bench test. WRITEs that owe no reply (flags.core clear, ack address 0), coherent and non-coherent,
       three times as many as there are slots and entries, some with a poisoned data flit and some not
       homed here. No reply leaves for any of them, every slot and entry is freed, and traffic that then
       needs every slot and every entry is served. ``STATUS.IDLE`` reads 1 at the end
     - directed
     - exists without poisoned or refused WRITEs, memory tile bench ``NoReplyWrites`` (40 WRITEs) and unit
       bench of the packet slots ``SilentWrites``
   * - COH-25
     - An spm tile transfers 8 KiB from a non-cacheable region of DRAM that holds a COHERENT entry inside
       it, with a line of the COHERENT part MODIFIED in a cache tile, and in a second run transfers 8 KiB
       into that range. The packets of the COHERENT part carry the noncoherent bit clear, so the READ
       returns the cached stores and the WRITE invalidates the cached copy, and the other packets carry
       it set. A core remote load and store of the spm tile on each side of the nested entry do the same
     - directed
     - not yet written
   * - COH-26
     - Bench test. Once every WRITE slot has held another tile's packet, 128-byte WRITEs, non-coherent and
       coherent, are closed by the network after their head and after two data flits, and WRITEs of 128
       and 152 bytes arrive with one data flit too few or too many, also for lines of another home. A cut
       WRITE gets a failure ACK and writes only the rows that came. A malformed one gets no reply, one
       MALFORMED report and no other, and writes at most the rows before the flit that breaks its length. A
       coherent WRITE of part of a word that the owner's dirty answer marks bad gets a failure ACK, and DRAM
       keeps the older copy of that word. DRAM is compared whole after each packet
     - directed
     - exists, memory tile bench ``CutWriteAfterTwoFlits``, ``CutWriteAfterHead``, ``BypassWriteFlitShort``,
       ``BypassWriteFlitLong``, ``CutCoherentWrites``, ``BypassWriteFlitCounts``, ``CoherentWriteFlitCounts``,
       ``RefusedWriteFlitCounts`` and ``WritePartOfBadWord``
   * - COH-27
     - Bench test. WRITEs of one flit, of a partial last flit and of 256 bytes, coherent and non-coherent,
       with the core flag, an ack address or neither, are closed by the network after every data flit
       position and arrive with one data flit too few or too many, also in recovery mode. Others are
       poisoned at their head, at their first, a middle and their last data flit, and with a wrong flit
       count. After each, another tile's WRITEs take every WRITE slot or every entry again. PUTM and dirty
       PROBE_ACK data arrive cut, poisoned or with a wrong flit count. READs arrive with flits after their
       head, and another tile's READs then take every READ slot or every entry. Coherent WRITEs over a
       MODIFIED line meet a word its dirty answer marks bad, also cut or under a poisoned flit. Every byte that no landing flit carries keeps its value, the reply is none, an ACK or
       a failure ACK as Receiving errors in the interface specification and the memory tile interface
       say, and the log holds one report. DRAM is compared whole after each packet
     - directed
     - exists, memory tile bench ``CutWritesEveryFlit``, ``WriteFlitCountsEveryLength``,
       ``PoisonedWriteFlits``, ``CutLineData``, ``ReadsWithDataFlits``, ``WritesOverOwnedLines`` and
       ``BadWordUnderPoisonedFlit`` (``dv/home/tb_mem_cut.py``)

The first release's targets keep their tests in the top-level section, which run unchanged on tiles with
the third class.

Coherence model counterexamples
-------------------------------

Each counterexample of the two coherence models in the protocol models note becomes a directed test, named
as in that note. The message model's cases are four-tile tests, and the home pipeline model's cases are
tests of the home agent's own bench with the op timing forced. No four-tile test is written yet, and no
pipeline case is written with its timing forced. Where a bench test already meets a case at the home, or
the random test ``random_dense`` of the unit bench of the entries and directory pipeline must see the
bypass that a case needs, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counterexample
     - Tests
   * - dirty answer lost with its DATA
     - four-tile directed test, not yet written; the home writes a dirty answer to DRAM in memory tile
       bench ``GetmDecisions`` and closes a lost DATA in ``UnblockTimeout``, in separate tests
   * - Get from before a tile's reset
     - COH-8 (four-tile test not yet written); the home's probe of an owner listed under another
       incarnation, memory tile bench ``GetsDecisions`` and unit bench of the entries and directory
       pipeline ``incarnations``
   * - write-back line answering for an old listing
     - four-tile directed test, not yet written; the home refusing a dirty answer under another
       incarnation, unit bench of the entries and directory pipeline ``incarnations``
   * - Get timed out early
     - none: ``REMOTE_TIMEOUT`` within its bound rules the case out (coherence specification, Timeouts)
   * - probe without the write-back line (C1)
     - COH-2, COH-4 (four-tile tests not yet written)
   * - PUTM from before a reset (C3)
     - COH-3 (four-tile test not yet written); the stale PUTM at the home, memory tile bench
       ``PutmDecisions``
   * - probe timed out early (C4)
     - four-tile directed test, not yet written
   * - request to a victim line (C5)
     - memory tile bench ``RequestToVictimLine``; COH-10 (four-tile test not yet written)
   * - probe overtaking its line's DATA
     - COH-1 (four-tile test not yet written), with a DMA READ in place of the second GETM
   * - write missed by a read
     - not yet written; ``random_dense`` sees the write merged in C and in D
   * - two lookups of one line back to back
     - not yet written; ``random_dense`` sees the chain corrected in C and in D
   * - tail ended under a lookup
     - not yet written; ``random_dense`` sees the chain corrected in C and in D
   * - end applied at its last event
     - not yet written
   * - request to the victim line
     - without forced timing, unit bench of the entries and directory pipeline ``eviction_full_set``
       and memory tile bench ``RequestToVictimLine``; COH-10 (four-tile test not yet written)
   * - two entries behind an eviction
     - not yet written
   * - two misses in one cycle pair
     - not yet written; ``random_dense`` sees the held ways corrected in C and in D
   * - victim held by a transaction
     - not yet written
   * - way handed on
     - not yet written
   * - wake lost in the pipeline
     - not yet written; ``random_dense`` sees the held ways corrected in C and in D and waiting
       entries woken
   * - wake lost for good
     - unit bench of the entries and directory pipeline ``wait_for_way`` and memory tile bench
       ``WaitForWay``; COH-17


Requirements corner cases
=========================

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner case
     - Tests
   * - command arguments stored in reverse order, and one stored again after firing
     - BP-8, TOP-COMMAND
   * - an acknowledgment and a core store reaching the same counter in the same cycle
     - TOP-ACK-STORE
   * - queue reads arriving before any write while the queue body wraps
     - TOP-QUEUE-WRAP
   * - converting a way to scratchpad while a refill targets it
     - RC-1
   * - a correctable tag error on a locked counter line
     - BP-6, BP-11, TOP-ECC-COUNTER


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
     - miss unit checker; cache top memory tests (scratchpad contents read back under cached traffic,
       memory compared with the model after a flush); RC-1, MS-4, MS-7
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


Coverage
========

``make test`` builds every bench with Verilator's line and branch coverage and the cover properties of the
bound checkers, and writes one data file per run. ``make coverage`` merges them with ``verilator_coverage``
and reports the lines and branches of the shipped RTL (the files of both builds' lists, without macro
models and checkers) per unit and in total against the 90% target, then the cover points below. Exclusions
stand in ``dv/coverage_exclusions.txt``, each with its reason. A figure short of its target fails the target
unless ``dv/coverage_shortfalls.txt`` names it with its reason, and the report prints it as unmet either way.
Missing data, a shipped file with procedural code but no data, an unparsed line or a missing section fails
the target. Verilator places line points on procedural blocks and branch points on their if and case arms;
continuous assignments carry no point, so they are outside both figures.


Cover points
============

Each cover point is counted by cover properties in the bound checkers, which Verilator records with
``--coverage-user`` in every run of ``make test``. ``make coverage`` reports a point as hit when every
property named for it was hit at least once in some run. A point marked none has no cover property yet and
is reported as missed.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Id
     - Cover point
     - Cover properties
   * - CV-1
     - every line state change through the control alias, from every locked state to every locked state
     - ``scn_queue_checker.c_scratchpad_to_command``, ``scn_queue_checker.c_scratchpad_to_counter``,
       ``scn_queue_checker.c_scratchpad_to_queue``, ``scn_queue_checker.c_command_to_scratchpad``,
       ``scn_queue_checker.c_command_to_counter``, ``scn_queue_checker.c_command_to_queue``,
       ``scn_queue_checker.c_counter_to_scratchpad``, ``scn_queue_checker.c_counter_to_command``,
       ``scn_queue_checker.c_counter_to_queue``, ``scn_queue_checker.c_queue_to_scratchpad``,
       ``scn_queue_checker.c_queue_to_command``, ``scn_queue_checker.c_queue_to_counter``
   * - CV-2
     - slot rule holding a grant: a head held by it while the bank could grant, the bank left idle by it, a
       younger head held off behind it
     - ``scn_xbar_bank_arbiter_checker.c_slot_rule_hold``, ``scn_xbar_bank_arbiter_checker.c_slot_rule_idle``,
       ``scn_xbar_bank_arbiter_checker.c_slot_rule_hold_off``
   * - CV-3
     - the starvation bound reached
     - ``scn_xbar_bank_arbiter_checker.c_starvation_bound``
   * - CV-4
     - a nack with core ops in both T1 and X
     - ``scn_xbar_bank_arbiter_checker.c_nack_t1_and_x``
   * - CV-5
     - nacks for each cause: no transfer slot, no follow-on entry, counter slot allocator lost, counter slot
       busy, queue records pending, EVICTING line, secondary miss that cannot merge, no MSHR, allocation
       blocked by reconfiguration, no victim, non-cacheable line already in an MSHR, non-cacheable store busy
     - ``scn_tag_pipe_checker.c_nack_no_transfer_slot``, ``scn_tag_pipe_checker.c_nack_no_follow_entry``,
       ``scn_tag_pipe_checker.c_nack_counter_allocator``, ``scn_tag_pipe_checker.c_nack_counter_busy``,
       ``scn_tag_pipe_checker.c_nack_queue_records``, ``scn_tag_pipe_checker.c_nack_evicting``,
       ``scn_tag_pipe_checker.c_nack_secondary_miss``, ``scn_tag_pipe_checker.c_nack_no_mshr``,
       ``scn_tag_pipe_checker.c_nack_allocation_blocked``, ``scn_tag_pipe_checker.c_nack_no_victim``,
       ``scn_tag_pipe_checker.c_nack_uncached_line``, ``scn_tag_pipe_checker.c_nack_uncached_store``
   * - CV-6
     - output FIFO full and credits at zero; flow-through from an empty FIFO
     - ``scn_data_bank_checker.c_fifo_full``, ``scn_xbar_bank_arbiter_checker.c_credits_zero``,
       ``scn_data_bank_checker.c_flow_through``
   * - CV-7
     - forwarding from D2 and from D3; tag bypass from T2, from D1 and from the tag write of the cycle before
     - ``scn_data_bank_checker.c_forward_d2``, ``scn_data_bank_checker.c_forward_d3``,
       ``scn_tag_pipe_checker.c_tag_bypass_t2``, ``scn_tag_pipe_checker.c_tag_bypass_d1``,
       ``scn_tag_pipe_checker.c_tag_bypass_written``
   * - CV-8
     - every burst type, length class (INCR of 1, 2 to 16, 17 to 255 and 256 beats, WRAP of 2, 4, 8 and 16)
       and AxSIZE (0 to 5, above 5) on each channel; zero-strobe beats; narrow beats of every size at every
       aligned lane since reset, on each channel
     - ``scn_core_port_checker.c_read_fixed``, ``scn_core_port_checker.c_read_incr``,
       ``scn_core_port_checker.c_read_wrap``, ``scn_core_port_checker.c_read_incr_single``,
       ``scn_core_port_checker.c_read_incr_short``, ``scn_core_port_checker.c_read_incr_long``,
       ``scn_core_port_checker.c_read_incr_longest``, ``scn_core_port_checker.c_read_wrap_2``,
       ``scn_core_port_checker.c_read_wrap_4``, ``scn_core_port_checker.c_read_wrap_8``,
       ``scn_core_port_checker.c_read_wrap_16``, ``scn_core_port_checker.c_read_size_0``,
       ``scn_core_port_checker.c_read_size_1``, ``scn_core_port_checker.c_read_size_2``,
       ``scn_core_port_checker.c_read_size_3``, ``scn_core_port_checker.c_read_size_4``,
       ``scn_core_port_checker.c_read_size_5``, ``scn_core_port_checker.c_read_size_over``,
       ``scn_core_port_checker.c_write_fixed``, ``scn_core_port_checker.c_write_incr``,
       ``scn_core_port_checker.c_write_wrap``, ``scn_core_port_checker.c_write_incr_single``,
       ``scn_core_port_checker.c_write_incr_short``, ``scn_core_port_checker.c_write_incr_long``,
       ``scn_core_port_checker.c_write_incr_longest``, ``scn_core_port_checker.c_write_wrap_2``,
       ``scn_core_port_checker.c_write_wrap_4``, ``scn_core_port_checker.c_write_wrap_8``,
       ``scn_core_port_checker.c_write_wrap_16``, ``scn_core_port_checker.c_write_size_0``,
       ``scn_core_port_checker.c_write_size_1``, ``scn_core_port_checker.c_write_size_2``,
       ``scn_core_port_checker.c_write_size_3``, ``scn_core_port_checker.c_write_size_4``,
       ``scn_core_port_checker.c_write_size_5``, ``scn_core_port_checker.c_write_size_over``,
       ``scn_core_port_checker.c_write_zero_strobe``, ``scn_core_port_checker.c_read_narrow_lanes``,
       ``scn_core_port_checker.c_write_narrow_lanes``
   * - CV-9
     - every error class logged; two classes in one cycle
     - ``scn_err_log_checker.c_ecc_corrected``, ``scn_err_log_checker.c_ecc_uncorrected``,
       ``scn_err_log_checker.c_local_access``, ``scn_err_log_checker.c_remote_access``,
       ``scn_err_log_checker.c_reply_dropped``, ``scn_err_log_checker.c_stale_reply``,
       ``scn_err_log_checker.c_poison``, ``scn_err_log_checker.c_malformed``,
       ``scn_err_log_checker.c_timeout``, ``scn_err_log_checker.c_slots_exhausted``,
       ``scn_err_log_checker.c_fire_overflow``, ``scn_err_log_checker.c_command_refused``,
       ``scn_err_log_checker.c_two_classes``
   * - CV-10
     - every opcode in both directions, with and without the core flag; failure replies; counted at the head
       flit of an unpoisoned packet where NI-out and NI-in send and where NI-in receives
     - ``scn_ni_out_checker.c_sent_write``, ``scn_ni_out_checker.c_sent_write_core``,
       ``scn_ni_out_checker.c_sent_read``, ``scn_ni_out_checker.c_sent_read_core``,
       ``scn_ni_in_checker.c_sent_ack``, ``scn_ni_in_checker.c_sent_ack_core``,
       ``scn_ni_in_checker.c_sent_rdata``, ``scn_ni_in_checker.c_sent_rdata_core``,
       ``scn_ni_in_checker.c_received_write``, ``scn_ni_in_checker.c_received_write_core``,
       ``scn_ni_in_checker.c_received_read``, ``scn_ni_in_checker.c_received_read_core``,
       ``scn_ni_in_checker.c_received_ack``, ``scn_ni_in_checker.c_received_ack_core``,
       ``scn_ni_in_checker.c_received_rdata``, ``scn_ni_in_checker.c_received_rdata_core``,
       ``scn_ni_in_checker.c_sent_ack_failure``, ``scn_ni_in_checker.c_sent_rdata_failure``,
       ``scn_ni_in_checker.c_received_ack_failure``, ``scn_ni_in_checker.c_received_rdata_failure``
   * - CV-11
     - poison on the head, on a middle flit and on the tail
     - ``scn_noc_if_checker.c_poison_head``, ``scn_noc_if_checker.c_poison_middle``,
       ``scn_noc_if_checker.c_poison_tail``
   * - CV-12
     - queue count at N, -N, 0, and the head wrapping; each size code
     - ``scn_queue_checker.c_count_full``, ``scn_queue_checker.c_count_parked_full``,
       ``scn_queue_checker.c_count_zero``, ``scn_queue_checker.c_head_wrap``,
       ``scn_queue_checker.c_size_code_0``, ``scn_queue_checker.c_size_code_1``,
       ``scn_queue_checker.c_size_code_2``, ``scn_queue_checker.c_size_code_3``,
       ``scn_queue_checker.c_size_code_4``, ``scn_queue_checker.c_size_code_5``,
       ``scn_queue_checker.c_size_code_6``
   * - CV-13
     - counter crossing by ACK, by store, by both in one cycle (an ACK and a core store added to one counter
       back to back, one of them crossing)
     - ``scn_data_bank_checker.c_crossing_by_ack``, ``scn_data_bank_checker.c_crossing_by_store``,
       ``scn_data_bank_checker.c_crossing_ack_and_store``
   * - CV-14
     - pending-fire saturation
     - ``scn_event_checker.c_pending_saturated``
   * - CV-15
     - all 64 counter slots and all 64 transfer slots in use
     - ``scn_event_checker.c_all_counter_slots``, ``scn_event_checker.c_all_transfer_slots``
   * - CV-16
     - every one of the 128 incarnation table entries used as a stamp, counted at the table's read ports since
       reset; the own entry counts as used, because the own INCARNATION stands for it
     - ``scn_csr_checker.c_all_stamps``

Protocol model counterexamples
==============================

Each counterexample of the protocol models note is a directed test. The cases are named as in that note.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counterexample
     - Tests
   * - grant rule checked one stage early
     - XB-2
   * - fire pending in D2
     - BP-4
   * - younger store overtakes a nacked control-alias store
     - BP-3
   * - acknowledgment after leaving COUNTER
     - ``dv/system/tb_network_paths.py`` ``AckAfterLeavingCounter``
   * - poisoned word under a narrow store
     - BP-5
   * - partial store then full write
     - BP-1
   * - reply to a third tile
     - tag pipe ``queue_failure_keeps_stamp``; TOP-THIRD-TILE (an RDATA of a remote pull)
   * - stale incarnation table
     - NI-3 and NI-in ``queue_stale_delivery`` at the network input; TOP-RESET-TRAFFIC;
       ``dv/system/tb_network_paths.py`` ``StaleIncarnationEntry`` (an ACK)
   * - notification lost to a reset
     - ``dv/system/tb_network_paths.py`` ``NotificationLostToReset``
   * - reply landing on a queue word
     - NI-4 and NI-in ``queue_reply_on_queue_word`` at the network input; tag pipe
       ``queue_replies_and_plain_words``; TOP-REPLY-QUEUE
   * - follow-on space
     - NI-in ``queue_follow_space``; event ``test_follow_entries``; four tiles planned
   * - remote core dequeue lost to a reset
     - TOP-DEQUEUE-RESET

The design review table names the tests that cover each of its rows.


Formal
======

``make formal`` runs SymbiYosys on the wrappers in ``dv/formal``. Each wrapper drives one unit from free
inputs under the assumptions its neighbours guarantee, starts in reset and states each property as an
immediate assertion, because Yosys proves only that form. The same property runs in every simulation as
concurrent SVA in the unit's bound checker. A bounded proof holds for every input sequence up to its depth
from reset. An undecided proof, a time-out or a failure fails the target.

.. list-table::
   :header-rows: 1
   :widths: 18 18 34 12 18

   * - Proof
     - Unit and size
     - Property
     - Depth
     - Checker property
   * - ``bank_fifo_order``
     - bank output FIFO, 3 entries
     - responses leave in push order, none lost or duplicated; valid and full follow the count
     - 16 cycles
     - data bank ``a_fifo_order``, ``a_fifo_held``, ``a_fifo_credit``
   * - ``xbar_queue_order``, tasks ``replay`` and ``plain``
     - crossbar queue, 2 entries, core queue with replay and plain queue
     - ops issue in push order, and after a rewind issue starts again at the oldest op not retired; the
       candidate is valid exactly while an op waits to issue; no push finds the queue full
     - 16 cycles
     - crossbar queue ``a_issue_order``, ``a_count_range``, ``a_issued_range``, ``a_no_overflow``
   * - ``xbar_progress``, tasks ``queues`` and ``scrub``
     - one bank's grant with a core queue and a plain queue of 2 entries; ``scrub`` adds scrub requests and
       rows from free inputs, at a patience of 8 counted cycles
     - a queue head is granted within its bound in cycles with bank ready and credit (19 at two requesters
       without scrub checks); a scrub request is granted within the patience plus 3 (11)
     - 30 cycles (``queues``), 20 cycles (``scrub``)
     - crossbar arbiter ``a_starvation_bound``, ``a_scrub_bound``
   * - ``noc_in_credits``
     - link input buffer, 8 flits
     - buffered flits, owed slots, the credit on the wire and the sender's credits add up to 8; no flit
       finds the buffer full; no credit before init is done
     - unbounded
     - link ``a_in_credit_bound``, ``a_in_no_overflow``, ``a_credit_after_init``
   * - ``noc_out_credits``
     - link output, 3 credits per class
     - no flit leaves for the link without a credit; credits held, the flit in the link register and the
       slots the network owes add up to the limit, so credits never pass it or fall below zero
     - unbounded
     - link ``a_out_with_credit``, ``a_out_credit_bound``, ``a_out_credit_count``
   * - ``miss_replace_victim``
     - tree pseudo-LRU of one set, 16 ways
     - a victim is found exactly when a way is INVALID or CLEAN, or DIRTY with the write-back line free,
       and not blocked; the victim is such a way, an empty way first, so a locked, EVICTING or blocked
       way is never chosen; a touch points every node of its path away from the touched way
     - unbounded
     - tag pipe ``a_victim_found``, ``a_victim_usable``, ``a_victim_empty_first``; miss unit
       ``a_victim_unlocked``
   * - ``miss_ownership``, tasks ``plain`` and ``poison``
     - T2 decode and one bank's miss slice, 2 MSHRs, one set of 16 ways, 16 sets a tile, 8 tags;
       ``poison`` adds a free uncorrectable flag per way
     - at most one MSHR holds a line and one refill a way; a way under refill or copy-out stays EVICTING,
       so it is never a victim nor converted; fills and copy-out reads meet that way; a fill follows the
       copy-out of its victim
     - 5 cycles (32 before the miss unit registered its load claims and store captures; cycle 6 now takes
       the solver more than ten minutes)
     - miss unit ``a_one_mshr_a_line``, ``a_fill_closed``; miss slice ``a_fill_after_copy``; tag pipe
       ``a_refill_way_reserved``
   * - ``miss_ownership``, task ``induction``
     - as ``poison``
     - at most one MSHR holds a line; a fill follows the copy-out of its victim
     - unbounded
     - miss unit ``a_one_mshr_a_line``; miss slice ``a_fill_after_copy``, with the invariants
       ``a_copy_while_open``, ``a_fill_when_closed``, ``a_filled_after_fill``
   * - ``counter_slots_owned``
     - counter slot table, 64 slots, 8 banks
     - a slot is owned exactly after a claim of it and until its release, a claim takes a free slot, and
       none is free only when all are owned; each slot's pending fires equal its fires less its drains,
       saturating at 63; a notification is offered only for pending fires that NI-out does not hold; the
       busy answer is exact; lost fires are reported
     - unbounded
     - event ``a_claim_free``, ``a_slot_taken_by_claim``, ``a_slot_freed_by_release``,
       ``a_drain_by_offer``, ``a_offer_pending``, ``a_lost_fires_reported``
   * - ``queue_parked_reads``
     - queue rule on one descriptor, every ring size from 8 to 512 entries
     - the count stays within the ring; a dequeue is served, refused with the failure value when the
       ring is full of parked reads, or parked at the free end; an enqueue while reads are parked is never
       refused and answers the oldest; a parked read with k reads ahead is answered by the (k+1)th enqueue
       and its body slot is never overwritten before
     - unbounded
     - queue ``a_count_range``, ``a_enqueue_takes_parked``, ``a_read_parks_at_tail``,
       ``a_full_parked_refused``
   * - ``queue_follow_drain``, task ``order``
     - follow-on entries, 8 banks of 2
     - each bank's records reach NI-in in push order, none lost or duplicated; no push finds its FIFO full;
       the live entries are those from the head on
     - unbounded
     - follow-on ``a_no_overflow``, ``a_live_entries``, ``a_tail_after_used``, ``a_live_window``
   * - ``queue_follow_drain``, task ``eager``
     - as above, with NI-in taking every record shown
     - a record leaves within 16 cycles of its push
     - 32 cycles
     - follow-on ``a_drain_turn``, which counts records of other banks instead of cycles
   * - ``bank_slot_rule``
     - tag pipe and data bank of one bank, 16 sets a tile, RAM contents free
     - the op entering D1 reads and writes only the halves that its grant declared; a D3 write is the op
       that entered D1 three cycles before; given the crossbar's slot rule at the grant, no RAM half is
       asked for a read and a write in one cycle
     - unbounded
     - tag pipe ``a_reads_declared``, ``a_writes_declared``; data bank ``a_write_from_d1``,
       ``a_slot_rule``

The FIFO and queue wrappers fill every payload bit from a two-bit sample. Those units never look into the
payload, so any two entries can still differ, and proofs over the full width did not finish in ten
minutes. The bounded proofs use abc's bmc3. An unbounded proof of the FIFO with abc pdr passed at full width
but took six minutes, which is past the budget of the CI run.

The progress wrapper drives the real queues and the arbiter and models the bank around them: it nacks
only a live core op in T2, pops only rows that reached the output FIFO, and stays ready once ready. It
counts waits as the checker does. abc pdr ran ten minutes on the ``queues`` task without deciding it,
so both tasks are bounded. At 30 cycles a head that waits past 19 counted cycles is found if its wait
starts in the first ten cycles after reset. With scrub checks the heads' bound is 229 cycles at a patience
of 8, past the depth, so the ``scrub`` task checks the scrub bound only.


The unbounded proofs of the pseudo-LRU, the counter slots, the queue rule, the follow-on order and the slot
rule close by k-induction in yices. Their wrappers also assert the invariants that make the induction
close, such as the slot table's ownership vector equalling the claims and releases seen. The miss and
slot-rule wrappers read the package with 16 sets a tile, so that the tag walk after reset ends in two
cycles. The miss wrapper starts from any tag set without EVICTING ways or duplicate lines, so dirty
victims are reached within the bound. Its data bank answers a slice op one cycle after T2, and it takes
maintenance ops only as the miss unit and the reconfiguration walk issue them. In its ``poison`` task
every tag entry may be uncorrectable in any cycle. Before the fix of review row R51 that task failed in
three cycles: a miss reserves way 0 as EVICTING, the entry turns uncorrectable, and a walk's unlock makes it
INVALID (a lock would make it SCRATCHPAD) while the refill is still due to write it.

Two of the miss wrapper's properties, one MSHR a line and a fill after its copy-out, close by 1-induction
in yices with three invariants of the miss slice and one of the wrapper's own bank answer (the
``induction`` task, about 20 seconds). The ownership of ways stays bounded. abc bmc3 proved 6 cycles of
the ``poison`` task in 490 seconds (364 CPU seconds) at a load of about 40, past what CI allows it. abc pdr
ran 20 minutes on that task without deciding it, and smtbmc with yices reached 5 cycles in about a minute
but not 6 in ten. We also tried k-induction of every property in yices and bitwuzla on a trial copy of the
wrapper with about 30 invariants added (every MSHR and the write-back line on set 0, the copy-out owner and
its way, the fill and bank response stages, distinct tags of valid ways). Each counterexample to induction
found in the first rounds was unreachable and was closed by one of them, but once the tags of the ways
were among them neither solver decided an induction step in 15 minutes, so those invariants were not kept.

One run of ``scripts/formal.py`` with all of the proofs above, two at a time, took 271 seconds and 275 CPU
seconds on a machine shared with other jobs (a load of about 40).

Not proved yet: the starvation bound of the crossbar beyond these depths and at more than two requesters,
which its checker asserts in simulation.

Gate-level checks
=================

``make gates`` runs outside CI. It synthesizes each build at 128 KiB with the configuration of ``make synth``
(the flow's synthesis step on ASAP7, units kept as blocks) and simulates the Yosys netlist in Icarus Verilog
with the RAM models of ``rtl/models.f`` and the platform's RVT cell models, without timing. Both checks of a
build run on one compiled netlist through cocotb:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Pass condition
   * - ``reset_from_x``
     - Every flop and every RAM word starts unknown. Inputs are idle and known, and
       both resets are held for 8 cycles. From the first cycle after reset until 200 cycles after the
       core port opens, sampled in mid-cycle, every valid, ready, credit, ``apb_pready`` and ``irq_o``
       is 0 or 1, and the id, response, last and framing fields of a port are 0 or 1 while its valid
       is high. The core port must open within 20,000 cycles.
   * - top-level test
     - ``HitLatency`` of the cache top (cache build) and ``SpmAbsentUnits`` of the spm top (spm build), as
       in ``make test`` but with seed 1 and from the unknown start. The bound checkers are not in the
       netlist, so no assertion runs.

Data buses are not checked, because the specification leaves them free while their valid is low.

Every flop of the netlist starts at X, those that the RTL never resets included, and so does every word of
the RAM models. A control register left out of the reset therefore stays unknown after reset and fails the
check once it steers an output.

The spm netlist of an earlier version failed here, and until then the testbench started flops without
reset at 0 or 1, which hid any missing reset. We synthesized that version again and traced it. Bit 0 of
NI-in's job head pointer (``head_q`` of the job tracker) stayed unknown through reset, and bit 1 turned
unknown in the first cycle after it. In that netlist the reset is not the last term of the pointer's
next-value logic, and during reset that logic (176 cells) still depends on 40 job header flops of unused
entries, which the RTL never resets. The RTL resets the pointer outright, so this was masking lost in the
mapping and not a missing reset. No cell of that logic resolves to a known value when its own unknown
inputs are tried at 0 and 1, so no cell could be named for a fixed starting value.

The netlists of this version pass both checks with every flop at X, and in a dump of the spm build's
reset check no flop that is known after reset turns unknown in the first 290 cycles. The NI-in RTL is the
same in both versions, so the mapping of a unit can change with the rest of the design, and a later netlist
can again lose a reset or mask that the RTL has. Such a failure is traced to its cells before any flop is
given a starting value. To see that the check catches a missing reset, we removed the reset of the valid
register of NI-in's reply output in a copy of the tree. The spm netlist of that copy failed
``reset_from_x`` with ``s_axi_rvalid`` unknown from cycle 265 after reset to the end of the check.

Results of ``make gates`` with every flop starting at X, on the eight-core build host at a load of about
20, with layout runs beside it. The cache build's synthesis ran beside another synthesis of the spm build,
and the Icarus steps ran one build at a time. Memory is the peak resident size of Yosys and of the Icarus
step, whose compiler sets it:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Synthesis
     - Icarus compile
     - ``reset_from_x``
     - Top-level test
   * - cache
     - 967,378
     - 40 min (2,392 s), 2.0 GiB
     - 136 s, 9.4 GiB
     - passed, every output known from the first cycle, core port open 17 cycles after reset, 217
       cycles checked, 130 s
     - ``HitLatency`` passed, 6 cycles, 154 s
   * - spm
     - 706,051
     - 32 min (1,916 s), 1.5 GiB
     - 93 s, 6.9 GiB
     - passed, every output known from the first cycle, core port open 257 cycles after reset, 457
       cycles checked, 144 s
     - ``SpmAbsentUnits`` passed, 138 s

The times of the two checks include loading the compiled netlist.
