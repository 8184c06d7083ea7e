# Stralsund-CNI

Stralsund-CNI is the per-tile L2 of a 128-tile packet-processing and inference accelerator. One SRAM array of
512 KiB, 16 ways of 64-byte lines in eight banks, is shared at run time between a write-back cache, a
user-addressable scratchpad and the state of a cache-integrated network interface: command buffers for
user-level RDMA, counters with notifications, and multi-reader queues. The design is hand-written
SystemVerilog for one 360 MHz clock in the ASAP7 flow, in two builds: `cache` for the control tiles and
`spm` for the compute tiles.

```
              AXI4 slave (core L1)                    APB4 registers
                      |                                     |
               +--------------+   lookups   +---------+  +---------+   +-------------+
               | scn_core_port|------------>| scn_art |<-| scn_csr |-->| scn_reconfig|
               +--------------+             +---------+  +---------+   +-------------+
                 |        | remote ops          ^ ^          ^ error log        | walk ops
                 |        v                     | |          |                  v
                 |   +------------+  commands  +-----------+ |           +-------------+
                 |   | scn_ni_out |<-----------| scn_event | |           |  scn_miss   |====> AXI4 master
                 |   |            |--------------------------DRAM bursts>| MSHRs, WB,  |   (cache build)
                 |   +------------+            +-----------+ |           | PLRU, maint |
                 |     |       ^                  ^          |           +-------------+
                 v     v       |                  |          |             |  refills, write-backs
          +-------------------------------------------------------------------------+
          |  scn_bank_xbar: per-requester per-bank queues, oldest-first grant,       |
          |  return arbiters (core, NI-in, NI-out, refill and write-back)            |
          +-------------------------------------------------------------------------+
               |  x8 banks
          +--------------------------------------+
          | scn_tag_pipe  X T1 T2 D1             |  tags with SECDED, line states,
          | scn_data_bank       D1 D2 D3         |  event rules, data with SECDED,
          +--------------------------------------+  patrol scrubber
                 ^                 |
          +------------+     +-----------+
          | scn_ni_in  |<----| scn_noc_if|<==== network link, request and reply classes
          +------------+---->+-----------+====>
```

The interface specification (`doc/interface.rst`) says what is seen at the ports and registers. The
architecture note (`doc/architecture.rst`), the review table (`doc/design_review.rst`), the test plan
(`doc/test_plan.rst`) and the protocol models note (`doc/models.rst`) sit beside it. Software sees the block
through `sw/include/scn_regs.h`.

## What works now

- Both tops are thin wrappers around one tile body, `scn_tile`, whose parameter selects the build.
  `scn_cache_top` contains every unit. `scn_spm_top` leaves out tag compare, the miss unit, the
  reconfiguration walk and the memory port, and starts with all 512 KiB as scratchpad.
- Core port: AXI4 slave with 256-bit data and eight IDs, INCR and WRAP bursts, narrow and unaligned transfers
  with strobes, per-ID order, protection checks through the region table with SLVERR and an error-log entry,
  exclusive accesses answered OKAY with no write. Each beat is looked up one cycle before it issues, in its
  handshake cycle when the port is idle, so a hit still answers in six cycles. Miss unit answers share the
  return path with NI-out's completions. A refused answer stops the issue of remote ops until it is taken,
  so it waits at most four cycles. In the spm build, DRAM-space beats go to the memory tile named in
  `MEMORY_TILE` as remote ops.
- Miss unit (cache build): a write-back, non-blocking L2 with 16 MSHRs (two per bank) that merge missing
  stores into a 64-byte line buffer under a byte mask, missing loads answered from the buffer after the
  refill, tree pseudo-LRU that skips locked, EVICTING and reconfiguration-blocked ways, an eight-line
  write-back buffer (one line per bank), non-cacheable DRAM loads and stores, and the 256-bit AXI4 master
  shared in round robin with NI-out's DRAM bursts. Clean, invalidate and both, by address or by set and
  way, from the maintenance registers, retried while the line has a refill or write-back in flight. The
  reconfiguration walk writes dirty lines back, waits out refills of the way and can be aborted. A refill
  that fails writes the bytes of the stores merged into it to memory under their strobes.
- Bank crossbar: per-requester queues of two ops for every bank, oldest-first grant with a starvation bound
  of 47 counted cycles with four requesters, same-line order across requesters and the slot rule of the
  single-port RAM halves.
- Memory port isolation (cache build): `scn_mem_isolator`, on the port's own reset `mem_rst_ni`, keeps the
  AXI rules through a reset of the tile alone. It holds addresses and write data in slices the tile's reset
  does not clear, closes cut write bursts with zero-strobe beats and discards old responses before a new
  address leaves. It adds one cycle to addresses and write data at full rate, none to responses.
- Reconfiguration and accesses in flight: the region table keeps a lookup epoch that every lookup takes. The
  core port, NI-in and NI-out report, per epoch, the reads and writes they looked up that their banks have
  not yet answered (DRAM bursts on the direct path, WRITE, READ and RDATA packets, local sources and
  notifications included). An unlock flips the epoch as it removes its entry and a lock as it starts, and
  the walk sends its first line op only once no access of the earlier epoch is unanswered, so no byte
  looked up under a region's old owner is read or written after the region is locked for a new one
  (review rows R52 and R53). A lock or unlock op leaves an uncorrectable tag entry alone while a refill or
  the write-back line holds its way, and rewrites it once the way is free (R51).
- Line states and the control alias: SCRATCHPAD, COMMAND, COUNTER and QUEUE lines, zeroing on entering
  SCRATCHPAD, command arguments stored in any order with atomic capture, counters with add-on-store, set word,
  acknowledgment adds and zero-crossing fires into 64 counter slots, and multi-reader queues with parked
  reads in the body, used by local and remote cores and by packets, with deliveries on the reply class to
  any tile, stamped as the dequeue issues from read ports of the incarnation table of their own. A line
  leaves QUEUE only once no follow-on record of it waits. Core ops that a line refuses are logged with the
  access's domain at the beat address.
- SECDED on tags and data, read-modify-write for partial stores, forwarding, the D3-only write rule, poisoned
  words that stay uncorrectable under narrow stores, and write-backs that send an uncorrectable word with its
  strobes off, so memory keeps its older copy of those eight bytes and the rest of the line is written. A
  patrol scrubber in every bank, set up in `SCRUB_CONTROL`, checks data rows and tag entries in cycles in
  which no request waits for the bank, rewrites what it corrects through the bank pipeline and counts what
  it finds. A check that has waited 64 counted cycles goes ahead of the queues, so it is granted within 67. Errors met by a packet are logged with the packet's source tile.
- The network interface: credit link with own-tile loopback, NI-in executing WRITE, READ, ACK and RDATA with
  reply-space reservation, NI-out with 64 transfers, remote pull, DRAM sources and destinations (bursts
  through the memory port in the cache build, packets to the memory tile in the spm build), notifications
  and core remote ops with timeouts. In the cache build, DRAM data bound for the own scratchpad never enters
  the link: NI-out writes each burst's rows through its own bank port as the burst returns, in any order,
  looks the destination up once the data arrives, and adds each burst's bytes to the ack counter itself. NI-in gives its bank port to request rows first, and a reply op takes
  it after at most 10 lost slots.
- Four tiles joined by a reordering network model, all of the cache build or two cache and two spm tiles
  with a memory tile model on the network, carry remote stores and loads, command-buffer RDMA in every
  direction with acknowledgments landing in counters, DRAM transfers, queues with readers and writers on
  several tiles, and a random mix of all of it with cached traffic, reconfiguration walks, faults,
  timeouts, malformed, poisoned and stale packets, full and empty queues, core DRAM loads and stores on
  every tile, memory error responses, and tile resets.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and Python 3.11 with the packages in
`dv/requirements.txt` (cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, pytest). `.ci/run` installs the Python
packages and runs the checks that CI runs.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, bound checkers included; waivers in `rtl/lint/waivers.vlt` |
| `make test` | unit and top-level cocotb tests, assertions on, random initial state, fixed seeds; a first pass builds each distinct model once, a second runs the tests, longest first |
| `make elab` | Yosys elaboration of both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | line and branch coverage of the shipped RTL and the test plan's cover points, from the data that `make test` records; exclusions with their reasons in `dv/coverage_exclusions.txt`, known shortfalls in `dv/coverage_shortfalls.txt` |
| `make formal` | SymbiYosys proofs in `dv/formal` (depths in the known issues) |
| `make mutants-ci` | the planted faults of `dv/mutants.tsv` whose units are listed in `dv/mutants_ci.txt`, side by side, each in its own copy of the tree; prints each row's time and the CPU time used |
| `make test-slow` | long random runs and the full-length bank throughput measurement, outside CI; lists expected failures with their reasons and the time of every run |
| `make model` | the two rumur protocol models, outside CI |
| `make synth` | both builds at full size through the OpenROAD flow on ASAP7, units kept as blocks, timed at the slow corner before placement; prints cells and worst slack per unit for each build, outside CI |
| `make pnr` | layout of every unit at 128 KiB through the same flow, one at a time, in `build/syn/UNIT-BUILD`; units past 40,000 cells as submodules or at a reduced size (architecture note, Synthesis and layout); prints one line per unit and fails on a missing report or a unit not passed, outside CI |
| `make gates` | both builds at 128 KiB through the flow's synthesis, then a reset check from unknown state and one top-level test on each netlist in Icarus, outside CI |

The test command used by CI is `bash .ci/run`. It runs lint, elaboration and the proofs beside `make test`,
and the coverage report beside the planted faults, and prints each step's time. The C++ builds of all test
workers or planted-fault rows draw their jobs from one make job server of `SCN_BUILD_JOBS` jobs (by default
the machine's cores).

## Long runs

We ran every test of `make test-slow` one or two at a time, on an eight-core machine shared with other
builds (a load of 5 to 55), so the times are upper bounds. Every run passed. These runs were made before the
core port's lookup stage, the queue changes of review rows R36, R41 and R42, and the packet, queue and memory
error kinds of the random four-tile run were added, and so before the timing changes, the crossbar's shorter
queues, the direct DRAM path and the fixes of review rows R43 to R53. They have not been repeated on this
version. `make test-slow` now also holds the bank throughput run through the cache top, `BankThroughput`,
which is the one long run made on this version: it passed at 88.2% over 50,000 cycles. The four-tile
runs went at 1,000 to 1,500 simulated ns per second when the load was lowest and at about 270 when it was
highest, and a four-tile build took about 40 minutes under that load.

| Run | Seeds | Result | Run time per seed, build excluded (s) |
|---|---|---|---|
| four-tile `RandomSystemLong`, four cache tiles | 11, 12, 13, 14 | passed | 543, 497, 484, 352 |
| four-tile `RandomSystemLong`, two cache and two spm tiles | 11, 12 | passed | 210, 137 |
| four-tile `QueueWrapLargeAcrossTiles` | | passed | 54 |
| cache top `CachedRandomLong` | 21, 22 | passed | 1,634, 937 |
| cache top `RandomLong` | 11, 12, 13, 14 | passed | 254, 354, 316, 335 |
| spm top `SpmRandomLong` | 11, 12 | passed | 301, 220 |
| crossbar `bank_throughput` | | passed | 20 |

Outside the suite's seeds, `RandomSystemShort` passed seeds 4 to 12 on four cache tiles (71 to 112 s each) and
seeds 3 to 6 on two cache and two spm tiles, `RandomSystemLong` passed seeds 15 and 16 on four cache tiles and
seed 13 on two cache and two spm tiles, and `RandomQueueFar`'s mix with one tile reset passed seeds 3 to 6.
With five workers per tile, 60 operations each and up to eight resets (`SCN_SYSTEM_WORKERS`,
`SCN_SYSTEM_OPERATIONS` and `SCN_SYSTEM_RESETS`), `RandomSystemLong` passed seed 21 on four cache tiles and
seed 22 on two cache and two spm tiles, six resets each. A mix of queues, far queues, counters, pushes and
local traffic, four workers per tile and three resets, passed seed 23 on four cache tiles, and the same
without far queues but with DRAM transfers passed seed 24 on two cache and two spm tiles. `CachedRandomLong`
passed seed 23 in 534 s at a low load.

`make test-slow` spreads the runs over `JOBS` workers. On eight free cores we expect it to end well within an
hour, the longest run being `CachedRandomLong` seed 21, so it keeps every run.

## Measured results

| Target | Requirement | Measured | Where, make target |
|---|---|---|---|
| core-port hit latency, scratchpad line | 6 cycles | 6 cycles | cache top `HitLatency`, `make test` |
| core-port hit latency, cached line | 6 cycles | 6 cycles | cache top `CachedHitLatency`, `make test` |
| bank throughput through the cache top, three agents, scrubbers on at their reset interval | at least 85% completed | 88.6% over 5,000 cycles; 88.2% over 50,000 cycles | cache top `BankThroughputShort`, `make test`; `BankThroughput`, `make test-slow` |
| bank throughput at the crossbar unit, 50,000 cycles, scrubbers on | at least 85% completed | 87.4% | crossbar `bank_throughput`, `make test-slow` |
| 64 KiB RDMA over a 20-cycle network | at least 28 B/cycle, counter reaches zero | 28.5 B/cycle, reaches zero | four-tile `Rdma64KiB`, `make test` |
| 64-byte remote write over a 4-cycle network | at most 48 cycles | 36 cycles | four-tile `RemoteWriteLatency`, `make test` |
| DRAM to scratchpad over a 150-cycle memory | at least 28 B/cycle | 30.8 B/cycle from the first to the last read beat, 27.6 from the fire to the counter at zero | cache top `DramToScratchpad64KiB`, `make test` |
| scratchpad to DRAM over a 150-cycle memory | reported, no target | 24.7 B/cycle from the first to the last write beat, 23.1 from the fire to the counter at zero | cache top `ScratchpadToDram64KiB`, `make test` |
| spm build, 64 KiB from DRAM through the memory tile model over a 20-cycle network | reported, no target | 23.3 B/cycle at the link input, 21.5 from the fire to the counter at zero | spm top `SpmDramToScratchpad64KiB`, `make test` |
| cells of the full-size builds before placement | at most 40,000 per unit for layout | spm build 764,398 in all; cache build not measured since 1,127,379 before the timing changes (see known issues) | `make synth` |
| worst setup slack at 360 MHz, slow corner, before placement | 0 ps or more | spm build +322 ps (NI-in through the region lookup), no failing endpoint, before the access fence, the tag decode rule and the direct path's add registers; cache build not measured (see known issues) | `make synth` |
| layout at 128 KiB, both corners, every unit | every net routed, no DRC violation, no negative setup or hold slack | 2 of 29 units laid out: crossbar bank arbiter (cache) passed, 2,935 cells, setup +281 / +656 ps, hold +51 / +8 ps (slow / fast); crossbar core queue routed with 0 DRC and 0 unrouted nets but hold -1.2 ps at the fast corner, before the 10 ps hold margin; the other 27 not laid out (see known issues) | `make pnr PNR_UNITS=xbar_arbiter-cache`, `make pnr PNR_UNITS=xbar_queue-cache` |
| gate-level netlist at 128 KiB from unknown state, Icarus | control outputs known after reset, one top-level test passes | cache build: passed, `HitLatency` at 6 cycles, before the timing changes; spm build not run | `make gates` |
| line and branch coverage of the shipped RTL | at least 90% | 99.7% of lines, 99.3% of branches, four-tile benches not counted; 14 of 16 cover points hit | `make test`, then `make coverage` |

The remote-write figure is taken at the ports as the interface specification's Figures section says, so it
may be up to two cycles late.

## Known issues

- The full-size `make synth` of the cache build has not been run to its end on this version: a run was
  stopped by mistake while the flow ran Yosys a second time over the same netlist (the flow's rule for the
  netlist and its SDC is not grouped; `make synth` now makes the netlist by a make of its own). The spm
  build met timing at full size with +322 ps and no failing endpoint (764,398 cells) on the version before
  the access fence, the tag decode rule of review row R51 and the direct path's add registers; those units
  were not re-timed at full size. Timed alone behind their wrappers at 128 KiB, NI-out went from -35 ps
  (one endpoint, in the direct path's add stage) to +334 ps with the add registers, and the miss unit
  (+370 ps), the event unit (+588 ps) and the register block (+343 ps cache, +398 ps spm) met timing; the
  bank slice's worst path (+106 ps) runs from the write-back line's state through the tag decode. The last
  full-size figure of the cache build, before the timing changes, was -206 ps.
- `make pnr` lists 29 units of both builds at 128 KiB and has laid out two: the crossbar's bank arbiter
  passed, and the crossbar's core queue missed hold by 1.2 ps at the fast corner before the 10 ps hold
  margin was added. The crossbar's return arbiter stopped in detailed routing with 619 violations after
  two iterations (stopped to free the machine), and the other 26 units stopped after synthesis (cells per
  unit in the architecture note, Synthesis and layout). The register block was last routed before its
  newer ports. The crossbar (122,565 cells, because every queue entry holds its 256-bit write data),
  NI-out, the miss unit, NI-in and the event unit are past 40,000 cells at 128 KiB and are laid out as
  submodules, so their own glue logic is not laid out; the core port runs at
  eight reorder slots; NI-out's DRAM read path (62,907 cells) has no size parameter, so only its direct
  path and packetizer are in the list.
- The gate-level checks of `make gates` passed for the cache build: its netlist (1,067,719 cells) left
  reset with every control output known 17 cycles after reset, and `HitLatency` passed at 6 cycles. The
  spm build's synthesis did not finish, so its checks have not run and count as failed. They were run one
  build at a time before the timing changes, and an Icarus compile of the cache netlist took about 10.6 GB.
- In the spm build, which has no walk, a region given to another owner by a commit of the region table can
  still receive the rows of a WRITE looked up before the commit: a top-level run on the earlier version
  saw 192 bytes of the old owner's WRITE land in the new owner's zeroed lines. The specification gives no
  rule for a commit, so no test of it is in the suite.
- Stores merged into a refill whose tag entry turns uncorrectable while the refill is out are answered OKAY
  and then lost: the fill keeps the entry uncorrectable, and the walk that rewrites it drops the line. Only
  the error log shows it (ECC_UNCORRECTED).
- Cacheable accesses are not counted by the access fence; they are kept out of a walk's way by the
  allocation block. Queue deliveries of parked reads are not counted either; the walk refuses a QUEUE line
  while reads are parked. No checker property asserts that a direct burst's lookup follows its first beat.
- The merged stores of a failed refill are lost when memory also answers their write with an error; only the
  error log shows it.
- MSHRs and write-back lines are split per bank (two and one), so a bank with both MSHRs busy retries a miss
  while other banks have free ones. A retried core beat holds every younger core beat of its bank, whatever
  its line, until it passes. While a miss answer waits on the shared return path (at most four cycles), the
  next remote beat and the core beats behind it wait too. The bound of four follows from the core port's
  four line guards.
- With queues of two, a core stream to one bank reaches at most two ops in five cycles. No target covers it.
- DRAM-source transfers to other tiles are read one after another, two at a time, so a long one delays the
  DRAM-source transfers behind it, though not the others. The incarnation stamp of such a transfer is taken
  once. Own-tile DRAM transfers whose source and destination differ in address bits [4:0] need two bank
  writes a row and run at about half rate, and a burst's counter add is made one at a time.
- Data errors found by a privileged core access of another domain are logged with the region owner's domain.
- The scrubber makes one report per row and per tag set write, so the scrub counts can be low when two
  faults meet in one row or set, and it skips the stale rows of a way being refilled. Its bound of 67
  cycles counts only cycles with a free output credit.
- The random four-tile run checks its stale replies as a lower bound only, and a packet closed by the
  network at a sender's reset was not seen in the runs made, so that prediction is covered by the injected
  cut packets alone.
- The rumur message model with the remote core dequeue (13,055,820 states) passed `make model` in 187 s
  at a load of about 19, within its limit of 300 s; at a load of about 40 it had run past the limit. Its
  counterexample, a reset of the queue's tile while a remote core dequeue waits in its input, leaves the
  core's store to complete only through `REMOTE_TIMEOUT`. The four-tile test `QueueDequeueLostToReset`
  shows it: the store answers SLVERR 2,007 cycles after issue, with `REMOTE_TIMEOUT` at 2,000.
- The unit testbenches were not written independently of their units' RTL. The independent checks are the
  top-level and four-tile testbenches, written from the specification alone.
- Of the 57 planted faults in `dv/mutants.tsv`, 29 are in control logic and 28 in data paths. M54 to M63
  were drawn with the script over the miss unit, NI-out's DRAM reader, direct path and counter add, the
  queue follow-on logic and the core port; none fell in the core port's lookup stage or NI-out's DRAM
  writer. M44 survives because it is equivalent (a one-bit pointer), which eqy showed in all 6,460
  partitions (`dv/formal/m44_equivalence.eqy`), and is waived in `dv/mutants_waived.txt`. M54 is killed by
  the miss bench's cycle watchdog, which `make mutants-ci` sets to 30,000 cycles (the longest drain of the
  unmutated miss tests is 9,499 cycles; their own runs keep 150,000).
- A rehearsal of `.ci/run` on a clean clone of this version with an empty HOME, on eight cores with one
  synthesis beside it (load 6 to 16), passed in 2,285 s, over the half-hour aim: `make test` 1,335 s (252
  passed, with coverage; 22 minutes, of which the first pass built the models), the planted faults 946 s
  (56 of 57 killed, M44 waived, 5,000 s of CPU), `make coverage` 21 s, and lint (127 s), elaboration
  (194 s) and the proofs (66 s) beside `make test`.
- Coverage counts only procedural code: Verilator places no point on continuous assignments, so they are
  outside the figures. The four-tile benches record no coverage: their tiles 1 to 3 are built as one
  hierarchical block, and such a build with coverage crashed at the end of the run. A whole `make test` hit
  99.7% of the lines (4,537 of 4,551) and 99.3% of the branches (1,657 of 1,668) of the shipped RTL from the
  unit and single-tile tests; the lines not hit are listed by `make coverage`.
- Two of the test plan's 16 cover points are missed and stand in `dv/coverage_shortfalls.txt`. No test drives
  a crossbar head to the full starvation bound (CV-3): the directed worst-case test reaches 12 of the 47
  counted cycles. A nack with core ops in both T1 and X (CV-4) can no longer arise, because a bank's core
  queue holds two ops and keeps each until it retires. CV-16 is hit only by the register block's unit
  bench, and CV-10 mostly by the network-interface unit benches.
- `make formal` proves the pseudo-LRU victim rules, the counter slots' ownership and fires, the parked
  queue reads, the follow-on order, the bank slot rule and the link credits by induction. The bank FIFO and
  crossbar queue order are bounded at 16 cycles from reset with the payload filled from a two-bit sample,
  the follow-on drain bound at 32, and the crossbar's progress at 30 cycles for queue heads (two
  requesters, no scrub checks) and 20 for the scrub bound, where induction did not close. The miss unit
  ownership proof (one MSHR a line, one refill a way, EVICTING held until the fill) runs at 5 cycles, with
  and without tag entries turning uncorrectable. A sixth cycle of the uncorrectable task took 490 s at a load
  of about 40, and abc pdr and k-induction with about 30 invariants were undecided after 15 to 20 minutes,
  so CI stays at 5 cycles and a fault deeper than that is not excluded by the proof; its assertions also
  run in every simulation. One MSHR a line and a fill after its copy-out are proved unbounded by
  induction.
