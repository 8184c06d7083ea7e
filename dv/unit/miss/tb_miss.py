"""Miss unit with the crossbar and the bank pipelines, against a flat memory image and a slow AXI memory."""

import os
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite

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
OKAY = 0
WATCHDOG = 150000


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


class SlowRamRead(AxiRamRead):
    """Read side answering each burst after a fixed latency."""

    async def _read(self, address, length):
        await ClockCycles(self.clock, MEMORY_LATENCY)
        return await super()._read(address, length)


class MemoryModel:
    """Write side and slow read side over one memory; a plain AxiRam would answer reads twice."""

    def __init__(self, bus, clock, size):
        self.write_if = AxiRamWrite(bus.write, clock, None, size=size)
        self.read_if = SlowRamRead(bus.read, clock, None, size=size, mem=self.write_if.mem)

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
        self.walk_waiting = set()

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
        dut.answer_ready.value = 1
        dut.block_valid.value = 0
        dut.block_way.value = 0
        dut.block_set.value = 0
        dut.block_set_mask.value = 0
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
                                    self.rng.randrange(16)))

    def _walk_cycle(self):
        dut = self.dut
        if int(dut.walk_rsp_valid.value):
            rtag = int(dut.walk_rsp_rtag.value)
            if rtag not in self.walk_waiting:
                self._fail(f"walk answer with rtag {rtag:#x} and no walk op outstanding")
            self.walk_waiting.discard(rtag)
        if int(dut.walk_valid.value) and int(dut.walk_ready.value):
            self.walk_waiting.add(self.walk_queue.pop(0)[0])

    def _drive_walk(self):
        dut = self.dut
        if self.walk_queue and self.walk_queue[0][0] not in self.walk_waiting:
            rtag, bank, bank_set, way = self.walk_queue[0]
            dut.walk_valid.value = 1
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
            dut.answer_ready.value = int(self.rng.random() > 0.2)
            await ReadOnly()
            self._walk_cycle()
            if current is not None and int(dut.core_ready.value):
                self._accept(current)
                current = None
            self._sample_returns()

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
        if error:
            self._fail(f"{source} answer error for {'store' if op.write else 'load'} {op.addr:#x}")
        if not op.write:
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
            if not self.queue and not self.outstanding and not self.walk_queue and not self.walk_waiting:
                await ClockCycles(self.dut.clk_i, 4)
                return
            await RisingEdge(self.dut.clk_i)
        if self.walk_queue or self.walk_waiting:
            raise AssertionError(f"walk ops: {len(self.walk_queue)} queued, {len(self.walk_waiting)} unanswered")
        waiting = ", ".join(f"{'store' if op.write else 'load'} {op.addr:#x} rtag {rtag:#x}"
                            for rtag, op in self.outstanding.items())
        raise AssertionError(f"{len(self.queue)} ops queued and {len(self.outstanding)} outstanding after "
                             f"{limit} cycles: {waiting}")

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def read_back(self, lines):
        for line in lines:
            for row in range(2):
                self.push(Op(line + ROW_BYTES * row, False))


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

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        seed = int(os.environ.get("SCN_SEED", "1")) + self.seed_offset
        self.bench = Bench(dut, seed)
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
        for _ in range(600):
            line = rng.choice(lines)
            if rng.random() < 0.5:
                bench.push(random_store(rng, line))
            else:
                bench.push(Op(line + ROW_BYTES * rng.randrange(2), False))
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
        for _ in range(120):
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
