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
  handshake cycle when the port is idle, so a hit still answers in six cycles. In the spm build, DRAM-space beats go to the memory tile
  named in `MEMORY_TILE` as remote ops.
- Miss unit (cache build): a write-back, non-blocking L2 with 16 MSHRs (two per bank) that merge missing
  stores into a 64-byte line buffer under a byte mask, missing loads answered from the buffer after the
  refill, tree pseudo-LRU that skips locked, EVICTING and reconfiguration-blocked ways, an eight-line
  write-back buffer (one line per bank), non-cacheable DRAM loads and stores, and the 256-bit AXI4 master
  shared in round robin with NI-out's DRAM bursts. Clean, invalidate and both, by address or by set and
  way, from the maintenance registers, retried while the line has a refill or write-back in flight. The
  reconfiguration walk writes dirty lines back, waits out refills of the way and can be aborted. A refill
  that fails writes the bytes of the stores merged into it to memory under their strobes.
- Memory port isolation (cache build): `scn_mem_isolator`, on the port's own reset `mem_rst_ni`, keeps the
  AXI rules through a reset of the tile alone. It holds addresses and write data in slices the tile's reset
  does not clear, closes cut write bursts with zero-strobe beats and discards old responses before a new
  address leaves. It adds one cycle to addresses and write data at full rate, none to responses.
- Line states and the control alias: SCRATCHPAD, COMMAND, COUNTER and QUEUE lines, zeroing on entering
  SCRATCHPAD, command arguments stored in any order with atomic capture, counters with add-on-store, set word,
  acknowledgment adds and zero-crossing fires into 64 counter slots, and multi-reader queues with parked
  reads in the body, used by local and remote cores and by packets, with deliveries on the reply class to
  any tile, stamped as the dequeue issues from read ports of the incarnation table of their own. A line
  leaves QUEUE only once no follow-on record of it waits. Core ops that a line refuses are logged with the
  access's domain at the beat address.
- SECDED on tags and data, read-modify-write for partial stores, forwarding, the D3-only write rule, poisoned
  words that stay uncorrectable under narrow stores, and write-backs that leave a row with a bad word
  unwritten. A patrol scrubber in every bank, set up in `SCRUB_CONTROL`, checks data rows and tag entries in
  cycles in which no request waits for the bank, rewrites what it corrects through the bank pipeline and
  counts what it finds. Errors met by a packet are logged with the packet's source tile.
- The network interface: credit link with own-tile loopback, NI-in executing WRITE, READ, ACK and RDATA with
  reply-space reservation, NI-out with 64 transfers, remote pull, DRAM sources and destinations (bursts
  through the memory port in the cache build, packets to the memory tile in the spm build), notifications
  and core remote ops with timeouts. NI-in gives its bank port to request rows first, and a reply op takes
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
| `make test` | unit and top-level cocotb tests, assertions on, random initial state, fixed seeds |
| `make elab` | Yosys elaboration of both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | line and branch coverage of the shipped RTL and the test plan's cover points, from the data that `make test` records; exclusions with their reasons in `dv/coverage_exclusions.txt`, known shortfalls in `dv/coverage_shortfalls.txt` |
| `make formal` | SymbiYosys proofs in `dv/formal`: order in the bank FIFO and the crossbar queues (bounded), credits of the link (unbounded) |
| `make mutants-ci` | the planted faults of `dv/mutants.tsv` whose units are listed in `dv/mutants_ci.txt` |
| `make test-slow` | long random runs and the full-length bank throughput measurement, outside CI; lists expected failures with their reasons and the time of every run |
| `make model` | the two rumur protocol models, outside CI |
| `make synth` | the full-size cache build through the OpenROAD flow on ASAP7, unit by unit, timed at the slow corner before placement; prints cells per unit and slack per unit, outside CI |
| `make pnr` | layout of units at 128 KiB through the same flow, outside CI |

The test command used by CI is `bash .ci/run`.

## Long runs

We ran every test of `make test-slow` one or two at a time, on an eight-core machine shared with other
builds (a load of 5 to 55), so the times are upper bounds. Every run passed. These runs were made before the
core port's lookup stage, the queue changes of review rows R36, R41 and R42, and the packet, queue and memory
error kinds of the random four-tile run were added. The four-tile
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
| bank throughput, three agents, 50,000 cycles, scrubbers on at their reset interval | at least 85% completed | 87.2% | crossbar `bank_throughput`, `make test-slow` |
| 64 KiB RDMA over a 20-cycle network | at least 28 B/cycle, counter reaches zero | 28.5 B/cycle, reaches zero | four-tile `Rdma64KiB`, `make test` |
| 64-byte remote write over a 4-cycle network | at most 48 cycles | 41 cycles | four-tile `RemoteWriteLatency`, `make test` |
| DRAM to scratchpad over a 150-cycle memory | at least 28 B/cycle | 27.3 B/cycle from the first to the last read beat, 24.2 from the fire to the counter at zero (missed, see known issues); 28.3 B/cycle at the NI-out unit | cache top `DramToScratchpad64KiB`, NI-out `test_ni_out_dma`, `make test` |
| spm build, 64 KiB from DRAM through the memory tile model over a 20-cycle network | reported, no target | 23.3 B/cycle at the link input, 21.5 from the fire to the counter at zero | spm top `SpmDramToScratchpad64KiB`, `make test` |
| cells of the full-size cache build before placement | at most 40,000 per unit for layout | 1,117,935 in all; region table 34,674; five units past the limit, before review rows R36, R41 and R42 | `make synth` |
| worst setup slack at 360 MHz, slow corner, before placement | 0 ps or more | -313 ps, miss unit (missed, see known issues), before review rows R36, R41 and R42 | `make synth` |
| layout of the register block at 128 KiB, both corners | every net routed, no DRC violation, no negative setup or hold slack | 20,210 cells, routed with 0 DRC violations, worst setup slack +20 ps, no setup or hold violation, before the second and third incarnation-table ports | `make pnr PNR_UNITS=scn_csr_pnr` |
| line and branch coverage of the shipped RTL | at least 90% | 99.7% of lines, 99.5% of branches, four-tile benches not counted; 8 of 16 cover points missed | `make test`, then `make coverage` |

The remote-write figure is taken at the ports as the interface specification's Figures section says, so it
may be up to two cycles late.

## Known issues

- The full-size cache build misses 360 MHz before placement by 313 ps at the slow corner in the last
  `make synth` run, made with the core port's lookup stage but before the changes for review rows R36, R41
  and R42. The core port and NI-out, which failed by 468 and 334 ps before the stage, no longer appear among
  the 5,000 worst endpoints. The failing endpoints now lie in the miss unit (worst -313 ps, 2,150 failing),
  the tag pipes (worst -180 ps), the event unit (-102 ps) and the register block (-37 ps, one endpoint); the
  worst path runs from a tag pipe's blocked-set register through the miss unit's set match into its load
  capture registers. Three attempts were made: a false path from the tile-number strap took 257 ps off the
  worst path, a priority-tree select in the region table gained 124 ps in a unit run but added 5,600 cells,
  so it was not kept, and the core port's lookup stage removed the core-port paths.
- Five units are past the 40,000-cell layout limit at full size: the crossbar (261,790 cells, most of them its
  32 request queues with 256-bit rows in flops), the miss unit (147,802), NI-out (90,278), NI-in (53,186) and
  the core port (45,750); the event unit (39,976) is just below it. `make pnr` has routed one unit, the
  register block, and that run was made before its second and third incarnation-table read ports were added,
  and before its wrapper brought out the reconfiguration abort ports and the maintenance registers of the
  cache build. The region table and the bank have not been laid out (their wrappers elaborate with slang and
  Yosys), and the gate-level checks of a synthesized netlist (one top-level test, and leaving reset from X in
  Icarus) have not been run.
- The DRAM streaming target is missed. `DramToScratchpad64KiB` streams 27.3 bytes per cycle from the first
  to the last read beat (24.2 from the fire to the counter at zero) and is kept as an expected failure. Each
  256-byte packet loops back through the own link as nine flits, which caps the path at 28.4, and NI-out's
  reader drains the first 16 bursts in issue order although they return in any order. Two attempts were
  made (the measuring window and NI-in's bank-port priority); writing own-tile rows through NI-out's bank
  port, which the review proposed (R32), is not built.
- A write-back of a DIRTY line with an uncorrectable word leaves that whole 32-byte row unwritten, so good
  dirty words of the same row are lost with it. The error is reported at the RAM location only.
- The merged stores of a failed refill are lost when memory also answers their write with an error; only the
  error log shows it.
- MSHRs and write-back lines are split per bank (two and one), so a bank with both MSHRs busy retries a miss
  while other banks have free ones. A retried core beat holds every younger core beat of its bank, whatever
  its line, until it passes. Miss answers share the core port's remote return path and wait while NI-out
  returns data, with no starvation bound.
- DRAM-source transfers are read one after another, two at a time, so a long one delays the DRAM-source
  transfers behind it, though not the others. The incarnation stamp of such a transfer is taken once.
- Data errors found by a privileged core access of another domain are logged with the region owner's domain.
- While a bank's queues never empty, its scrubber gets no slot, and the pass synchronisation then holds every
  bank's scrubber. The scrubber makes one report per row and per tag set write, so the scrub counts can be
  low when two faults meet in one row or set, and it skips the stale rows of a way being refilled.
- The random four-tile run checks its stale replies as a lower bound only, and a packet closed by the
  network at a sender's reset was not seen in the runs made, so that prediction is covered by the injected
  cut packets alone.
- Remote core dequeues are not in the rumur message model.
- The unit testbenches were not written independently of their units' RTL. The independent checks are the
  top-level and four-tile testbenches, written from the specification alone.
- Of the 47 planted faults in `dv/mutants.tsv`, 24 are in control logic and 23 in data paths. M44 survives
  because it is equivalent (a one-bit pointer), shown with Yosys's equivalence passes rather than eqy, and is
  waived in `dv/mutants_waived.txt`.
- A CI run of `.ci/run` on a clean clone with an empty HOME took 24 minutes on eight cores: lint,
  elaboration and the proofs 2 minutes, `make test` 15 minutes (223 passed, 1 listed expected failure, with
  coverage), `make coverage` seconds and the planted faults 8 minutes (46 of 47 killed, one waived). The
  longest part is the two four-tile builds; a two-core machine will take longer.
- Coverage counts only procedural code: Verilator places no point on continuous assignments, so they are
  outside the figures. The four-tile benches record no coverage: their tiles 1 to 3 are built as one
  hierarchical block, and such a build with coverage crashed at the end of the run. A whole `make test` hit
  99.7% of the lines (4,130 of 4,144) and 99.5% of the branches (1,491 of 1,498) of the shipped RTL from the
  unit and single-tile tests; the lines not hit are listed by `make coverage`.
- Eight of the test plan's 16 cover points are missed: seven have no cover property yet (CV-2, CV-5, CV-7,
  CV-8, CV-10, CV-13, CV-16), and no test drives a crossbar head to the full starvation bound (CV-3). They
  stand in `dv/coverage_shortfalls.txt`.
- The formal proofs of the bank FIFO and the crossbar queues are bounded at 16 cycles from reset and fill
  the payload from a two-bit sample. The crossbar's starvation bound, the slot rule and the event unit's
  slot claims are asserted in simulation only, and one MSHR per line is neither proved nor asserted.
