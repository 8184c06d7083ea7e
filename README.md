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
  exclusive accesses answered OKAY with no write. In the spm build, DRAM-space beats go to the memory tile
  named in `MEMORY_TILE` as remote ops.
- Miss unit (cache build): a write-back, non-blocking L2 with 16 MSHRs (two per bank) that merge missing
  stores into a 64-byte line buffer under a byte mask, missing loads answered from the buffer after the
  refill, tree pseudo-LRU that skips locked, EVICTING and reconfiguration-blocked ways, an eight-line
  write-back buffer (one line per bank), non-cacheable DRAM loads and stores, and the 256-bit AXI4 master
  shared in round robin with NI-out's DRAM bursts. Clean, invalidate and both, by address or by set and
  way, from the maintenance registers. The reconfiguration walk writes dirty lines back, waits out refills
  of the way and can be aborted. A refill that fails writes the bytes of the stores merged into it to
  memory under their strobes.
- Memory port isolation (cache build): `scn_mem_isolator`, on the port's own reset `mem_rst_ni`, keeps the
  AXI rules through a reset of the tile alone. It holds addresses and write data in slices the tile's reset
  does not clear, closes cut write bursts with zero-strobe beats and discards old responses before a new
  address leaves. It adds one cycle to addresses and write data at full rate, none to responses.
- Line states and the control alias: SCRATCHPAD, COMMAND, COUNTER and QUEUE lines, zeroing on entering
  SCRATCHPAD, command arguments stored in any order with atomic capture, counters with add-on-store, set word,
  acknowledgment adds and zero-crossing fires into 64 counter slots, and multi-reader queues with parked
  reads in the body, used by the local core and by packets, with deliveries on the reply class. Core ops that
  a line refuses are logged.
- SECDED on tags and data, read-modify-write for partial stores, forwarding, the D3-only write rule, poisoned
  words that stay uncorrectable under narrow stores. A patrol scrubber in every bank, set up in
  `SCRUB_CONTROL`, checks data rows and tag entries in cycles in which no request waits for the bank,
  rewrites what it corrects through the bank pipeline and counts what it finds.
- The network interface: credit link with own-tile loopback, NI-in executing WRITE, READ, ACK and RDATA with
  reply-space reservation, NI-out with 64 transfers, remote pull, DRAM sources and destinations (bursts
  through the memory port in the cache build, packets to the memory tile in the spm build), notifications
  and core remote ops with timeouts. Four tiles joined by a reordering network model carry remote stores and
  loads, command-buffer RDMA with acknowledgments landing in counters, and a random mix of that traffic with
  faults, timeouts and tile resets.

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
| `make test-slow` | long random runs and the full-length bank throughput measurement, outside CI |
| `make model` | the two rumur protocol models, outside CI |
| `make synth` | the full-size cache build through the OpenROAD flow on ASAP7, unit by unit, timed at the slow corner before placement; prints cells per unit and slack per unit, outside CI |
| `make pnr` | layout of units at 128 KiB through the same flow, outside CI |

The test command used by CI is `bash .ci/run`.

## Measured results

| Target | Requirement | Measured | Where, make target |
|---|---|---|---|
| core-port hit latency, scratchpad line | 6 cycles | 6 cycles | cache top `HitLatency`, `make test` |
| core-port hit latency, cached line | 6 cycles | 6 cycles | cache top `CachedHitLatency`, `make test` |
| bank throughput, three agents, 50,000 cycles, scrubbers on at their reset interval | at least 85% completed | 87.2% | crossbar `bank_throughput`, `make test-slow` |
| 64 KiB RDMA over a 20-cycle network | at least 28 B/cycle, counter reaches zero | 28.5 B/cycle, reaches zero | four-tile `Rdma64KiB`, `make test` |
| 64-byte remote write over a 4-cycle network | at most 48 cycles | 41 cycles | four-tile `RemoteWriteLatency`, `make test` |
| DRAM to scratchpad over a 150-cycle memory | at least 28 B/cycle | 27.3 B/cycle at the memory port, 24.2 from the fire (see known issues); 28.3 B/cycle at the NI-out unit | cache top `DramToScratchpad64KiB`, NI-out `test_ni_out_dma`, `make test` |
| cells of the full-size cache build before placement | at most 40,000 per unit for layout | 1,076,498 in all; region table 34,818; five units past the limit | `make synth` |
| worst setup slack at 360 MHz, slow corner, before placement | 0 ps or more | -468 ps, core port | `make synth` |

The remote-write figure is taken at the ports as the interface specification's Figures section says, so it
may be up to two cycles late.

## Known issues

- The full-size cache build misses 360 MHz before placement by 468 ps at the slow corner. The failing
  endpoints lie in the core port (worst -468 ps) and NI-out (worst -334 ps): a core-port beat address through
  the region table lookup and the core-port decode into the write tracker, the reorder buffer, or NI-out's
  capture of a core remote op. The core port selects, looks up and issues a beat in one cycle, and the fix is
  a pipeline stage there. Two attempts did not close it: a false path from the tile-number strap took 257 ps
  off the worst path, and a priority-tree select in the region table gained 124 ps in a unit run but added
  5,600 cells, so it was not kept. Before the miss unit, queues, scrubber and DRAM bursts were added the
  worst slack was -372 ps.
- Five units are past the 40,000-cell layout limit at full size: the crossbar (249,666 cells, most of them
  its 32 request queues with 256-bit rows in flops), the miss unit (140,663), NI-out (90,147), NI-in
  (53,767) and the core port (42,977). `make pnr` has not routed a unit yet.
- The DRAM streaming target is missed at the top level. `DramToScratchpad64KiB` streams 27.3 bytes per cycle
  at the memory port and is kept as an expected failure. Each 256-byte packet loops back as nine flits, which
  caps the path at 28.4, and the reader drains the first 16 bursts in issue order although they return in any
  order.
- `DramTransferReset` fails and is kept as an expected failure: a DRAM transfer cut by a tile reset leaves
  destination bytes that differ from what the model expects. The cause is not found yet.
- MSHRs and write-back lines are split per bank (two and one), so a bank with both MSHRs busy nacks a miss
  while other banks have free ones. Miss answers share the core port's remote return path and wait while
  NI-out returns data, with no starvation bound.
- DRAM-source transfers are read one after another, two at a time, so a long one delays the DRAM-source
  transfers behind it, though not the others. The incarnation stamp of such a transfer is taken once.
- A local core dequeue whose response address lies outside the own window answers SLVERR, because its
  stamp would need a second read port on the incarnation table. Remote core ops may enqueue but not dequeue.
- A core op that its line refuses is logged with the region owner's domain, not the access's domain, and at
  its lowest enabled byte rather than the beat address. When the same op meets a tag ECC error, only the
  ECC error is logged.
- A nack drops every core op of its bank in T1 and X, not only those of its line, so a core op that keeps
  being nacked also holds the core's other ops to that bank until it passes. While a bank's queues never
  empty, its scrubber gets no slot, and the pass synchronisation then holds every bank's scrubber.
- The scrubber makes one report per row and per tag set write, so the scrub counts can be low when two
  faults meet in one row or set. Top-level ECC tests run on the cache build only, on scratchpad, command and
  counter lines, and the RDMA source case only through the own-tile loopback. Cached and queue lines, two
  tiles and the spm build have no ECC test yet.
- The random four-tile test has no cached, DRAM or queue traffic and no spm tiles, queues are tested on one
  tile with its link driven by a network model, and the spm build has single-tile tests only.
  `CachedRandomLong` (`make test-slow`) has not been run against the miss unit.
- The unit testbenches were not written independently of their units' RTL. The independent checks are the
  top-level and four-tile testbenches, written from the specification alone.
- Of the 47 planted faults in `dv/mutants.tsv`, 24 are in control logic and 23 in data paths. M44 survives
  because it is equivalent (a one-bit pointer), shown with Yosys's equivalence passes rather than eqy, and is
  waived in `dv/mutants_waived.txt`.
- A CI run took 28 minutes on eight cores while a synthesis run shared the machine: `make test` 18 minutes
  (180 passed, 3 listed expected failures) and the planted faults about 8 (42 of 43 killed, one waived).
  That is past the ten-minute aim of the per-landing checks, and a two-core machine will take longer.
  Coverage makes the generated C++ of the cache top 13% larger and took 8% more time on three unit benches,
  and the proofs run beside lint and elaboration, so a CI run with coverage and formal is expected near 30
  minutes. It has not been run whole.
- Coverage has been measured on the unit testbenches only: a whole `make test` with coverage did not finish
  on the shared machine, so the top-level and four-tile runs are not in the figures and the figures of a
  whole run are not known yet. Over the 27 unit runs, 99.4% of the lines (3,969 of 3,993) and 99.0% of the
  branches (1,432 of 1,446) of the shipped RTL were hit; the tile body and the tops have no unit data.
  Verilator places no point on continuous assignments, so they are outside both figures.
- Eight of the test plan's 16 cover points are missed: seven have no cover property yet (CV-2, CV-5, CV-7,
  CV-8, CV-10, CV-13, CV-16), and no test drives a crossbar head to the full starvation bound (CV-3). They
  stand in `dv/coverage_shortfalls.txt`.
- The formal proofs of the bank FIFO and the crossbar queues are bounded at 16 cycles from reset and fill
  the payload from a two-bit sample. The crossbar's starvation bound, the slot rule and the event unit's
  slot claims are asserted in simulation only, and one MSHR per line is neither proved nor asserted.
