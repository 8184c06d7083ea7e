"""Bench of the home's memory side: a cycle loop that drives every port of home_memory_tb, an AXI memory
with slow, reordered and failing answers, and the reference model of what the rows and DRAM must hold."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

PERIOD_NS = 2
ROW_BYTES = 32
LINE_BYTES = 64
BLOCK_BYTES = 256
ROWS_PER_SLOT = 8
ENTRIES = 32
SLOTS = 24
IDS = 32
OKAY = 0
SLVERR = 2
POOL_ENTRY, POOL_READ, POOL_WRITE = 0, 1, 2
REPLY_RDATA, REPLY_ACK = 2, 3
ERR_DRAM_READ, ERR_DRAM_WRITE = 2, 3
LINE_BITS = 33
ALL_STROBES = (1 << ROW_BYTES) - 1


def rows_of_burst(first_line, last_line):
    """DRAM row addresses of a burst, in beat order."""
    base = first_line * LINE_BYTES
    return [base + ROW_BYTES * beat for beat in range(2 * (last_line + 1))]


def pause(rng, busy):
    return busy > 0 and rng.random() < busy


# AXI MEMORY


@dataclass
class Burst:
    ident: int
    addr: int
    beats: int
    cycle: int
    write: bool
    due: int = 0
    sent: int = 0
    resp: int = OKAY
    failed_beats: set = field(default_factory=set)
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)

    @property
    def lines(self):
        first = self.addr // LINE_BYTES
        return set(range(first, first + self.beats // 2))


class AxiMemory:
    """Memory at the isolator's memory side. Every burst is answered latency cycles (plus up to jitter)
    after its address, a write after its last beat, in any order across IDs, with read beats of different
    IDs interleaved. Rows in bad_reads answer SLVERR on their read beats, and a write burst that covers a
    row of bad_writes answers SLVERR and stores nothing. It records every rule of the memory port that
    the master breaks."""

    def __init__(self, dut, rng, latency=150, jitter=0, busy=0.0, response_busy=0.0, interleave=True):
        self.dut = dut
        self.interleave = interleave
        self.current = None
        self.rng = rng
        self.latency = latency
        self.jitter = jitter
        self.busy = busy
        self.response_busy = response_busy
        self.rows = {}
        self.bad_reads = set()
        self.bad_writes = set()
        self.reads = []
        self.writes = deque()  # addresses taken, waiting for data
        self.write_beats = deque()  # beats taken before their address
        self.responses = []
        self.outstanding = {}  # line -> burst
        self.read_ids = set()
        self.write_ids = set()
        self.violations = []
        self.offer_r = None
        self.offer_b = None
        self.ready = {"ar": 0, "aw": 0, "w": 0}
        self.r_beats = 0
        self.w_beats = 0
        self.read_bursts = 0
        self.write_bursts = 0
        self.failed = []  # (write, first row address)
        self.on_write_response = None

    # CONTENTS
    def read_row(self, addr):
        return self.rows.get(addr, bytes(ROW_BYTES))

    def write_row(self, addr, data, strobes):
        row = bytearray(self.read_row(addr))
        for lane in range(ROW_BYTES):
            if strobes >> lane & 1:
                row[lane] = data[lane]
        self.rows[addr] = bytes(row)

    def fill(self, addr, data):
        for offset in range(0, len(data), ROW_BYTES):
            self.rows[addr + offset] = bytes(data[offset:offset + ROW_BYTES])

    def violation(self, cycle, text):
        if len(self.violations) < 20:
            self.violations.append(f"cycle {cycle}: {text}")

    # PORT RULES
    def take_address(self, cycle, burst):
        dut = self.dut
        size = int((dut.m_axi_awsize if burst.write else dut.m_axi_arsize).value)
        kind = int((dut.m_axi_awburst if burst.write else dut.m_axi_arburst).value)
        cache = int((dut.m_axi_awcache if burst.write else dut.m_axi_arcache).value)
        if size != 5 or kind != 1 or cache != 0b0011 or burst.beats not in (2, 4, 6, 8):
            self.violation(cycle, f"bad burst fields size {size} burst {kind} cache {cache} beats {burst.beats}")
        if burst.addr % LINE_BYTES or burst.addr // BLOCK_BYTES != (burst.addr + 32 * burst.beats - 1) // BLOCK_BYTES:
            self.violation(cycle, f"burst at {burst.addr:#x} of {burst.beats} beats is misaligned or crosses 256 B")
        ids = self.write_ids if burst.write else self.read_ids
        if burst.ident in ids:
            self.violation(cycle, f"ID {burst.ident} reused while outstanding ({'write' if burst.write else 'read'})")
        ids.add(burst.ident)
        for line in burst.lines:
            if line in self.outstanding:
                self.violation(cycle, f"line {line:#x} accessed while an earlier access is outstanding")
            self.outstanding[line] = burst

    def retire(self, burst):
        for line in burst.lines:
            if self.outstanding.get(line) is burst:
                del self.outstanding[line]
        (self.write_ids if burst.write else self.read_ids).discard(burst.ident)

    # CYCLE
    def drive(self, cycle):
        dut = self.dut
        rng = self.rng
        for channel in self.ready:
            self.ready[channel] = 0 if pause(rng, self.busy) else 1
        dut.m_axi_arready.value = self.ready["ar"]
        dut.m_axi_awready.value = self.ready["aw"]
        dut.m_axi_wready.value = self.ready["w"]

        # one read beat of any burst that is due, bursts of one ID in order
        self.offer_r = None
        if not pause(rng, self.response_busy):
            due = [burst for burst in self.reads if burst.due <= cycle]
            seen = set()
            candidates = []
            for burst in due:
                if burst.ident not in seen:
                    seen.add(burst.ident)
                    candidates.append(burst)
            if self.current in candidates:
                self.offer_r = self.current
            elif candidates:
                self.offer_r = rng.choice(candidates) if self.interleave else candidates[0]
            self.current = None if self.interleave else self.offer_r
        if self.offer_r is not None:
            burst = self.offer_r
            addr = burst.addr + ROW_BYTES * burst.sent
            failed = addr in self.bad_reads
            data = bytes(rng.randrange(256) for _ in range(ROW_BYTES)) if failed else self.read_row(addr)
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = burst.ident
            dut.m_axi_rdata.value = int.from_bytes(data, "little")
            dut.m_axi_rresp.value = SLVERR if failed else OKAY
            dut.m_axi_rlast.value = int(burst.sent == burst.beats - 1)
        else:
            dut.m_axi_rvalid.value = 0

        self.offer_b = None
        if not pause(rng, self.response_busy):
            due = [burst for burst in self.responses if burst.due <= cycle]
            if due:
                self.offer_b = rng.choice(due)
        if self.offer_b is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.offer_b.ident
            dut.m_axi_bresp.value = self.offer_b.resp
        else:
            dut.m_axi_bvalid.value = 0

    def sample(self, cycle):
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and self.ready["ar"]:
            burst = Burst(int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1,
                          cycle, False)
            burst.due = cycle + self.latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0)
            self.take_address(cycle, burst)
            self.reads.append(burst)
            self.read_bursts += 1
        if int(dut.m_axi_awvalid.value) and self.ready["aw"]:
            burst = Burst(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1,
                          cycle, True)
            self.take_address(cycle, burst)
            self.writes.append(burst)
            self.write_bursts += 1
        if int(dut.m_axi_wvalid.value) and self.ready["w"]:
            data = int(dut.m_axi_wdata.value).to_bytes(ROW_BYTES, "little")
            self.write_beats.append((data, int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value)))
            self.w_beats += 1
        while self.writes and self.write_beats:
            burst = self.writes[0]
            data, strobes, last = self.write_beats.popleft()
            burst.data.append(data)
            burst.strobes.append(strobes)
            if last != (len(burst.data) == burst.beats):
                self.violation(cycle, f"WLAST {last} on beat {len(burst.data)} of {burst.beats}")
            if len(burst.data) == burst.beats:
                self.writes.popleft()
                rows = rows_of_burst(burst.addr // LINE_BYTES, burst.beats // 2 - 1)
                if any(row in self.bad_writes for row in rows):
                    burst.resp = SLVERR
                    self.failed.append((True, burst.addr))
                else:
                    for row, data_row, strobe_row in zip(rows, burst.data, burst.strobes):
                        self.write_row(row, data_row, strobe_row)
                burst.due = cycle + self.latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0)
                self.responses.append(burst)
        if self.offer_r is not None:
            if not int(dut.m_axi_rready.value):
                self.violation(cycle, "RREADY low out of reset")
            else:
                burst = self.offer_r
                addr = burst.addr + ROW_BYTES * burst.sent
                if addr in self.bad_reads:
                    burst.failed_beats.add(burst.sent)
                burst.sent += 1
                self.r_beats += 1
                if burst.sent == burst.beats:
                    self.reads.remove(burst)
                    if burst.failed_beats:
                        self.failed.append((False, burst.addr))
                    self.retire(burst)
        if self.offer_b is not None:
            if not int(dut.m_axi_bready.value):
                self.violation(cycle, "BREADY low out of reset")
            else:
                self.responses.remove(self.offer_b)
                self.retire(self.offer_b)
                if self.on_write_response is not None:
                    self.on_write_response(self.offer_b)

    def idle(self):
        return not (self.reads or self.writes or self.responses or self.write_beats)


# BENCH


class Bench:
    """One loop over all ports: at each falling edge the inputs are driven, and once the outputs have
    settled the handshakes of the coming rising edge are sampled."""

    def __init__(self, dut, seed=1, latency=150, jitter=0, busy=0.0, response_busy=0.0, interleave=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.memory = AxiMemory(dut, random.Random(seed * 7 + 1), latency, jitter, busy, response_busy, interleave)
        self.agents = []
        self.errors = []  # error reports (cls, addr, tile)
        self.in_writes = deque()  # (pool, index, data, strobes, over, done callback)
        self.out_reads = deque()  # (pool, index, callback(data, mask))
        self.out_pending = deque()
        self.out_busy = 0.0
        self.in_offered = None
        self.out_offered = None
        self.failures = []
        self.reset_active = True
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        self.quiet_inputs()

    def quiet_inputs(self):
        dut = self.dut
        for name in ("dram_valid", "taken_valid", "req_valid", "data_done", "data_malformed", "in_valid", "out_valid",
                     "reply_ready", "reply_sent", "busy_line_valid", "busy_victim_valid", "m_axi_arready",
                     "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        dut.mem_rst_ni.value = 0

    async def tile_reset(self, cycles=3):
        """Reset of the memory tile alone: the memory side and the memory keep running."""
        self.dut.rst_ni.value = 0
        self.in_writes.clear()
        self.out_reads.clear()
        self.out_pending.clear()
        for agent in self.agents:
            agent.reset()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def fail(self, text):
        if len(self.failures) < 20:
            self.failures.append(f"cycle {self.cycle}: {text}")

    async def start(self, cycles=4):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.dut.mem_rst_ni.value = 1
        self.reset_active = False
        cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.memory.drive(self.cycle)
            self._drive_rows()
            for agent in self.agents:
                agent.drive(self.cycle)
            await ReadOnly()
            if not self.reset_active:
                self.memory.sample(self.cycle)
            self._sample_rows()
            if int(dut.err_valid.value):
                self.errors.append((int(dut.err_cls.value), int(dut.err_addr.value), int(dut.err_tile.value)))
            for agent in self.agents:
                agent.sample(self.cycle)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def wait_for(self, condition, limit=100000, text="condition"):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"timed out waiting for {text} at cycle {self.cycle}")

    # ROW PORTS OF THE INPUT AND OUTPUT UNITS
    def _drive_rows(self):
        dut = self.dut
        self.in_offered = self.in_writes[0] if self.in_writes else None
        if self.in_offered is not None:
            pool, index, data, strobes, over, _ = self.in_offered
            dut.in_valid.value = 1
            dut.in_pool.value = pool
            dut.in_index.value = index
            dut.in_data.value = int.from_bytes(data, "little")
            dut.in_strb.value = strobes
            dut.in_over.value = over
        else:
            dut.in_valid.value = 0
        self.out_offered = None
        if self.out_reads and not pause(self.rng, self.out_busy):
            self.out_offered = self.out_reads[0]
            pool, index, _ = self.out_offered
            dut.out_valid.value = 1
            dut.out_pool.value = pool
            dut.out_index.value = index
        else:
            dut.out_valid.value = 0

    def _sample_rows(self):
        dut = self.dut
        if not int(dut.rst_ni.value):
            return
        if int(dut.out_rvalid.value):
            callback = self.out_pending.popleft()
            callback(int(dut.out_rdata.value).to_bytes(ROW_BYTES, "little"), int(dut.out_rmask.value))
        if self.in_offered is not None and int(dut.in_ready.value):
            self.in_writes.popleft()
            if self.in_offered[5] is not None:
                self.in_offered[5]()
        if self.out_offered is not None and int(dut.out_ready.value):
            self.out_reads.popleft()
            self.out_pending.append(self.out_offered[2])

    def check(self):
        assert not self.memory.violations, f"memory port rules broken: {self.memory.violations[:5]}"
        assert not self.failures, f"mismatches: {self.failures[:5]}"


# REFERENCE MODEL OF AN ENTRY'S ROWS


class EntryRows:
    """Rows and byte masks of the entries as the interface of the row buffers defines them."""

    def __init__(self):
        self.data = {}
        self.mask = {}

    def take(self, entry):
        for row in (2 * entry, 2 * entry + 1):
            self.mask[row] = 0

    def write(self, row, data, strobes, over):
        old = bytearray(self.data.get(row, bytes(ROW_BYTES)))
        mask = self.mask.get(row, 0)
        effective = strobes if over else strobes & ~mask
        for lane in range(ROW_BYTES):
            if effective >> lane & 1:
                old[lane] = data[lane]
        self.data[row] = bytes(old)
        self.mask[row] = mask | strobes


def strobe_bytes(strobes):
    return [lane for lane in range(ROW_BYTES) if strobes >> lane & 1]
