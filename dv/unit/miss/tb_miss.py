"""Miss unit with the crossbar and the bank pipelines, against a flat memory image and a slow AXI memory."""

import os
import random
from collections import deque
from types import SimpleNamespace

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite

from dv.common.ram_inject import RamInjector

PERIOD_NS = 2
MEMORY_LATENCY = 150
LINE_BYTES = 64
ROW_BYTES = 32
NUM_BANKS = 8
SET_W = int(os.environ.get("SCN_SET_W", "9"))
BANK_SET_W = SET_W - 3
TAG_LSB = 6 + SET_W
FULL_STRB = (1 << ROW_BYTES) - 1
LOAD_SLOTS = 16
STORE_TAGS = 16
WRITE_BIT = 0x80
DMA_ID = 0x10  # memory port ID bit of NI-out's DRAM bursts
OKAY = 0
# drain bound in cycles, tightened by the planted-fault runs
WATCHDOG = int(os.environ.get("SCN_MISS_WATCHDOG", "150000"))
ST_DIRTY = 2
ST_EVICTING = 3
ST_SCRATCHPAD = 4
WORD_BYTES = 8


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


class SlowRamRead(AxiRamRead):
    """Read side that starts each burst no earlier than a fixed latency after its address handshake.

    Bursts are served in address order and overlap their waits, so the latency holds per burst with many
    bursts in flight."""

    def __init__(self, bus, clock, *args, **kwargs):
        super().__init__(bus, clock, *args, **kwargs)
        self.cycle = 0
        self.arrivals = deque()
        self.bus_ar = bus.ar
        receive = self.ar_channel.recv

        async def delayed():
            ar = await receive()
            due = self.arrivals.popleft() + MEMORY_LATENCY
            while self.cycle < due:
                await RisingEdge(self.clock)
            return ar

        self.ar_channel.recv = delayed
        self.bad = []
        cocotb.start_soon(self._watch())

    async def _read(self, address, length):
        # a beat inside a bad range answers SLVERR
        if any(low <= address < high for low, high in self.bad):
            raise ValueError("bad address")
        return await super()._read(address, length)

    async def _watch(self):
        while True:
            await FallingEdge(self.clock)
            self.cycle += 1
            await ReadOnly()
            if int(self.bus_ar.arvalid.value) and int(self.bus_ar.arready.value):
                self.arrivals.append(self.cycle)


class FaultyRamWrite(AxiRamWrite):
    """Write side answering SLVERR inside its bad ranges."""

    bad = ()

    async def _write(self, address, data):
        if any(low <= address < high for low, high in self.bad):
            raise ValueError("bad address")
        return await super()._write(address, data)


class MemoryModel:
    """Write side and slow read side over one memory; a plain AxiRam would answer reads twice."""

    def __init__(self, bus, clock, size):
        self.write_if = FaultyRamWrite(bus.write, clock, None, size=size)
        self.read_if = SlowRamRead(bus.read, clock, None, size=size, mem=self.write_if.mem)

    def set_bad(self, ranges):
        self.read_if.bad = list(ranges)
        self.write_if.bad = list(ranges)

    def write(self, addr, data):
        self.write_if.write(addr, data)


def split(addr):
    """(bank, bank_set, tag, row) of a DRAM address."""
    line = addr // LINE_BYTES
    bank = line % NUM_BANKS
    bank_set = (line >> 3) % (1 << BANK_SET_W)
    tag = addr >> TAG_LSB
    row = (addr >> 5) & 1
    return bank, bank_set, tag, row


class Op:
    def __init__(self, addr, write, strb=FULL_STRB, data=bytes(ROW_BYTES), uncached=False):
        self.addr = addr & ~(ROW_BYTES - 1)
        self.write = write
        self.strb = strb
        self.data = data
        self.uncached = uncached
        self.rtag = None
        self.expect = None
        self.error = False  # SLVERR expected


class Bench:
    """Drives the core requester, answers the memory port and checks every answer against the image."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.image = {}
        self.outstanding = {}
        self.load_slots = list(range(LOAD_SLOTS))
        self.store_tags = list(range(STORE_TAGS))
        self.queue = []
        self.errors = []
        self.answered = 0
        self.cycle = 0
        self.walk_queue = []
        self.walk_waiting = {}
        self.dma = DmaDriver(self)
        self.error_reports = 0
        self.memory_errors = 0  # failed miss unit transactions, counted at the memory port
        self.read_failed = set()  # read IDs with an error beat before their last
        self.error_meetings = 0  # cycles in which one bank's read and write failed together

    async def start(self, busy=0.2):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        self.memory = MemoryModel(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, 2**39)
        for port in (self.memory.write_if, self.memory.read_if):
            for channel in ("aw_channel", "w_channel", "b_channel", "ar_channel", "r_channel"):
                if hasattr(port, channel):
                    getattr(port, channel).set_pause_generator(pause_pattern(self.rng, busy))
        dut.core_valid.value = 0
        dut.walk_valid.value = 0
        dut.walk_lock.value = 0
        dut.dma_ar_valid.value = 0
        dut.dma_aw_valid.value = 0
        dut.dma_w_valid.value = 0
        dut.answer_ready.value = 1
        dut.block_valid.value = 0
        dut.block_way.value = 0
        dut.block_set.value = 0
        dut.block_set_mask.value = 0
        dut.maint_start.value = 0
        dut.maint_clean.value = 0
        dut.maint_invalidate.value = 0
        dut.maint_set_way.value = 0
        dut.maint_way.value = 0
        dut.maint_addr.value = 0
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 5)
        dut.rst_ni.value = 1
        while not int(dut.ready.value):
            await RisingEdge(dut.clk_i)
        cocotb.start_soon(self._run())

    def fill(self, addr, length):
        data = bytes(self.rng.randrange(256) for _ in range(length))
        self.memory.write(addr, data)
        for offset in range(length):
            self.image[addr + offset] = data[offset]

    def row_image(self, addr):
        return bytes(self.image.get(addr + lane, 0) for lane in range(ROW_BYTES))

    def push(self, op):
        self.queue.append(op)

    # DRIVER AND MONITOR, one pass per falling edge

    def push_walk(self, count):
        """Walk ops sharing the miss unit's requester; each must come back exactly once."""
        for index in range(count):
            self.walk_queue.append((index % 32, self.rng.randrange(NUM_BANKS), self.rng.randrange(1 << BANK_SET_W),
                                    self.rng.randrange(16), False))

    def push_lock(self, rtag, bank, bank_set, way):
        """A lock as the reconfiguration walk sends it, sent again while it is refused."""
        self.walk_queue.append((rtag, bank, bank_set, way, True))

    def _walk_cycle(self):
        dut = self.dut
        if int(dut.walk_rsp_valid.value):
            rtag = int(dut.walk_rsp_rtag.value)
            if rtag not in self.walk_waiting:
                self._fail(f"walk answer with rtag {rtag:#x} and no walk op outstanding")
            else:
                op = self.walk_waiting.pop(rtag)
                if op[4] and int(dut.walk_rsp_resp.value) != OKAY:
                    self.walk_queue.append(op)
        if int(dut.walk_valid.value) and int(dut.walk_ready.value):
            op = self.walk_queue.pop(0)
            self.walk_waiting[op[0]] = op

    def _drive_walk(self):
        dut = self.dut
        if self.walk_queue and self.walk_queue[0][0] not in self.walk_waiting:
            rtag, bank, bank_set, way, lock = self.walk_queue[0]
            dut.walk_valid.value = 1
            dut.walk_lock.value = int(lock)
            dut.walk_rtag.value = rtag
            dut.walk_bank.value = bank
            dut.walk_bank_set.value = bank_set
            dut.walk_way.value = way
        else:
            dut.walk_valid.value = 0

    async def _run(self):
        dut = self.dut
        current = None
        while True:
            # inputs change at the falling edge, handshakes are read once the cycle has settled
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if current is None and self.queue:
                if self._take_tag(self.queue[0]):
                    current = self.queue.pop(0)
            self._drive(current)
            self._drive_walk()
            self.dma.drive()
            dut.answer_ready.value = int(self.rng.random() > 0.2)
            await ReadOnly()
            self._walk_cycle()
            self.dma.sample()
            self.error_reports += int(dut.read_err_valid.value) + int(dut.write_err_valid.value)
            self._count_memory_errors()
            if current is not None and int(dut.core_ready.value):
                self._accept(current)
                current = None
            self._sample_returns()

    def _count_memory_errors(self):
        """A read fails at its last beat if any beat failed, a write at its response; DRAM bursts are left out."""
        dut = self.dut
        read_bank = write_bank = None
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and not int(dut.m_axi_rid.value) & DMA_ID:
            read_id = int(dut.m_axi_rid.value)
            if int(dut.m_axi_rresp.value) != OKAY:
                self.read_failed.add(read_id)
            if int(dut.m_axi_rlast.value) and read_id in self.read_failed:
                self.read_failed.discard(read_id)
                self.memory_errors += 1
                read_bank = read_id >> 1
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and not int(dut.m_axi_bid.value) & DMA_ID:
            if int(dut.m_axi_bresp.value) != OKAY:
                self.memory_errors += 1
                write_bank = int(dut.m_axi_bid.value) % NUM_BANKS
        if read_bank is not None and read_bank == write_bank:
            self.error_meetings += 1

    def _take_tag(self, op):
        if op.write:
            if not self.store_tags:
                return False
            op.rtag = WRITE_BIT | self.store_tags.pop(0)
        else:
            if not self.load_slots:
                return False
            op.rtag = self.load_slots.pop(0)
        return True

    def _drive(self, op):
        dut = self.dut
        if op is None:
            dut.core_valid.value = 0
            return
        bank, bank_set, tag, row = split(op.addr)
        dut.core_valid.value = 1
        dut.core_bank.value = bank
        dut.core_uncached.value = int(op.uncached)
        dut.core_write.value = int(op.write)
        dut.core_tag.value = tag
        dut.core_bank_set.value = bank_set
        dut.core_row.value = row
        dut.core_strb.value = op.strb
        dut.core_data.value = int.from_bytes(op.data, "little")
        dut.core_rtag.value = op.rtag

    def _accept(self, op):
        if op.write:
            for lane in range(ROW_BYTES):
                if op.strb >> lane & 1:
                    self.image[op.addr + lane] = op.data[lane]
        else:
            op.expect = self.row_image(op.addr)
        self.outstanding[op.rtag] = op

    def _sample_returns(self):
        dut = self.dut
        if int(dut.rsp_valid.value):
            self._complete(int(dut.rsp_rtag.value), int(dut.rsp_resp.value) != OKAY,
                           int(dut.rsp_data.value), "bank")
        if int(dut.answer_valid.value) and int(dut.answer_ready.value):
            self._complete(int(dut.answer_tag.value), bool(int(dut.answer_error.value)),
                           int(dut.answer_data.value), "miss unit")

    def _complete(self, rtag, error, data, source):
        op = self.outstanding.pop(rtag, None)
        if op is None:
            self._fail(f"{source} answer with rtag {rtag:#x} and no op outstanding")
            return
        if error != op.error:
            self._fail(f"{source} answer error {error} for {'store' if op.write else 'load'} {op.addr:#x}")
        if not op.write and not op.error:
            got = data.to_bytes(ROW_BYTES, "little")
            if got != op.expect:
                self._fail(f"load {op.addr:#x} ({source}): got {got.hex()} expected {op.expect.hex()}")
            self.load_slots.append(rtag)
        else:
            self.store_tags.append(rtag & ~WRITE_BIT)
        self.answered += 1

    def _fail(self, text):
        self.errors.append(text)
        cocotb.log.error(text)

    async def drain(self, limit=WATCHDOG):
        for _ in range(limit):
            if not (self.queue or self.outstanding or self.walk_queue or self.walk_waiting or self.dma.busy()):
                await ClockCycles(self.dut.clk_i, 4)
                return
            await RisingEdge(self.dut.clk_i)
        if self.dma.busy():
            raise AssertionError(f"DRAM bursts still open: {self.dma.describe()}")
        if self.walk_queue or self.walk_waiting:
            raise AssertionError(f"walk ops: {len(self.walk_queue)} queued, {len(self.walk_waiting)} unanswered")
        waiting = ", ".join(f"{'store' if op.write else 'load'} {op.addr:#x} rtag {rtag:#x}"
                            for rtag, op in self.outstanding.items())
        raise AssertionError(f"{len(self.queue)} ops queued and {len(self.outstanding)} outstanding after "
                             f"{limit} cycles: {waiting}")

    async def maintain(self, addr, clean, invalidate, set_way=False, way=0, refused=False, limit=5000):
        """One maintenance command; returns once DONE or REFUSED was seen."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.maint_clean.value = int(clean)
        dut.maint_invalidate.value = int(invalidate)
        dut.maint_set_way.value = int(set_way)
        dut.maint_way.value = way
        dut.maint_addr.value = addr
        dut.maint_start.value = 1
        await ReadOnly()
        was_refused = bool(int(dut.maint_refused.value))
        await FallingEdge(dut.clk_i)
        dut.maint_start.value = 0
        if was_refused != refused:
            self._fail(f"maintenance {addr:#x} clean {clean} invalidate {invalidate}: refused {was_refused}")
        if was_refused:
            return
        for _ in range(limit):
            await ReadOnly()
            if int(dut.maint_done.value):
                await FallingEdge(dut.clk_i)
                return
            await FallingEdge(dut.clk_i)
        raise AssertionError(f"maintenance {addr:#x} not done after {limit} cycles")

    def memory_line(self, line):
        return bytes(self.memory.write_if.read(line, LINE_BYTES))

    def image_line(self, line):
        return bytes(self.image.get(line + offset, 0) for offset in range(LINE_BYTES))

    def check_memory_line(self, line, what):
        if self.memory_line(line) != self.image_line(line):
            self._fail(f"{what}: memory line {line:#x} holds {self.memory_line(line).hex()}, "
                       f"expected {self.image_line(line).hex()}")

    def forget_line(self, line):
        """The cached copy was dropped: the line reads as memory holds it."""
        data = self.memory_line(line)
        for offset in range(LINE_BYTES):
            self.image[line + offset] = data[offset]

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def read_back(self, lines):
        for line in lines:
            for row in range(2):
                self.push(Op(line + ROW_BYTES * row, False))


class DmaDriver:
    """DRAM bursts on the memory port's second source: reads checked against the image, writes against memory."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = []
        self.writes = []
        self.read_open = {}
        self.write_open = {}
        self.write_order = []
        self.w_beat = 0
        self.written = {}

    def busy(self):
        return bool(self.reads or self.writes or self.read_open or self.write_open or self.write_order)

    def describe(self):
        return (f"{len(self.reads)} reads and {len(self.writes)} writes queued, open reads {sorted(self.read_open)}, "
                f"open writes {sorted(self.write_open)}")

    def push_read(self, addr, beats):
        self.reads.append((addr, beats))

    def push_write(self, addr, beats):
        rng = self.bench.rng
        data = [bytes(rng.randrange(256) for _ in range(ROW_BYTES)) for _ in range(beats)]
        strobes = [rng.getrandbits(ROW_BYTES) for _ in range(beats)]
        self.writes.append((addr, data, strobes))

    @staticmethod
    def _free_tag(used):
        free = [tag for tag in range(16) if tag not in used]
        return free[0] if free else None

    def drive(self):
        dut = self.bench.dut
        dut.dma_ar_valid.value = 0
        dut.dma_aw_valid.value = 0
        dut.dma_w_valid.value = 0
        if self.reads:
            tag = self._free_tag(self.read_open)
            if tag is not None:
                addr, beats = self.reads[0]
                dut.dma_ar_valid.value = 1
                dut.dma_ar_addr.value = addr
                dut.dma_ar_len.value = beats - 1
                dut.dma_ar_tag.value = tag
        if self.writes:
            tag = self._free_tag(self.write_open)
            if tag is not None:
                addr, data, _ = self.writes[0]
                dut.dma_aw_valid.value = 1
                dut.dma_aw_addr.value = addr
                dut.dma_aw_len.value = len(data) - 1
                dut.dma_aw_tag.value = tag
        if self.write_order:
            _, data, strobes = self.write_open[self.write_order[0]]
            dut.dma_w_valid.value = 1
            dut.dma_w_data.value = int.from_bytes(data[self.w_beat], "little")
            dut.dma_w_strb.value = strobes[self.w_beat]
            dut.dma_w_last.value = int(self.w_beat == len(data) - 1)

    def sample(self):
        bench = self.bench
        dut = bench.dut
        if int(dut.dma_r_valid.value):
            tag = int(dut.dma_r_tag.value)
            if tag not in self.read_open:
                bench._fail(f"DRAM read beat with tag {tag} not open")
            else:
                addr, beats, index = self.read_open[tag]
                got = int(dut.dma_r_data.value).to_bytes(ROW_BYTES, "little")
                expect = bench.row_image(addr + ROW_BYTES * index)
                if got != expect or int(dut.dma_r_error.value):
                    bench._fail(f"DRAM read {addr:#x} beat {index}: got {got.hex()} expected {expect.hex()}")
                if bool(int(dut.dma_r_last.value)) != (index == beats - 1):
                    bench._fail(f"DRAM read {addr:#x} beat {index}: last {int(dut.dma_r_last.value)}")
                if index == beats - 1:
                    del self.read_open[tag]
                else:
                    self.read_open[tag] = (addr, beats, index + 1)
        if int(dut.dma_b_valid.value):
            tag = int(dut.dma_b_tag.value)
            entry = self.write_open.pop(tag, None)
            if entry is None or tag in self.write_order or int(dut.dma_b_error.value):
                bench._fail(f"DRAM write answer with tag {tag} not expected")
            else:
                addr, data, strobes = entry
                for beat, (row, strobe) in enumerate(zip(data, strobes)):
                    for lane in range(ROW_BYTES):
                        if strobe >> lane & 1:
                            self.written[addr + ROW_BYTES * beat + lane] = row[lane]
        if int(dut.dma_ar_valid.value) and int(dut.dma_ar_ready.value):
            addr, beats = self.reads.pop(0)
            self.read_open[int(dut.dma_ar_tag.value)] = (addr, beats, 0)
        if int(dut.dma_aw_valid.value) and int(dut.dma_aw_ready.value):
            tag = int(dut.dma_aw_tag.value)
            self.write_open[tag] = self.writes.pop(0)
            self.write_order.append(tag)
        if int(dut.dma_w_valid.value) and int(dut.dma_w_ready.value):
            _, data, _ = self.write_open[self.write_order[0]]
            if self.w_beat == len(data) - 1:
                self.write_order.pop(0)
                self.w_beat = 0
            else:
                self.w_beat += 1

    def check_memory(self):
        for addr, value in self.written.items():
            got = self.bench.memory.write_if.read(addr, 1)[0]
            if got != value:
                self.bench._fail(f"DRAM write byte {addr:#x}: memory holds {got:#x}, expected {value:#x}")


def cached_lines(rng, count, sets=2, base=0x1_0000_0000):
    """Lines crowding a few sets of every bank, so victims are chosen and dirty lines written back."""
    lines = set()
    while len(lines) < count:
        tag = rng.randrange(1, 40)
        bank_set = rng.randrange(sets)
        bank = rng.randrange(NUM_BANKS)
        lines.add(base + (tag << TAG_LSB) + ((bank_set * NUM_BANKS + bank) * LINE_BYTES))
    return sorted(lines)


def random_store(rng, line):
    row = rng.randrange(2)
    kind = rng.random()
    if kind < 0.3:
        strb = FULL_STRB
    elif kind < 0.7:
        word = rng.randrange(4)
        strb = 0xFF << (8 * word)
    else:
        strb = rng.getrandbits(32)
    data = bytes(rng.randrange(256) for _ in range(ROW_BYTES))
    return Op(line + ROW_BYTES * row, True, strb, data)


class MissTest(pyuvm.uvm_test):
    seed_offset = 0
    bench_class = Bench

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        seed = int(os.environ.get("SCN_SEED", "1")) + self.seed_offset
        self.bench = self.bench_class(dut, seed)
        await self.bench.start()
        await self.body()
        await self.bench.drain()
        self.bench.check()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError


@pyuvm.test()
class StoreStream(MissTest):
    """64 back-to-back 8-byte stores to one missing line merge into its MSHR, then read back."""

    async def body(self):
        bench = self.bench
        line = 0x2_0000_0000 + 0x40 * 3
        bench.fill(line, LINE_BYTES)
        for index in range(64):
            word = index % 8
            data = bytes(bench.rng.randrange(256) for _ in range(ROW_BYTES))
            bench.push(Op(line + ROW_BYTES * (word // 4), True, 0xFF << (8 * (word % 4)), data))
        await bench.drain()
        bench.read_back([line])


@pyuvm.test()
class LoadBeforeStore(MissTest):
    """A missing load returns memory data, never a younger store's bytes; a later load sees the store."""

    seed_offset = 1

    async def body(self):
        bench = self.bench
        for index in range(8):
            line = 0x3_0000_0000 + index * LINE_BYTES
            bench.fill(line, LINE_BYTES)
            bench.push(Op(line, False))
            bench.push(Op(line, True, 0xFF, bytes([index + 1] * ROW_BYTES)))
            bench.push(Op(line, False))
            bench.push(Op(line, True, 0xFF00, bytes([index + 9] * ROW_BYTES)))


@pyuvm.test()
class SameBytesDuringRefill(MissTest):
    """A store miss, then a store with the same bytes while the refill runs: the younger data wins."""

    seed_offset = 2

    async def body(self):
        bench = self.bench
        line = 0x4_0000_0000
        bench.fill(line, LINE_BYTES)
        bench.push(Op(line, True, 0xF0, bytes([0x11] * ROW_BYTES)))
        bench.push(Op(line, True, 0xF0, bytes([0x22] * ROW_BYTES)))
        await bench.drain()
        bench.read_back([line])


@pyuvm.test()
class RandomEvictions(MissTest):
    """Random loads and stores crowding two sets per bank: victims, write-backs, refills of written-back lines."""

    seed_offset = 3

    async def body(self):
        bench = self.bench
        rng = bench.rng
        lines = cached_lines(rng, 160)
        for line in lines:
            bench.fill(line, LINE_BYTES)
        bench.push_walk(200)
        # way 5 blocked in every set, as a running reconfiguration would block it; the checker sees no victim there
        dut = bench.dut
        dut.block_way.value = 5
        dut.block_set.value = 0
        dut.block_set_mask.value = 0
        dut.block_valid.value = 1
        # DRAM bursts of up to 512 bytes alongside, reading their own range and writing another
        stream = 0x6_0000_0000
        bench.fill(stream, 16384)
        for index in range(24):
            bench.dma.push_read(stream + 512 * rng.randrange(32), rng.randint(1, 16))
            bench.dma.push_write(0x7_0000_0000 + 512 * index, rng.randint(1, 16))
        for _ in range(600):
            line = rng.choice(lines)
            if rng.random() < 0.5:
                bench.push(random_store(rng, line))
            else:
                bench.push(Op(line + ROW_BYTES * rng.randrange(2), False))
        await bench.drain()
        bench.dma.check_memory()
        bench.read_back(lines)


@pyuvm.test()
class BlockedWayAllocation(MissTest):
    """Misses to a set whose ways are dirty but for one that a reconfiguration blocks: while the write-back
    line is busy a miss finds no victim and retries, and every store still lands."""

    seed_offset = 10

    async def body(self):
        bench = self.bench
        rng = bench.rng
        bank, bank_set = 3, 1
        lines = [0x1_0000_0000 + (tag << TAG_LSB) + (bank_set * NUM_BANKS + bank) * LINE_BYTES
                 for tag in range(1, 21)]
        for line in lines:
            bench.fill(line, LINE_BYTES)
        # way 5 blocked in every set, so the first fifteen lines fill the other ways and stay dirty
        dut = bench.dut
        dut.block_way.value = 5
        dut.block_set.value = 0
        dut.block_set_mask.value = 0
        dut.block_valid.value = 1
        for line in lines[:15]:
            bench.push(random_store(rng, line))
        await bench.drain()
        for line in lines[15:]:
            bench.push(random_store(rng, line))
        await bench.drain()
        bench.read_back(lines)


@pyuvm.test()
class NonCacheable(MissTest):
    """Non-cacheable loads and stores go to memory one beat each, in order on each line."""

    seed_offset = 4

    async def body(self):
        bench = self.bench
        rng = bench.rng
        lines = [0x5_0000_0000 + LINE_BYTES * index for index in range(12)]
        for line in lines:
            bench.fill(line, LINE_BYTES)
        for _ in range(48):
            line = rng.choice(lines)
            if rng.random() < 0.5:
                op = random_store(rng, line)
            else:
                op = Op(line + ROW_BYTES * rng.randrange(2), False)
            op.uncached = True
            bench.push(op)
        await bench.drain()
        for line in lines:
            for row in range(2):
                op = Op(line + ROW_BYTES * row, False)
                op.uncached = True
                bench.push(op)


@pyuvm.test()
class Maintenance(MissTest):
    """Clean, invalidate and both, by address and by set and way; refused starts; memory checked after each."""

    seed_offset = 5

    async def body(self):
        bench = self.bench
        rng = bench.rng
        set_stride = NUM_BANKS * (1 << BANK_SET_W) * LINE_BYTES
        lines = [0x8_0000_0000 + LINE_BYTES * index for index in range(4)]
        # five lines of one set, for the set and way form
        crowd = [0x8_1000_0000 + 3 * LINE_BYTES + set_stride * index for index in range(5)]
        for line in lines + crowd:
            bench.fill(line, LINE_BYTES)
            for _ in range(3):
                bench.push(random_store(rng, line))
        await bench.drain()
        await bench.maintain(lines[0], clean=True, invalidate=False)
        bench.check_memory_line(lines[0], "clean")
        await bench.maintain(lines[1], clean=False, invalidate=True)
        bench.forget_line(lines[1])
        await bench.maintain(lines[2], clean=True, invalidate=True)
        bench.check_memory_line(lines[2], "clean and invalidate")
        # a clean line: cleaning writes nothing, invalidating drops nothing
        await bench.maintain(lines[0], clean=True, invalidate=False)
        await bench.maintain(lines[0], clean=False, invalidate=True)
        # a line not cached
        await bench.maintain(0x8_2000_0000, clean=True, invalidate=True)
        # every way of the crowded set
        bank_set_addr = crowd[0]
        for way in range(16):
            await bench.maintain(bank_set_addr, clean=True, invalidate=True, set_way=True, way=way)
        for line in crowd:
            bench.check_memory_line(line, "set and way")
        await bench.maintain(lines[3], clean=False, invalidate=False, refused=True)
        bench.read_back(lines + crowd)


@pyuvm.test()
class WalkWritesBack(MissTest):
    """Locking fifteen ways of a set that holds dirty lines: the walk's retries write them back, none is lost."""

    seed_offset = 6

    async def body(self):
        bench = self.bench
        rng = bench.rng
        set_stride = NUM_BANKS * (1 << BANK_SET_W) * LINE_BYTES
        crowd = [0x9_0000_0000 + 5 * LINE_BYTES + set_stride * index for index in range(12)]
        for line in crowd:
            bench.fill(line, LINE_BYTES)
            bench.push(random_store(rng, line))
        await bench.drain()
        bank, bank_set, _, _ = split(crowd[0])
        # refills of further lines of the set are in flight when the locks start, so some target ways being
        # locked; those ops are refused until the fill, then lock the filled line
        late = [0x9_0000_0000 + 5 * LINE_BYTES + set_stride * index for index in range(12, 18)]
        for line in late:
            bench.fill(line, LINE_BYTES)
            bench.push(Op(line, False))
        for way in range(1, 16):
            bench.push_lock(way, bank, bank_set, way)
        await bench.drain()
        # every line comes back through way 0, the only cache way left in the set
        bench.read_back(crowd + late)


@pyuvm.test()
class MemoryErrors(MissTest):
    """SLVERR on refills and non-cacheable beats: the waiting loads answer SLVERR, nothing is installed, logged."""

    seed_offset = 7

    async def body(self):
        bench = self.bench
        bad = 0xA_0000_0000
        good = 0xA_0001_0000
        bench.memory.set_bad([(bad, bad + 4 * LINE_BYTES)])
        bench.fill(good, LINE_BYTES)
        for index in range(4):
            for row in range(2):
                op = Op(bad + LINE_BYTES * index + ROW_BYTES * row, False)
                op.error = True
                bench.push(op)
        op = Op(bad, False, uncached=True)
        op.error = True
        bench.push(op)
        op = Op(bad + LINE_BYTES, True, 0xFF, bytes(ROW_BYTES), uncached=True)
        op.error = True
        bench.push(op)
        # a good line in between still refills
        bench.push(Op(good, False))
        await bench.drain()
        assert bench.error_reports == bench.memory_errors >= 6, (
            f"{bench.error_reports} error reports for {bench.memory_errors} failed transactions")
        # nothing was installed: the same loads fail again
        for index in range(4):
            op = Op(bad + LINE_BYTES * index, False)
            op.error = True
            bench.push(op)


@pyuvm.test()
class ReadAndWriteErrorMeet(MissTest):
    """A bank's failed refill ends in the cycle its victim's write-back fails: both are logged."""

    seed_offset = 8

    async def body(self):
        bench = self.bench
        base = 0xB_0000_0000 + 3 * NUM_BANKS * LINE_BYTES
        set_stride = LINE_BYTES << SET_W
        lines = [base + set_stride * index for index in range(17)]
        # every way of the set dirty, then all of it failing in memory
        for line in lines[:16]:
            bench.fill(line, LINE_BYTES)
            bench.push(random_store(bench.rng, line))
        await bench.drain()
        # stores are answered as they merge, so the last refills are still out
        await ClockCycles(bench.dut.clk_i, 4 * MEMORY_LATENCY)
        bench.memory.set_bad([(base, lines[-1] + LINE_BYTES)])

        # hold the read data and write responses until both are queued, then free them so that the
        # refill's last beat and the write-back's response meet
        read_channel = bench.memory.read_if.r_channel
        write_channel = bench.memory.write_if.b_channel
        for channel in (read_channel, write_channel):
            channel.clear_pause_generator()
            channel.pause = True
        op = Op(lines[-1], False)
        op.error = True
        bench.push(op)
        for _ in range(MEMORY_LATENCY * 4):
            await FallingEdge(bench.dut.clk_i)
            if read_channel.count() == 2 and write_channel.count() == 1:
                break
        else:
            raise AssertionError("refill data and write-back response not both queued")
        read_channel.pause = False
        await FallingEdge(bench.dut.clk_i)
        write_channel.pause = False
        await bench.drain()

        assert bench.error_meetings == 1, f"{bench.error_meetings} cycles with a read and a write error of one bank"
        assert bench.error_reports == bench.memory_errors == 2, (
            f"{bench.error_reports} error reports for {bench.memory_errors} failed transactions")



@pyuvm.test()
class DirtyRowWithBadWord(MissTest):
    """Cleans write back dirty lines that each hold one uncorrectable word: every other dirty byte reaches
    memory, memory keeps its older copy of the bad word, and each copy-out reports that word once."""

    seed_offset = 9

    async def body(self):
        bench = self.bench
        dut = bench.dut
        rng = bench.rng
        ram = RamInjector(SimpleNamespace(u_tile=dut), 1 << SET_W)
        reports = []

        async def watch():
            while True:
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                tags = int(dut.tag_err_valid.value)
                valid = int(dut.data_err_valid.value)
                uncorrected = int(dut.data_err_uncorrected.value)
                addrs = int(dut.data_err_addr.value)
                width = len(dut.data_err_addr) // NUM_BANKS
                for bank in range(NUM_BANKS):
                    if tags >> bank & 1:
                        reports.append(("tag", bank, 0))
                    if valid >> bank & 1:
                        kind = "uncorrected" if uncorrected >> bank & 1 else "corrected"
                        reports.append((kind, bank, addrs >> (width * bank) & ((1 << width) - 1)))

        cocotb.start_soon(watch())

        # lines of four banks, both rows written whole, so they are DIRTY with no read of their rows
        lines = [0xC_0000_0000 + LINE_BYTES * (index * 2 + 1) for index in range(4)]
        for line in lines:
            bench.fill(line, LINE_BYTES)
            for row in range(2):
                bench.push(Op(line + ROW_BYTES * row, True, FULL_STRB,
                              bytes(rng.randrange(256) for _ in range(ROW_BYTES))))
        await bench.drain()
        await ClockCycles(dut.clk_i, 4 * MEMORY_LATENCY)

        expected = []
        for index, line in enumerate(lines):
            bank, bank_set, tag, _ = split(line)
            found = [way for way in range(16)
                     if ram.read_entry(bank, bank_set, way) & ((1 << ram.tag_bits) - 1) == tag % (1 << ram.tag_bits)
                     and ram.read_entry(bank, bank_set, way) >> ram.tag_bits & 7 == ST_DIRTY]
            assert len(found) == 1, f"line {line:#x} DIRTY in {len(found)} ways"
            row, word = index % 2, (index * 3) % 4
            addr = line + ROW_BYTES * row
            ram.flip_word(addr, found[0], word, 2)
            bad = addr + WORD_BYTES * word
            old = bytes(bench.memory.write_if.read(bad, WORD_BYTES))
            expected.append(("uncorrected", bank, ram.ram_location(addr, found[0], word)))
            for offset in range(WORD_BYTES):
                bench.image[bad + offset] = old[offset]
        await ClockCycles(dut.clk_i, 1)
        reports.clear()

        for line in lines:
            await bench.maintain(line, clean=True, invalidate=False)
        await ClockCycles(dut.clk_i, 4 * MEMORY_LATENCY)
        for line in lines:
            bench.check_memory_line(line, "write back of a row with a bad word")
        assert sorted(reports) == sorted(expected), f"error reports {reports}, expected {expected}"


@pyuvm.test()
class StoresOverPoisonedRefill(MissTest):
    """Stores merge into a refill and a load waits in it, and the victim way's tag entry turns uncorrectable
    while the refill is out. A lock of the way follows at once. The load returns the merged bytes over memory
    data, memory holds every merged byte once the lock has passed, the line reads back, and the fill logs
    the bad entry at the line's address."""

    seed_offset = 11

    async def body(self):
        bench = self.bench
        dut = bench.dut
        bank, bank_set, way, rtag = 5, 9, 0, 21
        ram = RamInjector(SimpleNamespace(u_tile=dut), 1 << SET_W)
        line = 0xD_0000_0000 + (bank_set * NUM_BANKS + bank) * LINE_BYTES
        tag = line >> TAG_LSB
        reports = []

        async def watch():
            width = len(dut.tag_err_addr) // NUM_BANKS
            while True:
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if int(dut.tag_err_valid.value) >> bank & 1:
                    reports.append((int(dut.tag_err_uncorrected.value) >> bank & 1,
                                    int(dut.tag_err_addr.value) >> (width * bank) & ((1 << width) - 1)))

        cocotb.start_soon(watch())

        # both rows stored in part, then a load of row 1 behind the stores
        bench.fill(line, LINE_BYTES)
        stores = [Op(line + ROW_BYTES * row, True, strb, bytes(bench.rng.randrange(256) for _ in range(ROW_BYTES)))
                  for row, strb in ((0, 0xFF << 8), (1, 0x00FF00FF), (0, 0xF0 << 24), (1, 0xFF << 24))]
        load = Op(line + ROW_BYTES, False)
        for op in stores + [load]:
            bench.push(op)
        for _ in range(MEMORY_LATENCY):
            # ops are taken one at a time in order, so the load taken means every store was taken before it
            waiting = list(bench.outstanding.values())
            if not bench.queue and load in waiting and not any(op in waiting for op in stores):
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError("the stores did not merge before the refill returned")
        # taken by the crossbar is not yet decided in T2
        await ClockCycles(dut.clk_i, 20)
        entry = ram.read_entry(bank, bank_set, way)
        assert entry >> ram.tag_bits & 7 == ST_EVICTING and entry & ((1 << ram.tag_bits) - 1) == tag % (
            1 << ram.tag_bits), f"the miss did not take way {way}: entry {entry:#x}"

        # the entry turns bad while the load still waits, so before the fill
        ram.flip_entry(bank, bank_set, way, [1, 6])
        await ClockCycles(dut.clk_i, 1)
        assert ram.judge_entry(bank, bank_set, way) == "uncorrectable"
        assert load in bench.outstanding.values(), "the refill returned before the entry turned bad"
        bench.push_lock(rtag, bank, bank_set, way)
        await bench.drain()

        bench.check_memory_line(line, "stores merged into a refill over a bad tag entry")
        assert ram.read_entry(bank, bank_set, way) >> ram.tag_bits & 7 == ST_SCRATCHPAD, "the lock did not pass"
        uncorrected = [addr for bad, addr in reports if bad]
        assert line in uncorrected, (f"no ECC_UNCORRECTED report at line {line:#x}: "
                                     f"{[hex(addr) for addr in uncorrected]}")
        bench.read_back([line])

