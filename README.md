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
                 |        | remote ops          ^ ^          ^ error log        |
                 |        v                     | |          |                  | maintenance ops
                 |   +------------+  commands  +-----------+ |                  |
                 |   | scn_ni_out |<-----------| scn_event | |                  |
                 |   +------------+            +-----------+ |                  |
                 |     |       ^                  ^          |                  |
                 v     v       |                  |          |                  v
          +-------------------------------------------------------------------------+
          |  scn_bank_xbar: per-requester per-bank queues, oldest-first grant,       |
          |  return arbiters (core, NI-in, NI-out, refill and write-back)            |
          +-------------------------------------------------------------------------+
               |  x8 banks
          +--------------------------------------+
          | scn_tag_pipe  X T1 T2 D1             |  tags with SECDED, line states,
          | scn_data_bank       D1 D2 D3         |  event rules, data with SECDED
          +--------------------------------------+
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

- Both tops, `scn_cache_top` and `scn_spm_top`, contain core port, region table, crossbar, eight tag pipes
  and data banks, event unit, registers, the link interface, NI-in and NI-out, and in the cache build the
  miss unit and the reconfiguration walk that moves a way between cache and scratchpad.
- Miss unit (cache build): a write-back, non-blocking L2 with 16 MSHRs (two per bank) that merge missing
  stores into a 64-byte line buffer under a byte mask, missing loads answered from the buffer after the
  refill, tree pseudo-LRU that skips locked, EVICTING and reconfiguration-blocked ways, an eight-line
  write-back buffer (one line per bank), non-cacheable DRAM loads and stores, and the 256-bit AXI4 master
  shared in round robin with NI-out's DRAM bursts. Clean, invalidate and both, by address or by set and
  way, from the maintenance registers.
- Core port: AXI4 slave with 256-bit data and eight IDs, INCR and WRAP bursts, narrow and unaligned transfers
  with strobes, per-ID order, protection checks through the region table with SLVERR and an error-log entry,
  exclusive accesses answered OKAY with no write.
- Line states and the control alias: SCRATCHPAD, COMMAND, COUNTER and QUEUE lines, zeroing on entering
  SCRATCHPAD, command arguments stored in any order with atomic capture, counters with add-on-store, set word,
  acknowledgment adds and zero-crossing fires into 64 counter slots.
- SECDED on tags and data, read-modify-write for partial stores, forwarding, the D3-only write rule, poisoned
  words that stay uncorrectable under narrow stores.
- The network interface: credit link with own-tile loopback, NI-in executing WRITE, READ, ACK and RDATA with
  reply-space reservation, NI-out with 64 transfers, remote pull, notifications and core remote ops with
  timeouts. Four tiles joined by a reordering network model carry remote stores and loads and command-buffer
  RDMA with acknowledgments landing in counters.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and Python 3.11 with the packages in
`dv/requirements.txt` (cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, pytest). `.ci/run` installs the Python
packages and runs the checks that CI runs.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, bound checkers included; waivers in `rtl/lint/waivers.vlt` |
| `make test` | unit and top-level cocotb tests, assertions on, random initial state, fixed seeds |
| `make elab` | Yosys elaboration of both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants-ci` | the planted faults of `dv/mutants.tsv` whose units are listed in `dv/mutants_ci.txt` |
| `make test-slow` | long random runs and the full-length bank throughput measurement, outside CI |
| `make model` | the two rumur protocol models, outside CI |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7, outside CI |

The test command used by CI is `bash .ci/run`.

## Measured results

| Target | Requirement | Measured | Where, make target |
|---|---|---|---|
| core-port hit latency | 6 cycles | 6 cycles | cache top `HitLatency`, `make test` |
| bank throughput, three agents, 50,000 cycles | at least 85% completed | 87.1% | crossbar `bank_throughput`, `make test-slow` |
| 64 KiB RDMA over a 20-cycle network | at least 28 B/cycle, counter reaches zero | 28.5 B/cycle, reaches zero | four-tile `Rdma64KiB`, `make test` |
| 64-byte remote write over a 4-cycle network | at most 48 cycles | 41 cycles | four-tile `RemoteWriteLatency`, `make test` |
| DRAM to scratchpad over a 150-cycle memory | at least 28 B/cycle | not measured, NI-out's DRAM bursts not wired | |

The remote-write figure is taken at the ports as the interface specification's Figures section says, so it
may be up to two cycles late.

## Known issues

- NI-out's DRAM bursts are not wired to the memory port (its side is tied idle in the tile), so commands
  with a DRAM source or destination are refused and the DRAM streaming target is not measured.
- A refill that gets an error response loses the bytes of stores that had merged into its MSHR and were
  answered OKAY; only the error log shows it.
- The memory-side isolator of a tile reset is specified but not built, and no test of the cached path at the
  top level exists yet; the miss unit is tested with the crossbar and bank pipelines in `dv/unit/miss`.
- The spm build reaches DRAM through a memory tile, which is not built: its DRAM accesses answer SLVERR. The
  spm build has no top-level test yet; it is linted and elaborated only.
- Queue data rules (enqueue, dequeue, parked reads, follow-on FIFOs) are not built. Data ops on QUEUE lines
  answer SLVERR, and the protocol-model counterexamples that involve queues have no directed test yet.
- The patrol scrubber is not built, so a correctable error found by a plain read is corrected in the answer
  but stays in the RAM until a write covers it.
- A nack drops every core op of its bank in T1 and X, not only those of its line, so a core op that keeps
  being nacked (a counter leaving COUNTER while its notification waits) also holds the core's other ops to
  that bank until it passes.
- Several tests of the network path named in the test plan are not written yet: remote faults and timeouts
  across tiles, remote pull and local copies through the loopback at the system level, an acknowledgment and
  a core store meeting on one counter in one cycle, a tile reset while others send to it, and the
  third-tile incarnation case.
- `make synth` did not finish on the full-size design within the time given to it, and `make pnr` has not
  routed a unit yet. The region table alone synthesizes to about 71,000 cells, past the layout limit for one
  unit, and the error log's per-class capture is larger than it needs to be.
- The unit testbenches were not written independently of their units' RTL, the miss unit's included. The independent checks are the
  top-level and four-tile testbenches, written from the specification alone.
- Of the 30 planted faults in `dv/mutants.tsv`, 20 are in control logic and 10 in data paths, not half and
  half, because each unit's odd share was drawn as control.
- A CI run took 11 minutes on eight cores, past the ten-minute aim; on two cores it will take longer.
- Formal proofs and coverage are not set up yet.
