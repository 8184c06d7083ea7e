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
through `sw/include/scn_regs.h`. The directory coherence specification (`doc/coherence.rst`) and the memory
tile interface (`doc/mem_interface.rst`, with `sw/include/scn_mem_regs.h`) specify the memory tile,
which is built and tested at its own bench, and the tile side of coherence, which is not built.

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
  `MEMORY_TILE` as remote ops. A remote store whose strobes are not one run answers SLVERR, sends nothing and
  is logged.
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
  (review rows R52 and R53). A register commit flips the epoch too, and `ART_COMMIT.DRAINING` reads 1 until
  every access looked up before the commit has been answered, so software that hands a region to another
  owner waits for it before it zeroes the lines (R54). In the spm top, a peer's WRITE held for 1,500 cycles
  across such a commit lands before DRAINING falls and none of its bytes appears in the zeroed lines
  (`SpmHandoverMidNetworkWrite`). A lock or unlock op leaves an uncorrectable tag entry alone while a refill
  or the write-back line holds its way, and rewrites it once the way is free (R51). The refill's fill of row
  1 writes such an entry good with the refilled line, so the stores merged into the refill are kept (R55).
  Drains of counter lines whose entry an unlock removed take that entry until the next walk starts, so every
  fire of the region's counters notifies, also after an aborted unlock (R57).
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

## Memory tile and directory coherence

The memory tile, `scn_mem_top`, is the home agent of directory coherence for a COHERENT part of DRAM and
serves the READ and WRITE packets of every tile. It is built and tested at its own bench, and it is not
part of the tile builds or of their release. No tile uses coherence yet: the tile side (the COHERENT kind,
the SHARED, EXCLUSIVE and MODIFIED states, the probe engine and the third class at the tiles) is specified
and not built, and the four-tile benches still use the testbench's memory tile model.

```
  network link (request, reply, probe)                          APB4, irq_o
        |                                                            |
 +---------------+  requests, answers  +--------------+      +--------------+
 | scn_home_link |-------------------->| scn_home_in  |      | scn_home_csr |
 +---------------+                     +--------------+      +--------------+
    ^        ^               coherent |          | non-coherent
    |        |                        v          v
    |        |  +--------------+ ops +--------------+   +-------------+
    |        |  | scn_home_dir |<--->| scn_home_tbe |   | scn_home_nc |
    |        |  | X R C D W    |     | 32 entries   |   | 48 slots    |
    |        |  +--------------+     +--------------+   +-------------+
    |        |               probes |        | bursts          | bursts
    |        |   +----------------+ |        v                 v
    |        +---| scn_home_probe |<+   +----------------------------+
    |            +----------------+     | scn_home_mem, IDs per burst|==> scn_mem_isolator ==> AXI4
    |                                   +----------------------------+
    |  replies  +--------------+  rows  +---------------+      | beats
    +-----------| scn_home_out |<-------| scn_home_rows |<-----+
                +--------------+        +---------------+
```

- Link: three classes (request, reply, probe) with eight-flit input buffers and credits per class, and no
  loopback.
- Input: the header checks of the memory tile interface in their order, requests taken in arrival order
  while `HOME_CONTROL.ENABLE` is set, PUTM and dirty PROBE_ACK data staged so that a poisoned one is dropped
  whole, PROBE_ACK and UNBLOCK matched to their entries in the cycle they arrive.
- Directory: the X R C D W pipeline with its write bypasses and chain lookup, SECDED on every way, tree
  pseudo-LRU victims among ways no entry holds, directory eviction with the victim line and its chain
  link, the wait for a way with the input held for that set, and the walk after reset. At full size the
  directory is 4,096 sets of eight ways in 128x64 register files, 1,024 sets at the layout size.
- Transaction entries: 32, chained per line and per victim line, with probe masks, progress and error
  flags, and the probe and UNBLOCK timers. Every Decisions row of the coherence specification, READ and
  WRITE of one to four lines, recovery mode, and failure replies for refused requests.
- Non-coherent READ and WRITE (header bit 209 set) take a packet slot instead of entries: 24 READ slots and
  24 WRITE slots of 256 bytes, each pool with its own RAM. A slot waits before its DRAM access while an
  entry names one of its lines, and a WRITE that owes no reply frees its slot at the write response.
- Memory port: 256-bit AXI4 through the tile's `scn_mem_isolator` on `mem_rst_ni`, a free ID of its
  channel for each burst, at most one outstanding access per line over entries and slots, and responses
  in any order.
- Registers: the memory tile interface's register map with its refusal rules, the error log of 12
  classes, counters and the interrupt.

The coherence specification (`doc/coherence.rst`), the memory tile interface (`doc/mem_interface.rst`, with
`sw/include/scn_mem_regs.h`) and the architecture note's Home agent section specify it. Two rumur models,
`scn_coh_msg` and `scn_coh_pipe`, run in `make model`, and the protocol models note lists their
counterexamples. The home's reference model (`dv/model/home.py`) and the protocol agents of the bench
(`dv/home/agents.py`) were written from the specification alone, as was the top-level bench
(`dv/home/tb_mem_top.py`).

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and Python 3.11 with the packages in
`dv/requirements.txt` (cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, pytest). `.ci/run` installs the Python
packages and runs the checks that CI runs.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and the memory tile, bound checkers included; waivers in `rtl/lint/waivers.vlt` |
| `make test` | unit and top-level cocotb tests, assertions on, random initial state, fixed seeds; a first pass (`make test-models`) builds each distinct model once, a second (`make test-run`) runs the tests, longest first |
| `make elab` | Yosys elaboration of both builds and the memory tile; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | line and branch coverage of the shipped RTL and the test plan's cover points, from the data that `make test` records; exclusions with their reasons in `dv/coverage_exclusions.txt`, known shortfalls in `dv/coverage_shortfalls.txt` |
| `make formal` | SymbiYosys proofs in `dv/formal` (depths in the known issues) |
| `make mutants-ci` | the planted faults of `dv/mutants.tsv` whose units are listed in `dv/mutants_ci.txt`, side by side, each in its own copy of the tree; prints each row's time and the CPU time used |
| `make test-slow` | long random runs and the full-length bank throughput measurement, outside CI; lists expected failures with their reasons and the time of every run |
| `make model` | the four rumur protocol models (message classes, bank pipeline, coherence messages, home pipeline), outside CI |
| `make synth` | both builds at full size through the OpenROAD flow on ASAP7, units kept as blocks, timed at the slow corner before placement; prints cells and worst slack per unit for each build, outside CI |
| `make pnr` | layout at 128 KiB through the same flow, run by run in `build/syn/RUN-BUILD`, of every module of both builds: units past 40,000 cells as submodules (architecture note, Synthesis and layout), and parents, tile body and tops as wiring runs synthesized down to the laid-out units; each run under the port budgets of `syn/constraint.sdc`; prints one line per run and fails on a missing or unparsed report, a report older than its run's synthesis, a run synthesized under other constraints than `syn/constraint.sdc`, a run not passed, a module of either file list in no run, or a wiring run with a cell of its own, outside CI |
| `make budgets` | synthesizes every layout run, lists its port paths (`syn/port_paths.tcl`), sets the shares of the paths that pass through several runs and rewrites their table in `syn/constraint.sdc` (`syn/budgets.py`), then times every run under it before placement, outside CI |
| `make gates` | both builds at 128 KiB through the flow's synthesis, then a reset check from unknown state and one top-level test on each netlist in Icarus, outside CI |

The test command used by CI is `bash .ci/run`. It runs lint, elaboration and the proofs beside `make test`.
Once the first pass of `make test` has built the models, the planted faults run beside its second pass, and
the coverage report follows the tests. Each step's time is printed. The C++ builds of all test workers or
planted-fault rows draw their jobs from one make job server of `SCN_BUILD_JOBS` jobs (by default the
machine's cores), and ccache keeps their objects in `build/ccache`. Sources are named relative to the tree
and a planted-fault row is built with coverage as `make test` builds it, so a row recompiles only the C++
that its changed line touches.

## Long runs

`make test-slow` was run whole with `JOBS=2` on this version's RTL and tests, on an eight-core machine
shared with layout runs, two syntheses and a CI rehearsal (a load of about 2 to 32), so the times are upper
bounds. All 21 runs passed, in 7,459 s with their builds. Each throughput run asserts its target of 85%. The
throughput figures below were printed by an earlier run, made alone with its output shown, of the bank RTL
before the mends of the data error reports and the walk's dropped lines.

| Run | Seeds | Result | Run time per seed (s) |
|---|---|---|---|
| four-tile `RandomSystemLong`, four cache tiles | 11, 12, 13, 14 | passed | 1,149, 538, 1,222, 537 |
| four-tile `RandomSystemLong`, two cache and two spm tiles | 11, 12 | passed | 702, 703 |
| four-tile `QueueWrapLargeAcrossTiles` | | passed | 151 |
| cache top `CachedRandomLong` | 21, 22 | passed | 1,359, 2,565 |
| cache top `RandomLong` | 11, 12, 13, 14 | passed | 359, 1,055, 1,048, 1,170 |
| spm top `SpmRandomLong` | 11, 12 | passed | 1,012, 293 |
| memory tile `RandomLong` | 11, 12, 13, 14 | passed | 266, 202, 205, 192 |
| cache top `BankThroughput` | | passed, 88.2% over 50,000 cycles | 116 |
| crossbar `bank_throughput` | | passed, 87.4% over 50,000 cycles | 37 |

## Release status

This version is not a release, because `make pnr` has not passed and misses its target: 29 of the 42
layout runs have been made from this version's RTL under its port budgets, 23 passed and 6 miss setup or
hold, and 13 have not been laid out (known issues). Every feature of the requirements is in the RTL. The other
sign-off checks were run on this RTL: `.ci/run` (lint, elaboration, `make test`, the proofs, coverage and
the planted faults), the whole of `make test-slow`, `make synth` of both builds at full size under the
port budgets, and `make gates` of both builds from unknown state; the memory tile is in neither synthesis. `make model`
was not run again on this version, and its models do not depend on the RTL.
We mapped each feature of the requirements and the specification to the top-level and four-tile tests by
the test plan, the test names and their docstrings, reading about a dozen of those tests in full, and wrote
a test for each gap found. What is tested only in a unit bench is listed in the known issues. The data
losses in the known issues follow an uncorrectable ECC error or a memory error and are logged, and none of
them is a hang.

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
| memory tile, non-coherent READ alone, 256-byte packets at full rate, 150-cycle memory | at least 28 B/cycle from DRAM to the link | 28.44 B/cycle over the middle three quarters of the stream, 27.62 over the whole run | memory tile bench `BypassReadRate`, `make test` |
| memory tile, non-coherent WRITE alone, as above | at least 28 B/cycle from the link to DRAM | 28.44 B/cycle, 28.43 over the whole run | `BypassWriteRate`, `make test` |
| memory tile, non-coherent READ and WRITE at once | reported against the link's 25.6 B/cycle each way | READ 22.02 B/cycle, WRITE 23.55 B/cycle | `BypassBothWays`, `make test` |
| memory tile, coherent READ and WRITE streams | reported, limited by the 32 entries | READ 10.70 B/cycle, WRITE 12.02 B/cycle | `CoherentStreams`, `make test` |
| memory tile, coherent and non-coherent READ streams mixed | reported | 16.77 B/cycle | `BypassMixed`, `make test` |
| cells of the full-size builds before placement | at most 40,000 per run for layout | cache build 1,039,216, spm build 771,361; the crossbar 123,304 in the cache build and 89,703 in the spm build | `make synth` |
| worst setup slack at 360 MHz, slow corner, before placement, tile timed whole | 0 ps or more | cache build +176 ps (from the memory port's read ID into NI-out's DRAM read bursts), spm build +425 ps (NI-in's reply path through the region lookup), no failing endpoint in either; the tile's own ports under the port budgets of `syn/constraint.sdc` | `make synth` |
| layout at 128 KiB, both corners, every module of both builds | every net routed, no DRC violation, no negative setup or hold slack | under the port budgets of this version, 29 of 42 runs laid out from this version's RTL: 23 passed; `ni_out_packetizer-cache` misses setup by 65.0 ps, `noc_if-cache` by 22.1 ps, `ni_out_arbiter-spm` by 6.1 ps, `ni_in_reply-cache` by 5.5 ps with hold missed by 15.1 / 21.0 ps, `ni_in_arbiter-cache` by 4.9 ps, and `miss_slice-cache` misses hold by 0.8 ps at the fast corner (all with 0 DRC violations, 0 unrouted nets); 13 not laid out (known issues); before this version's mends all 42 met their budgets at the slow corner before placement (worst +21 ps, `ni_out_dma_burst-cache`) and both wiring runs passed with no cell of their own (table below) | `make pnr`; the screen before placement by `make budgets` |
| gate-level netlist at 128 KiB from unknown state, Icarus, every flop and RAM word at X | control outputs known after reset, one top-level test passes | cache build (972,345 cells): passed, every control output known from the first cycle after reset, `HitLatency` passes; spm build (708,817 cells): passed, every control output known from the first cycle after reset, `SpmAbsentUnits` passes; 146 minutes for both with their synthesis, beside layout runs, a synthesis, `make test-slow` and a CI rehearsal | `make gates` |
| line and branch coverage of the shipped RTL | at least 90% | 99.7% of lines (6,945 of 6,965), 99.6% of branches (2,445 of 2,456), both builds and the memory tile, four-tile benches not counted; 14 of 16 cover points hit | `make test`, then `make coverage` |

The remote-write figure is taken at the ports as the interface specification's Figures section says, so it
may be up to two cycles late.

Layout runs at 128 KiB (`make pnr`) under the port budgets of this version (architecture note, Synthesis
and layout), with setup and hold slack at the slow (WC) and fast (BC) corner. Hold is repaired toward a
margin of 10 ps. The runs are listed in the architecture note with the modules each one holds.

| Run | Cells after synthesis | Cells placed | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|
| event_claims-cache | 2,242 | 5,047 | +23.8 / +102.6 | +58.5 / +11.1 | 0 | 0 | passed |
| mem_isolator-cache | 3,329 | 5,664 | +47.4 / +77.5 | +29.9 / +5.1 | 0 | 0 | passed |
| miss_axi-cache | 2,200 | 3,668 | +0.7 / +69.1 | +23.0 / +6.6 | 0 | 0 | passed |
| miss_maint-cache | 484 | 691 | +15.6 / +77.3 | +52.8 / +9.6 | 0 | 0 | passed |
| miss_ops-cache | 5,744 | 9,254 | +2.4 / +102.4 | +22.3 / +7.3 | 0 | 0 | passed |
| miss_slice-cache | 13,048 | 19,204 | +6.3 / +104.9 | +22.4 / -0.8 | 0 | 0 | hold missed |
| ni_in_arbiter-cache | 5,301 | 8,106 | -4.9 / +45.0 | +29.8 / +0.8 | 0 | 0 | setup missed |
| ni_in_err-cache | 1,404 | 2,555 | +18.1 / +158.5 | +52.5 / +9.1 | 0 | 0 | passed |
| ni_in_follow-cache | 1,992 | 2,939 | +139.7 / +212.2 | +38.8 / +4.5 | 0 | 0 | passed |
| ni_in_reply-cache | 9,779 | 12,118 | -5.5 / +49.0 | -15.1 / -21.0 | 0 | 0 | setup and hold missed |
| ni_out_arbiter-cache | 4,882 | 5,400 | +2.4 / +87.4 | +8.3 / +6.3 | 0 | 0 | passed |
| ni_out_arbiter-spm | 4,874 | 5,449 | -6.1 / +74.6 | +18.0 / +6.7 | 0 | 0 | setup missed |
| ni_out_core-cache | 5,430 | 7,640 | +59.0 / +130.0 | +44.2 / +6.7 | 0 | 0 | passed |
| ni_out_dma_direct-cache | 35,628 | 39,094 | +9.6 / +224.0 | +43.3 / +3.6 | 0 | 0 | passed |
| ni_out_dma_write-cache | 9,509 | 11,088 | +9.4 / +78.7 | +29.8 / +7.8 | 0 | 0 | passed |
| ni_out_notifier-cache | 2,766 | 4,008 | +2.0 / +203.1 | +42.3 / +2.3 | 0 | 0 | passed |
| ni_out_packetizer-cache | 8,554 | 10,525 | -65.0 / +117.0 | +41.6 / +5.4 | 0 | 0 | setup missed |
| ni_out_source-cache | 12,572 | 18,616 | +6.6 / +135.8 | +48.5 / +4.8 | 0 | 0 | passed |
| ni_out_table-spm | 22,696 | 24,338 | +11.6 / +230.9 | +67.4 / +9.4 | 0 | 0 | passed |
| noc_if-cache | 27,762 | 34,718 | -22.1 / +136.5 | +55.2 / +9.6 | 0 | 0 | setup missed |
| queue_follow-cache | 10,973 | 16,197 | +7.9 / +108.5 | +43.7 / +4.8 | 0 | 0 | passed |
| reconfig-cache | 5,052 | 5,557 | +18.1 / +78.6 | +46.5 / +6.5 | 0 | 0 | passed |
| xbar_arbiter-cache | 1,221 | 2,936 | +43.0 / +115.4 | +52.3 / +9.6 | 0 | 0 | passed |
| xbar_arbiter-spm | 706 | 2,091 | +39.5 / +113.0 | +45.6 / +7.1 | 0 | 0 | passed |
| xbar_queue-cache | 3,265 | 5,268 | +37.8 / +233.8 | +43.9 / +6.3 | 0 | 0 | passed |
| xbar_queue_plain-cache | 3,250 | 5,246 | +26.8 / +238.0 | +45.3 / +6.8 | 0 | 0 | passed |
| xbar_return-cache | 2,529 | 2,504 | +6.8 / +252.6 | +30.3 / +9.1 | 0 | 0 | passed |
| xbar_steer-cache | 116 | 245 | +40.2 / +101.5 | +49.6 / +19.7 | 0 | 0 | passed |
| xbar_steer-spm | 90 | 190 | +55.3 / +107.3 | +48.6 / +19.4 | 0 | 0 | passed |

## Known issues

- Layout misses its target at 360 MHz. Every run takes the port budgets of this version, under which the
  delays of two neighbouring runs on any path between them fit in one cycle. 29 of the 42 runs have been
  laid out under them from this version's RTL (table above) and 23 passed; each figure is the best of at
  most two attempts. `noc_if-cache` misses setup by 22.1 ps on its first attempt, port to port from
  `request_out_flit_i` through a compare to `request_out_ready_o`, of which the two port buffers take 52 ps.
  A second attempt with unbuffered ports was not made.
  `ni_out_packetizer-cache` misses setup by 65.0 ps (head header to flit, NI-out's flit path below),
  `ni_out_arbiter-spm` by 6.1 ps (the unbuffered `table_err_valid_i`, 60 loads, to `read_err_ready_o`),
  `ni_in_reply-cache` by 5.5 ps (the region lookup's result into the reply's target) and misses hold by
  15.1 ps at WC and 21.0 ps at BC (the lookup result into `c_ack_q`), `ni_in_arbiter-cache` by 4.9 ps (the
  reply's lookup request to the lookup address, on its second attempt, 23.2 ps on the first) and
  `miss_slice-cache` misses hold by 0.8 ps at the fast corner (the claim info into the captured data). The
  margins before placement are as small as +21 ps, and placement adds 20 to 250 ps on the runs' dies, most
  on dies sized for their pin counts, so the runs on paths through several units pass only by settings
  such as pins on M4 to M7 and smaller dies, which the runs of the notifier, the shared ports, the return
  arbiter, NI-in's arbiter and the miss unit's bank ops take. `reconfig-cache`, the one run whose RTL
  changed with the walk's report address, missed setup by 0.7 ps on its first attempt, port to port from
  `csr_config_read_index_i` through one gate to `art_config_read_index_o`, and passed on its second with
  setup repaired to a margin of 20 ps. 13 runs have not been laid out from this
  version's RTL under these budgets: `art-cache`, `bank-cache`, `bank-spm`, `core_port-cache`,
  `core_port-spm`, `counter_slots-cache`, `csr-cache`, `csr-spm`, `miss_answers-cache`,
  `miss_memory-cache`, `ni_in_request-cache`, `ni_out_dma_burst-cache` and `ni_out_table-cache`. The RTL of
  the bank and the counter slots changed with the mends of the error reports and the walk's dropped
  lines. `bank-cache` was stopped in detailed routing with its router at 17 GB, and `counter_slots-cache`,
  `ni_in_request-cache` and `ni_out_dma_burst-cache` were stopped there for lack of memory or of time.
  `art-cache` (35,293 cells after synthesis) was stopped in global routing while it removed overflow, with
  setup at -306.5 ps after clock tree synthesis on the lookup result `ni_out_result_o`, and `csr-spm`
  (22,576 cells) at 80% of the detailed router's first pass with 5,591 violations, `core_port-spm` (28,656
  cells) at 70% with 3,391 and `core_port-cache` (28,132 cells) at 50% with 1,849, each router at about
  8 GB, all three after global routing had met setup. None of them has a figure after routing. `make pnr` was not run whole; its summary (`syn/pnr_summary.py`) was run over
  the runs made one by one. The per-unit runs are therefore not a sign-off at 360 MHz. The runs are not timed
  together: the budgets cover each unit's own logic and 25 ps for the flow's buffer on each port, but
  neither the wires between units nor the distribution of `rst_ni` from the tile's port, which must reach
  every unit by 30% of the cycle, and the tile is not timed whole from the units' layouts.
- The return arbiter's and the shared ports' ports are unbuffered, so each input port drives its first
  gates directly, and that load is timed in neither the run nor the run that drives the port. In
  `ni_out_arbiter-cache` the unbuffered `notify_err_valid_i` reaches 441 ps of slew against the 320 ps
  limit (56 pins). `make pnr` does not check slew, so the run counts as passed. `xbar_return-cache` passes
  by 6.8 ps on a pin placement hook (`syn/return_pins.tcl`) whose groups the pin placer failed to place at
  other die sizes.
- NI-out's flit path, from the source buffer's head lane through the packetizer, the shared ports, the
  network interface's ready, the shared ports again and the packetizer's row pop to the DRAM read bursts,
  needs 0.4% more than its runs' delays allow, about 12 ps over the cycle once the uncertainty and the port
  buffers are counted, before wires. Every run on it meets its share before placement only because the
  netlist has no port buffers yet. The path needs retiming in NI-out's RTL.
- The budgets were set from this version's netlists before placement (`make budgets`). A change that
  lengthens a path through a unit needs them set again.
- Some modules are laid out once for every instance that differs only by a constant: one miss slice, tag
  pipe and data bank (bank 0) and one return arbiter (the core requester's). The core port runs at eight
  reorder slots. The moved parents' logic was checked by the unit and top tests and, for NI-in, NI-out and
  the DRAM read path, by eqy against the old parents; the crossbar's, event unit's and miss unit's moves
  were not proved equal (an eqy run of the event unit was stopped undecided). Every run's hold repair takes
  buffers on each input bit that reaches a flop, because the 50 ps clock uncertainty applies to hold
  against the 20 ps minimum input delay, so it runs with the resizer's highest limit, as many buffers as
  instances. The detailed router's memory grows with the die's area, to about 10 GB for a die of 105 um,
  so only two such runs fit side by side. At 20% utilization with a pin on every track, the detailed router
  of `miss_memory-cache` kept two shorts, one on M4 and one on M6, from its 26th pass to its 58th, where it
  was stopped, so it is placed at 15%, which has not yet been routed.
- The constraints set the clock period to 2,778 ps, which is 0.2 ps longer than the 2,777.8 ps of 360 MHz.
  Both builds in `make synth` have more than 30 ps of setup slack, so by arithmetic they would also meet
  the exact period, but the passed layout runs keep as little as 0.7 ps (`miss_axi-cache`), and no run was
  made at the exact period.
- `make pnr` does not check slew or capacitance, so a run with a maximum-slew violation in its final report
  is counted as passed. The slew reports of the runs made under the port budgets were not read.
- `make gates` is a single run with every flop and RAM word at X, so it catches a control register that
  misses its reset (a planted missing reset of NI-in's reply valid left the AXI read valid unknown to the
  end of the check). It depends on synthesis keeping the RTL's masking: an earlier netlist of the spm build
  let unreset data flops into the reset cone of NI-in's job pointer, whose RTL resets it outright, and a
  later synthesis of the same RTL did not. No cell has been found pessimistic, so no flop is set and the
  two-pattern comparison is not built. An Icarus compile of the cache netlist takes about 9.4 GiB.
- `ART_COMMIT.DRAINING` covers the accesses that a reconfiguration walk waits for. Cacheable and
  non-cacheable core accesses, core remote ops and queue deliveries of parked reads are not counted. The
  table follows two epochs, so a commit made while DRAINING reads 1 extends it, and software that commits
  without pause keeps DRAINING, and the wait of a walk started meanwhile, high with no bound. A register
  commit between an unlock's settle and its removal is covered only by the region table's random unit test
  and the checkers.
- A DIRTY line whose tag entry turns uncorrectable loses its stored bytes when the walk rewrites the entry,
  because no good entry holds its address. Only the error log shows it (ECC_UNCORRECTED). Stores merged
  into a refill are kept when the victim's entry turns bad before the fill of row 1, which writes it good
  (R55), but not when it turns bad after that fill while the MSHR still answers waiting loads.
- Cacheable accesses are not counted by the access fence; they are kept out of a walk's way by the
  allocation block. Queue deliveries of parked reads are not counted either; the walk refuses a QUEUE line
  while reads are parked. No checker property asserts that a direct burst's lookup follows its first beat.
- The merged stores of a failed refill are lost when memory also answers their write with an error. Each
  store was answered OKAY when it merged, so only the error log shows it, as a second LOCAL_ACCESS at the
  line.
- MSHRs and write-back lines are split per bank (two and one), so a bank with both MSHRs busy retries a miss
  while other banks have free ones. A retried core beat holds every younger core beat of its bank, whatever
  its line, until it passes. While a miss answer waits on the shared return path (at most four cycles), the
  next remote beat and the core beats behind it wait too. The bound of four follows from the core port's
  four line guards.
- With queues of two, a core stream to one bank reaches at most two ops in five cycles. No target covers it.
- A core remote op that times out and whose reply never comes (its request lost to a reset of the
  destination, or its reply dropped at the network input) keeps its generation out of use until the tile is
  reset. Once all 32 generations of a line guard are held, every remote op that takes that guard answers
  SLVERR at once. The core port takes the lowest free guard, so a core that issues one remote op at a time
  then has every remote op refused until a reset. The refusal is reached by the NI-out unit bench
  (`test_core_replies_far_late`) and by `CacheRepliesAfterAllOps` and `SpmRepliesAfterAllOps`, where the
  replies do come. `SpmDramMemoryTileResetAndTimeouts` loses six replies of one guard and
  `CacheGuardsRunOutAndFreed` two of each guard, and the refusal comes that many ops earlier. No test loses
  32 replies.
- A clean or invalidate by set and way that meets an uncorrectable tag entry logs ECC_UNCORRECTED at the own
  window with the set from `MAINT_ADDR` and `MAINT_ADDR`'s bits above the set, where the interface
  specification (Error log) gives the line's address for tag errors and (Reconfiguration and maintenance
  fields) says only the set bits of `MAINT_ADDR` count in this form. The op names its line by set and way
  alone: for a way locked to a region, its line's address is the region's, which no unit looks up by way and
  set; for a cache way, it is lost with the entry. The specification does not say which address such a report
  takes (cache top `MaintSetWayReportAtLine`, an expected failure, with the region's line as the address).
- A READ packet whose source line has an uncorrectable tag entry is answered by a plain RDATA whose data
  flits are poisoned, with neither flags.error nor flags.failure set, where the interface specification
  (Outcomes, and Receiving errors) asks for a failure RDATA with both flags, carrying no data flit. The
  report itself is right: ECC_UNCORRECTED at the line's address with the network input's source (cache top
  `CacheReadFailureReply`, spm top `SpmReadFailureReply`, expected failures).
- DRAM-source transfers to other tiles are read one after another, two at a time, so a long one delays the
  DRAM-source transfers behind it, though not the others. Own-tile DRAM transfers whose source and
  destination differ in address bits [4:0] need two bank writes a row and run at about half rate, and a
  burst's counter add is made one at a time.
- The scrubber makes one report per row and per tag set write, so the scrub counts can be low when two
  faults meet in one row or set, and it skips the stale rows of a way being refilled. Its bound of 67
  cycles counts only cycles with a free output credit.
- The random four-tile run checks its stale replies as a lower bound only, and a packet closed by the
  network at a sender's reset was not seen in the runs made, so that prediction is covered by the injected
  cut packets alone. Zones and mailbox slots lost to an op cut by a reset stay out of the final compare for
  the rest of the run, so after three resets part of each tile goes unchecked. Notifications, queue
  deliveries and counters reaching zero are checked by polling until the predicted value appears, so lateness
  within the limit is not caught.
- During an unlock walk, drains of the region's counter lines take the entry the walk removed (review row
  R57). That entry is the one the walk checked at its start, so if software commits the same index while the
  unlock waits to remove it, the drains still use the walk's entry, which holds the lines being walked.
- The memory tile's memory checker (`scn_home_mem_checker`) matches beats to lines from the first line of
  an access, counting two beats a line, so a one-beat access meets no line and a burst that starts in a
  line's second row misses its last line: its one-access-a-line rule is checked on fewer beats than it
  covers. The memory unit's bench has no WRITE slot test; the slot rows' strobes are checked by the rows'
  bench and the memory tile's cut WRITE tests.
- Not tested at the top level: ERR_COUNT saturating at 65,535 (unit test only), the scrubber's interval
  spacing, a counter-slot claim lost to another bank in the same cycle, and a retried beat holding the younger
  beats of its bank (unit tests only).
- The rumur message model with the remote core dequeue (13,055,820 states) passed `make model` in 71 s
  at a load of about 10 to 12, within its limit of 300 s; at a load of about 40 it had run past the limit. Its
  counterexample, a reset of the queue's tile while a remote core dequeue waits in its input, leaves the
  core's store to complete only through `REMOTE_TIMEOUT`. The four-tile test `QueueDequeueLostToReset`
  shows it: the store answers SLVERR 2,007 cycles after issue, with `REMOTE_TIMEOUT` at 2,000.
- The testbench's RAM injector (`dv/common/ram_inject.py`) rewrites a whole RAM cell from the value it
  reads, and its writes land at the end of the time step, so a second flip of one row or tag set in the
  same time step undoes the first. Every current test flips separate cells or waits a clock between flips.
- The unit testbenches were not written independently of their units' RTL. The independent checks are the
  top-level and four-tile testbenches, written from the specification alone.
- Of the 87 planted faults in `dv/mutants.tsv`, 41 are in control logic and 46 in data paths, classed by
  the draw script's keyword rule. M77 to M94 were chosen by hand, one on the line of each recent mend:
  NI-out's generation sets and `REMOTE_TIMEOUT` compare, the WRITE slot rows' written flags, the rows that a
  WRITE's data flits wrote, the home entries' covered and partial words and refused ACKs, the QUEUE size
  code, non-cacheable DRAM and SLOTS_EXHAUSTED refusals, the data bank's reported word and domain, the
  tag pipe's dropped-line rules and the walk op's tag. Each names the test written for its mend or its unit
  bench, and all 18 are killed. M64 to M76 were drawn with the script over the memory tile's units, after their benches passed,
  and all 13 are killed. M54 to M63
  were drawn with the script over the miss unit, NI-out's DRAM reader, direct path and counter add, the
  queue follow-on logic and the core port; none fell in the core port's lookup stage or NI-out's DRAM
  writer. M44 survives because it is equivalent (a one-bit pointer), which eqy showed in all 6,334
  partitions (`dv/formal/m44_equivalence.eqy`), and is waived in `dv/mutants_waived.txt`. M54 is killed by
  the miss bench's cycle watchdog, which `make mutants-ci` sets to 30,000 cycles (the longest drain of the
  unmutated miss tests is 9,499 cycles; their own runs keep 150,000).
- A rehearsal of `.ci/run` on a clean clone of this version's RTL and tests with an empty HOME, on eight
  cores beside two layout runs, `make synth`, `make gates` and `make test-slow`, at a load of about 9 to 32,
  passed in 3,148 s (574 passed, three expected failures), with 86 of the 87 planted faults killed (M44
  waived, 3,583 s of CPU).
- Coverage counts only procedural code: Verilator places no point on continuous assignments, so they are
  outside the figures. The four-tile benches record no coverage: their tiles 1 to 3 are built as one
  hierarchical block, and such a build with coverage crashed at the end of the run. A whole `make test` hit
  99.7% of the lines (6,945 of 6,965) and 99.6% of the branches (2,445 of 2,456) of the shipped RTL of both
  builds and the memory tile from the unit, single-tile and memory tile tests, the memory tile's own 99.8%
  (2,271 of 2,275) and 99.9% (731 of 732); the lines not hit are listed by `make coverage`.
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
- The tile side of directory coherence is not built. No tile sends GETS, GETM or PUTM or answers a probe,
  `sw/include/scn_regs.h` keeps region kind 3 reserved and has no coherent line states or memory-tile count,
  and the four-tile benches still use the testbench's memory tile model. The tiles' links keep two classes,
  and the memory tile has a three-class link of its own (`scn_home_link`), because `scn_noc_if` belongs to
  the tile builds whose layout has not yet passed. The coherence models leave out the memory tile's reset and
  recovery mode, the tile's timeouts, DRAM errors, partial stores, READ and WRITE of several lines, a second
  directory set and the non-coherent packets (protocol models note).
- The memory tile has not been synthesized or laid out. `make synth` and `make pnr` do not take it yet,
  so its timing at 360 MHz is not known. The likely long paths are the directory pipeline's grant through
  the entry fields to the RAM address, the chain lookup over 64 line fields, and the match of an answer
  against the entries, which decides in the same cycle whether the input writes its data.
- Coherent READ and WRITE streams through one home are limited by its 32 entries, as the architecture
  note's Budgets say: 10.7 B/cycle for READ and 12.0 B/cycle for WRITE at the memory tile's bench
  (`CoherentStreams`, `make test`). Non-coherent packets take slots instead and are not limited by them.
- The home is slower than the specification allows in three places. A Get's DRAM read waits for all its
  probes, also a GETM to a shared line. After a directory eviction, the line's read waits for the victim's
  probes and its dirty write. A coherent READ issues its bursts only once every line is decided. At the
  memory unit an entry burst that waits for its line holds the entry bursts behind it.
- A non-coherent packet waits before DRAM while any transaction entry names one of its lines, also an
  entry taken after it, so coherent transactions that follow each other on that line can hold it back
  without bound. This arises only when tiles disagree about a region's kind, which is a software error.
  Waiting only for the entries present when the packet was taken would bound it.
- The row buffers give DRAM read beats the write port ahead of network data, not in round robin as the
  architecture note says, because read beats cannot wait. The WRITE slot RAM is 288 bits wide, to keep the
  strobes of each row, and takes 15 register files where the architecture note counts 12.
- Directory ECC errors are injected only in the unit bench of the entries and the directory pipeline, not
  at the memory tile's bench. Counter and ERR_COUNT saturation at the memory tile and HOME_GEOMETRY with a
  COUNT_LOG2 of 1 or 3 are not tested. No formal proof covers the memory tile yet.
- The memory tile's bench takes its rate figures over the middle three quarters of each stream, where it
  neither fills nor drains. Over the whole run the non-coherent READ stream reached 27.6 B/cycle. The home's
  reference model infers which transaction a probe belongs to from what follows, because the entry tags of
  probes for a victim line and for the line itself look alike, so a rare interleaving could give a false
  error. The bench runs at about 4,000 cycles per second.
- The coherence specification's timeout bounds at their worst case ask for a `PROBE_TIMEOUT` above 2.7
  million cycles, and the tile's 32-bit `REMOTE_TIMEOUT` holds its bound only while fewer than about 1,370
  requests can wait at one home (coherence specification, Timeouts).
