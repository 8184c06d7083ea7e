"""Memory side of the cache build's memory port: slow memory and a protocol monitor."""

import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.sparse_memory import SparseMemory

from dv.model.params import LINE_BYTES, OKAY

PAGE_BYTES = 4096
BUS_BYTES = 32
MISS_IDS = range(0, 16)
DMA_IDS = range(16, 32)
CACHE_LINE = 0b0011
CACHE_NONE = 0b0000


def pause_pattern(rng, busy, hold=lambda: False):
    """Ready or valid pattern: low with probability busy, and always while hold() is true."""
    while True:
        yield hold() or rng.random() < busy


@dataclass
class Burst:
    ident: int
    addr: int
    length: int
    size: int
    cycle: int
    resp: int = OKAY
    beats: list = field(default_factory=list)
    due: int = 0
    beat_resps: list = field(default_factory=list)  # per read beat, from the error map


@dataclass
class FailedTransaction:
    """A transaction the memory answered with an error: a read with at least one failed beat, or a write."""

    cycle: int
    write: bool
    ident: int
    addr: int
    nbytes: int
    resp: int


@dataclass
class ReadStall:
    """The R channel stopped after the first beats of a matching read burst, until resume_reads()."""

    predicate: object
    after: int
    burst: Burst = None
    rest: list = field(default_factory=list)
    active: bool = True


def _oldest_per_id(bursts):
    """Responses keep their order within one ID."""
    seen = set()
    oldest = []
    for burst in bursts:
        if burst.ident not in seen:
            seen.add(burst.ident)
            oldest.append(burst)
    return oldest


def _rows(burst):
    """Bus rows of a burst's beats, in beat order."""
    size = 1 << burst.size
    addr = burst.addr
    rows = []
    for _ in range(burst.length + 1):
        rows.append(addr - addr % BUS_BYTES)
        addr = addr - addr % size + size
    return rows


# MEMORY


class MemorySide:
    """Memory behind the memory port, reset only with the memory system.

    Every transaction is answered latency cycles after its address (write: after its last data beat), in
    any order across IDs, with random backpressure on all five channels. A reset of the tile alone changes
    nothing here: the memory answers every transaction it took, and the tile's isolator takes what the tile
    no longer wants. The port monitor, when attached, counts those responses and the closing beats.
    Faults and the error map make chosen transactions answer SLVERR or DECERR, and every such answer is kept
    in failed.
    """

    def __init__(self, dut, latency=150, busy=0.0, seed=1, log=None):
        self.dut = dut
        self.clock = dut.clk_i
        self.latency = latency
        self.rng = random.Random(seed * 31 + 5)
        self.log = log or logging.getLogger("cocotb.tb.memory")
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.aw = AxiAWSink(bus.write.aw, self.clock)
        self.w = AxiWSink(bus.write.w, self.clock)
        self.b = AxiBSource(bus.write.b, self.clock)
        self.ar = AxiARSink(bus.read.ar, self.clock)
        self.r = AxiRSource(bus.read.r, self.clock)
        for name in ("aw", "w", "b", "ar", "r"):
            logging.getLogger(f"cocotb.{dut._name}.m_axi_{name}").setLevel(logging.WARNING)
        self.mem = SparseMemory(2**39)
        self.faults = []  # MemoryFault of the reference model, each with its own count
        self.errors = {}  # 32-byte row -> (resp, reads, writes), until cleared
        self.failed = []  # FailedTransaction of every error answered, faults and error map alike
        self.monitor = None
        self.cycle = 0
        self.reads = []  # scheduled read bursts
        self.writes = deque()  # write bursts waiting for data
        self.data = deque()  # write beats not yet matched to an address
        self.responses = []  # write bursts waiting for their B
        self.write_data_held = False
        self.read_stall = None
        self.busy = 0.0
        self.set_busy(busy)
        cocotb.start_soon(self._run())

    # BACKPRESSURE

    def set_busy(self, busy):
        self.busy = busy
        rng = self.rng
        for sink in (self.aw, self.ar):
            sink.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))
        self.w.set_pause_generator(pause_pattern(random.Random(rng.random()), busy, lambda: self.write_data_held))
        for unit in (self.b, self.r):
            if busy:
                unit.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))
            else:
                unit.clear_pause_generator()
                unit.pause = False

    def hold_write_data(self, held):
        """WREADY low while held, so the tile's write beats back up behind the port."""
        self.write_data_held = held

    def stall_reads(self, predicate, after):
        """The next read burst that predicate accepts sends its first after beats, then the R channel stays
        idle until resume_reads(), as a memory that stalls mid-burst."""
        self.read_stall = ReadStall(predicate, after)
        return self.read_stall

    def resume_reads(self):
        if self.read_stall is not None:
            self.read_stall.active = False

    # STATISTICS OF THE LAST TILE RESETS, from the port monitor

    @property
    def discarded(self):
        return self.monitor.discarded if self.monitor else 0

    @property
    def zero_beats(self):
        return self.monitor.zero_beats if self.monitor else 0

    # CONTENTS

    def read(self, addr, nbytes):
        return self.mem.read(addr, nbytes)

    def write(self, addr, data):
        self.mem.write(addr, bytes(data))

    def _fault(self, addr, nbytes, write):
        for fault in self.faults:
            if fault.hits(addr, nbytes, write):
                fault.take()
                return fault.resp
        return OKAY

    # ERROR MAP
    # Unlike a fault, which answers a whole burst, an entry of the map fails exactly the read beats of its
    # rows, and every write burst that covers one of them. A failed write stores nothing.

    def set_errors(self, base, limit, resp, reads=True, writes=False):
        for row in range(base - base % BUS_BYTES, limit, BUS_BYTES):
            self.errors[row] = (resp, reads, writes)

    def clear_errors(self, base, limit):
        for row in range(base - base % BUS_BYTES, limit, BUS_BYTES):
            self.errors.pop(row, None)

    def _row_error(self, row, write):
        resp, reads, writes = self.errors.get(row, (OKAY, False, False))
        return resp if (writes if write else reads) else OKAY

    def failures(self, base, limit, since=0, write=None):
        """Transactions answered with an error that touch [base, limit), from cycle since on."""
        return [item for item in self.failed if item.cycle >= since and item.addr < limit
                and base < item.addr + item.nbytes and (write is None or item.write == write)]

    # CYCLE

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            # the channel models take this edge's handshakes in the same time step
            await Timer(1, "ps")
            self._take_addresses()
            self._take_data()
            self._answer_writes()
            self._answer_reads()

    def _take_addresses(self):
        while not self.ar.empty():
            ar = self.ar.recv_nowait()
            burst = Burst(int(ar.arid), int(ar.araddr), int(ar.arlen), int(ar.arsize), self.cycle)
            burst.due = self.cycle + self.latency
            nbytes = (burst.length + 1) << burst.size
            start = burst.addr - burst.addr % (1 << burst.size)
            burst.resp = self._fault(start, nbytes, False)
            burst.beat_resps = [burst.resp or self._row_error(row, False) for row in _rows(burst)]
            failed = [resp for resp in burst.beat_resps if resp != OKAY]
            if failed:
                self.failed.append(FailedTransaction(self.cycle, False, burst.ident, start, nbytes, failed[0]))
            self.reads.append(burst)
        while not self.aw.empty():
            aw = self.aw.recv_nowait()
            burst = Burst(int(aw.awid), int(aw.awaddr), int(aw.awlen), int(aw.awsize), self.cycle)
            nbytes = (burst.length + 1) << burst.size
            start = burst.addr - burst.addr % (1 << burst.size)
            burst.resp = self._fault(start, nbytes, True)
            for row in _rows(burst):
                burst.resp = burst.resp or self._row_error(row, True)
            if burst.resp != OKAY:
                self.failed.append(FailedTransaction(self.cycle, True, burst.ident, start, nbytes, burst.resp))
            self.writes.append(burst)

    def _take_data(self):
        while not self.w.empty():
            w = self.w.recv_nowait()
            self.data.append((int(w.wdata), int(w.wstrb), int(w.wlast)))
        for burst in self.writes:
            while self.data and len(burst.beats) <= burst.length:
                burst.beats.append(self.data.popleft())
        self._complete_bursts()

    def _complete_bursts(self):
        while self.writes and len(self.writes[0].beats) == self.writes[0].length + 1:
            burst = self.writes.popleft()
            if burst.resp == OKAY:
                self._store(burst)
            burst.due = self.cycle + self.latency
            self.responses.append(burst)

    def _store(self, burst):
        size = 1 << burst.size
        addr = burst.addr
        for data, strobes, _ in burst.beats:
            row = addr - addr % BUS_BYTES
            raw = data.to_bytes(BUS_BYTES, "little")
            for lane in range(BUS_BYTES):
                if strobes >> lane & 1:
                    self.mem.write(row + lane, raw[lane : lane + 1])
            addr = addr - addr % size + size

    def _answer_writes(self):
        due = [burst for burst in _oldest_per_id(self.responses) if burst.due <= self.cycle]
        self.rng.shuffle(due)
        for burst in due:
            self.responses.remove(burst)
            b = self.b._transaction_obj()
            b.bid = burst.ident
            b.bresp = burst.resp
            self.b.send_nowait(b)

    def _answer_reads(self):
        stall = self.read_stall
        if stall is not None and stall.burst is not None:
            if stall.active:
                return
            for r in stall.rest:
                self.r.send_nowait(r)
            self.read_stall = None
            return
        # one burst at a time goes to the R channel, so bursts of several IDs come back in any order
        if self.r.count() > 1:
            return
        due = [burst for burst in _oldest_per_id(self.reads) if burst.due <= self.cycle]
        if not due:
            return
        burst = self.rng.choice(due)
        self.reads.remove(burst)
        size = 1 << burst.size
        addr = burst.addr
        beats = []
        for index in range(burst.length + 1):
            row = addr - addr % BUS_BYTES
            r = self.r._transaction_obj()
            r.rid = burst.ident
            r.rdata = int.from_bytes(self.mem.read(row, BUS_BYTES), "little")
            r.rresp = burst.beat_resps[index]
            r.rlast = int(index == burst.length)
            beats.append(r)
            addr = addr - addr % size + size
        if stall is not None and stall.predicate(burst):
            stall.burst = burst
            beats, stall.rest = beats[: stall.after], beats[stall.after :]
        for r in beats:
            self.r.send_nowait(r)

    def idle(self):
        stalled = self.read_stall is not None and self.read_stall.burst is not None
        return (not self.reads and not self.writes and not self.responses and not self.data and self.r.empty()
                and self.b.empty() and not stalled)


# PROTOCOL MONITOR


@dataclass
class PortTransaction:
    channel: str
    ident: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int
    cache: int
    prot: int
    cycle: int
    beats: int = 0
    data_cycles: list = field(default_factory=list)
    resp: list = field(default_factory=list)

    @property
    def nbytes(self):
        return (self.length + 1) << self.size

    def lines(self):
        start = self.addr - self.addr % LINE_BYTES
        return range(start, self.addr - self.addr % (1 << self.size) + self.nbytes, LINE_BYTES)


class MemoryPortMonitor:
    """The tile's side of the memory port: every handshake, checked against the rules of the memory port.

    A reset of the tile alone does not end what the port has open. From the first cycle rst_ni is sampled
    low, every transaction whose address was taken or offered is old: a VALID raised must stay up with its
    payload until its handshake, the write beats still owed to old bursts come with no strobes (a beat
    already offered in that cycle excepted), and no new address is offered until every old response is in.
    Only the memory port's reset (mem_rst_ni, where the bench has it) clears the port.
    """

    PAYLOAD = {
        "aw": ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot"),
        "w": ("wdata", "wstrb", "wlast"),
        "ar": ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot"),
        "r": ("rid", "rdata", "rresp", "rlast"),
        "b": ("bid", "bresp"),
    }

    def __init__(self, dut, log=None):
        self.dut = dut
        self.log = log or logging.getLogger("cocotb.tb.memory_port")
        self.memory_reset = getattr(dut, "mem_rst_ni", None)
        self.cycle = 0
        self.violations = []
        self.reads = {}  # id -> open read
        self.writes = {}  # id -> open write
        self.write_data = deque()  # writes waiting for data, in AW order
        self.leading = deque()  # data beats ahead of their address
        self.history = []  # every address handshake
        self.r_beats = []  # (cycle, id, resp)
        self.w_beats = []  # (cycle, addr of the beat's row, strobes)
        self.b_responses = []  # (cycle, id, resp)
        self.dma_read_waits = 0
        self.held = {}
        self.resets = 0
        self.in_reset = False
        # old transactions of the last tile reset
        self.old = set()  # id(item) of open old transactions
        self.offered_at_reset = {}  # channel -> payload offered in the reset's first cycle
        self.discarded = 0  # responses of old transactions
        self.zero_beats = 0  # closing beats with no strobes
        self.strobed_after_reset = 0  # beats of old bursts sent with strobes after the reset
        cocotb.start_soon(self._run())

    def violation(self, text):
        self.log.error("memory port, cycle %d: %s", self.cycle, text)
        self.violations.append((self.cycle, text))

    def _pins(self, channel):
        return {name: int(getattr(self.dut, f"m_axi_{name}").value) for name in self.PAYLOAD[channel]}

    def _handshake(self, channel, tile_drives_valid):
        valid = int(getattr(self.dut, f"m_axi_{channel}valid").value)
        ready = int(getattr(self.dut, f"m_axi_{channel}ready").value)
        if tile_drives_valid:
            payload = self._pins(channel) if valid else None
            held = self.held.get(channel)
            if held is not None and payload != held:
                self.violation(f"{channel.upper()} payload or valid changed before its handshake")
            self.held[channel] = payload if valid and not ready else None
        return valid and ready

    async def _run(self):
        edge = RisingEdge(self.dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            if self.memory_reset is not None and not int(self.memory_reset.value):
                self._clear()
                continue
            tile_reset = not int(self.dut.rst_ni.value)
            if tile_reset and not self.in_reset:
                self._tile_reset()
            self.in_reset = tile_reset
            self._sample()

    def _clear(self):
        self.reads = {}
        self.writes = {}
        self.write_data = deque()
        self.leading = deque()
        self.held = {}
        self.old = set()
        self.offered_at_reset = {}
        self.in_reset = False

    def _tile_reset(self):
        self.resets += 1
        self.old = {id(item) for item in list(self.reads.values()) + list(self.writes.values())}
        self.offered_at_reset = {}
        for channel in ("aw", "w", "ar"):
            if int(getattr(self.dut, f"m_axi_{channel}valid").value):
                self.offered_at_reset[channel] = self._pins(channel)

    @property
    def draining(self):
        return bool(self.old) or "aw" in self.offered_at_reset or "ar" in self.offered_at_reset

    def _sample(self):
        if self._handshake("aw", True):
            self._address("aw", self._pins("aw"))
        if self._handshake("ar", True):
            self._address("ar", self._pins("ar"))
        if self._handshake("w", True):
            self._data(self._pins("w"))
        if self._handshake("r", False):
            self._read_beat(self._pins("r"))
        elif int(self.dut.m_axi_rvalid.value) and int(self.dut.m_axi_rid.value) in DMA_IDS:
            self.dma_read_waits += 1
        if self._handshake("b", False):
            self._response(self._pins("b"))

    def _address(self, channel, pins):
        prefix = channel
        item = PortTransaction(channel, pins[f"{prefix}id"], pins[f"{prefix}addr"], pins[f"{prefix}len"],
                               pins[f"{prefix}size"], pins[f"{prefix}burst"], pins[f"{prefix}lock"],
                               pins[f"{prefix}cache"], pins[f"{prefix}prot"], self.cycle)
        self.history.append(item)
        name = f"{channel.upper()} id {item.ident} addr {item.addr:#x} len {item.length} size {item.size}"
        if self.offered_at_reset.get(channel) == pins:
            # offered when the reset came: an old transaction that must still be taken
            del self.offered_at_reset[channel]
            self.old.add(id(item))
        elif self.draining:
            self.violation(f"{name}: a new address while old responses are due")
        open_set = self.reads if channel == "ar" else self.writes
        if item.ident in open_set:
            self.violation(f"{name}: ID already outstanding on its channel")
        open_set[item.ident] = item
        if item.addr >> 39:
            self.violation(f"{name}: address outside DRAM space")
        if item.burst != 1 or item.lock or item.prot:
            self.violation(f"{name}: burst {item.burst} lock {item.lock} prot {item.prot}")
        first = item.addr - item.addr % (1 << item.size)
        if first // PAGE_BYTES != (first + item.nbytes - 1) // PAGE_BYTES:
            self.violation(f"{name}: crosses a 4 KiB boundary")
        if item.ident in DMA_IDS:
            if item.size != 5 or item.length > 15 or item.cache != CACHE_LINE:
                self.violation(f"{name} cache {item.cache:#x}: not a DMA burst of up to 512 bytes")
        elif item.cache == CACHE_LINE:
            if item.size != 5 or item.length != 1 or item.addr % LINE_BYTES:
                self.violation(f"{name}: a cacheable transaction that is not one aligned line")
        elif item.cache == CACHE_NONE:
            if item.length != 0 or item.size > 5:
                self.violation(f"{name}: a non-cacheable transaction that is not one beat")
        else:
            self.violation(f"{name}: AxCACHE {item.cache:#x}")
        if channel == "ar":
            # only the miss unit's own writes hold its reads back; a DRAM transfer and a core access to one
            # line meet in a free order
            writes = [] if item.ident in DMA_IDS else [write for write in self.writes.values()
                                                       if write.ident not in DMA_IDS]
            held = [write.ident for write in writes if set(write.lines()) & set(item.lines())]
            if held:
                self.violation(f"{name}: read of a line with a write outstanding (AW id {held})")
        else:
            self.write_data.append(item)
            while self.leading and self.write_data:
                self._data_beat(*self.leading.popleft())

    def _data(self, pins):
        if self.draining:
            if self.offered_at_reset.get("w") == pins:
                del self.offered_at_reset["w"]
                self.strobed_after_reset += int(pins["wstrb"] != 0)
            elif pins["wstrb"]:
                self.violation("a beat owed to a burst cut by the reset carries strobes")
            else:
                self.zero_beats += 1
        self.leading.append((self.cycle, pins))
        while self.leading and self.write_data:
            self._data_beat(*self.leading.popleft())

    def _data_beat(self, cycle, pins):
        item = self.write_data[0]
        row = item.addr - item.addr % BUS_BYTES + BUS_BYTES * item.beats
        self.w_beats.append((cycle, row, pins["wstrb"]))
        item.beats += 1
        last = item.beats == item.length + 1
        if bool(pins["wlast"]) != last:
            self.violation(f"W beat {item.beats - 1} of AW id {item.ident}: WLAST {pins['wlast']}")
        if last:
            self.write_data.popleft()

    def _read_beat(self, pins):
        ident = pins["rid"]
        self.r_beats.append((self.cycle, ident, pins["rresp"]))
        item = self.reads.get(ident)
        if item is None:
            self.violation(f"R beat with id {ident} and no read outstanding")
            return
        item.beats += 1
        item.data_cycles.append(self.cycle)
        item.resp.append(pins["rresp"])
        if bool(pins["rlast"]) != (item.beats == item.length + 1):
            self.violation(f"R beat {item.beats - 1} of id {ident}: RLAST {pins['rlast']}")
        if pins["rlast"]:
            del self.reads[ident]
            self._retire(item)

    def _response(self, pins):
        ident = pins["bid"]
        self.b_responses.append((self.cycle, ident, pins["bresp"]))
        item = self.writes.pop(ident, None)
        if item is None:
            self.violation(f"B with id {ident} and no write outstanding")
        else:
            self._retire(item)

    def _retire(self, item):
        if id(item) in self.old:
            self.old.discard(id(item))
            self.discarded += 1
            if not self.draining:
                self.offered_at_reset = {}

    # QUERIES

    def idle(self):
        return not self.reads and not self.writes and not self.write_data and not self.leading

    def refills_of(self, line):
        return [item for item in self.history if item.channel == "ar" and item.ident in MISS_IDS
                and item.addr - item.addr % LINE_BYTES == line]

    def writes_to(self, line):
        return [item for item in self.history if item.channel == "aw" and line in item.lines()]

    def dma_reads(self, since=0):
        return [item for item in self.history if item.channel == "ar" and item.ident in DMA_IDS
                and item.cycle >= since]

    def most_outstanding(self, channel, ids):
        """Largest number of transactions with IDs in ids open at once on a channel."""
        events = []
        for item in self.history:
            if item.channel != channel or item.ident not in ids:
                continue
            events.append((item.cycle, 1))
            if channel == "ar" and item.data_cycles and len(item.data_cycles) == item.length + 1:
                events.append((item.data_cycles[-1], -1))
        level = peak = 0
        for _, step in sorted(events, key=lambda event: (event[0], event[1])):
            level += step
            peak = max(peak, level)
        return peak
