"""Miss unit bench cases where core beats, maintenance and walk ops meet a miss or a write-back in flight."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from dv.common.ram_inject import RamInjector
from dv.unit.miss.tb_miss import (
    FULL_STRB,
    LINE_BYTES,
    MEMORY_LATENCY,
    NUM_BANKS,
    OKAY,
    ROW_BYTES,
    TAG_LSB,
    BANK_SET_W,
    Bench,
    MissTest,
    Op,
    random_store,
    split,
)

SET_W = BANK_SET_W + 3
SETS = 1 << SET_W
WALK_RETRY_DELAY = 16  # the reconfiguration walk's delay before a refused line op goes again
WRITE_DELAY = 150  # per beat, so a line's write answers 300 cycles after its data


class Hierarchy:
    """The bench top standing in for a tile body, so the RAM injector finds the banks under it."""

    def __init__(self, dut):
        self.u_tile = dut


def line_of(bank, bank_set, tag):
    return (tag << TAG_LSB) | ((bank_set * NUM_BANKS + bank) * LINE_BYTES)


class MeetBench(Bench):
    """The miss bench with handshake logs, answer times, walk answers kept and the walk's retry delay."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.ar_log = []  # (cycle, address)
        self.aw_log = []
        self.answer_cycle = {}
        self.walk_answers = []  # (op, resp, cycle)
        self.walk_delayed = []  # (due cycle, op)

    async def start(self, busy=0.0):
        await super().start(busy)
        cocotb.start_soon(self._watch_addresses())

    async def _watch_addresses(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.ar_log.append((self.cycle, int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_log.append((self.cycle, int(dut.m_axi_awaddr.value)))

    def _complete(self, rtag, error, data, source):
        op = self.outstanding.get(rtag)
        if op is not None:
            self.answer_cycle[id(op)] = self.cycle
        super()._complete(rtag, error, data, source)

    def _walk_cycle(self):
        dut = self.dut
        while self.walk_delayed and self.walk_delayed[0][0] <= self.cycle:
            self.walk_queue.append(self.walk_delayed.pop(0)[1])
        if int(dut.walk_rsp_valid.value):
            rtag = int(dut.walk_rsp_rtag.value)
            op = self.walk_waiting.pop(rtag, None)
            if op is None:
                self._fail(f"walk answer with rtag {rtag:#x} and no walk op outstanding")
            else:
                resp = int(dut.walk_rsp_resp.value)
                self.walk_answers.append((op, resp, self.cycle))
                if resp != OKAY:
                    self.walk_delayed.append((self.cycle + WALK_RETRY_DELAY, op))
        if int(dut.walk_valid.value) and int(dut.walk_ready.value):
            op = self.walk_queue.pop(0)
            self.walk_waiting[op[0]] = op

    async def drain(self, limit=150000):
        # a refused walk op waits out its retry delay outside the walk queue
        for _ in range(limit):
            await super().drain(limit)
            if not self.walk_delayed:
                return
            await self.until(self.walk_delayed[-1][0] + 1)
        raise AssertionError("walk retries still pending")

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk_i)

    async def wait_answer(self, op, limit=5000):
        for _ in range(limit):
            if id(op) in self.answer_cycle:
                return self.answer_cycle[id(op)]
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{'store' if op.write else 'load'} {op.addr:#x} not answered after {limit} cycles")

    async def walk_done(self, rtag, limit=5000):
        """Cycle of the OKAY answer of the walk op with this rtag."""
        for _ in range(limit):
            for op, resp, cycle in self.walk_answers:
                if op[0] == rtag and resp == OKAY:
                    return cycle
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"walk op {rtag} not answered OKAY after {limit} cycles")

    async def address_seen(self, log, line, after, limit=5000):
        for _ in range(limit):
            for cycle, addr in log:
                if cycle >= after and addr == line:
                    return cycle
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"no address handshake for line {line:#x} after cycle {after}")

    async def first_address(self, log, after, limit=5000):
        for _ in range(limit):
            for cycle, addr in log:
                if cycle >= after:
                    return addr
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"no address handshake after cycle {after}")

    def slow_writes(self, cycles):
        """Memory takes every write beat only after a delay, and answers B after the last one."""
        port = self.memory.write_if
        original = port._write
        clock = self.dut.clk_i

        async def delayed(address, data):
            await ClockCycles(clock, cycles)
            await original(address, data)

        port._write = delayed

    def block(self, way, set_index, mask):
        dut = self.dut
        dut.block_way.value = way
        dut.block_set.value = set_index
        dut.block_set_mask.value = mask
        dut.block_valid.value = 1

    def unblock(self):
        self.dut.block_valid.value = 0

    async def fill_set(self, bank, bank_set, tags, store):
        """One line per tag in one set, loaded CLEAN or written whole and DIRTY; with the set empty, tag i
        lands in way i. Returns once every fill is in."""
        lines = [line_of(bank, bank_set, tag) for tag in tags]
        for line in lines:
            self.fill(line, LINE_BYTES)
            if store:
                for row in range(2):
                    data = bytes(self.rng.randrange(256) for _ in range(ROW_BYTES))
                    self.push(Op(line + ROW_BYTES * row, True, FULL_STRB, data))
            else:
                self.push(Op(line, False))
        await self.drain()
        await ClockCycles(self.dut.clk_i, 2 * MEMORY_LATENCY)
        return lines


class MeetTest(MissTest):
    bench_class = MeetBench

    async def sweep(self, lines, burst, offsets, first=None):
        """For each line: a first miss, then a burst of ops pushed from offset cycles around its refill's end."""
        bench = self.bench
        for line, offset in zip(lines, offsets):
            bench.fill(line, LINE_BYTES)
            start = bench.cycle
            bench.push(first(line) if first else random_store(bench.rng, line))
            ar_cycle = await bench.address_seen(bench.ar_log, line, start)
            await bench.until(ar_cycle + MEMORY_LATENCY + offset)
            for op in burst(line):
                bench.push(op)
            await bench.drain()


@pyuvm.test()
class MergeAroundClose(MeetTest):
    """Stores and loads reach T2 in every cycle around the last refill beat; then every line is evicted
    and reloaded. Every OKAY store must reach memory, every load returns the bytes stored before it."""

    async def body(self):
        bench = self.bench
        rng = bench.rng
        offsets = list(range(-14, 8))
        # two sets, so later misses take CLEAN and DIRTY victims as well as empty ways
        lines = [line_of(bank, 1, 40 + index) for index in range(2 * len(offsets)) for bank in (0, 5)]
        lines = lines[: 3 * len(offsets)]
        stores = lambda line: [random_store(rng, line) for _ in range(20)]
        loads = lambda line: [Op(line + ROW_BYTES * rng.randrange(2), False) for _ in range(14)]

        def mixed(line):
            ops = []
            for _ in range(8):
                ops.append(random_store(rng, line))
                ops.append(Op(line + ROW_BYTES * rng.randrange(2), False))
            return ops

        count = len(offsets)
        await self.sweep(lines[:count], stores, offsets)
        await self.sweep(lines[count : 2 * count], loads, offsets)
        await self.sweep(lines[2 * count :], mixed, offsets)
        for line in lines:
            await bench.maintain(line, clean=True, invalidate=True)
            bench.check_memory_line(line, "evicted after merges around the close")
        bench.read_back(lines)


@pyuvm.test()
class LoadAroundFill(MeetTest):
    """A set full of CLEAN lines; each new line's refill takes a CLEAN victim that keeps its old tag, and
    loads of the new line's row 1 are replayed in every cycle around its two fill ops."""

    seed_offset = 1

    async def body(self):
        bench = self.bench
        rng = bench.rng
        bank, bank_set = 3, 2
        old = await bench.fill_set(bank, bank_set, range(1, 17), store=False)
        offsets = list(range(-12, 12))
        lines = [line_of(bank, bank_set, 60 + index) for index in range(len(offsets))]
        burst = lambda line: [Op(line + ROW_BYTES, False) for _ in range(14)]
        await self.sweep(lines, burst, offsets, first=lambda line: Op(line, False))
        # the victims' row 1, and a random mix over the set afterwards
        bench.read_back(old + lines)
        await bench.drain()
        for _ in range(200):
            line = rng.choice(old + lines)
            bench.push(Op(line + ROW_BYTES * rng.randrange(2), False))


@pyuvm.test()
class MaintenanceMeetsMiss(MeetTest):
    """Clean or invalidate by address while the line is in an MSHR or in the write-back line, against a
    memory whose writes answer 300 cycles after their data: DONE means memory holds the data."""

    seed_offset = 2

    async def body(self):
        bench = self.bench
        bench.slow_writes(WRITE_DELAY)

        # (a) a store merged into an MSHR whose victim is CLEAN, then a clean of its line
        bank, bank_set = 2, 5
        await bench.fill_set(bank, bank_set, range(1, 17), store=False)
        line_a = line_of(bank, bank_set, 80)
        bench.fill(line_a, LINE_BYTES)
        store = Op(line_a, True, 0xFF, bytes([1] * ROW_BYTES))
        bench.push(store)
        await bench.wait_answer(store)
        await bench.maintain(line_a, clean=True, invalidate=False)
        bench.check_memory_line(line_a, "(a) clean after a store merged into an MSHR")
        bench.dma.push_read(line_a, 2)
        await bench.drain()

        # (b) a DIRTY line evicted and its refill done, its write response still out, then a clean of it
        bank, bank_set = 4, 6
        await bench.fill_set(bank, bank_set, range(1, 17), store=True)
        line_m = line_of(bank, bank_set, 90)
        bench.fill(line_m, LINE_BYTES)
        start = bench.cycle
        load = Op(line_m, False)
        bench.push(load)
        await bench.wait_answer(load)
        line_b = await bench.first_address(bench.aw_log, start)
        assert split(line_b)[:2] == (bank, bank_set), f"write-back of {line_b:#x} is not from the set"
        await bench.maintain(line_b, clean=True, invalidate=False)
        bench.check_memory_line(line_b, "(b) clean while the write-back waits for its response")
        bench.dma.push_read(line_b, 2)
        await bench.drain()

        # (c) an invalidate while a load's refill is out, its victim CLEAN, then a DRAM write of the line and
        # a load
        bank, bank_set = 6, 2
        await bench.fill_set(bank, bank_set, range(1, 17), store=False)
        line_c = line_of(bank, bank_set, 70)
        bench.fill(line_c, LINE_BYTES)
        start = bench.cycle
        bench.push(Op(line_c + ROW_BYTES, False))
        await bench.address_seen(bench.ar_log, line_c, start)
        await bench.maintain(line_c, clean=False, invalidate=True)
        bench.dma.push_write(line_c, 2)
        await bench.drain()
        bench.dma.check_memory()
        bench.forget_line(line_c)
        bench.read_back([line_c])


@pyuvm.test()
class LockWhileStoring(MeetTest):
    """A lock of a way whose line is DIRTY, while the core stores to that line every 8 cycles and the
    walk retries 16 cycles after each refusal: the lock ends while the stores still run."""

    seed_offset = 3

    async def body(self):
        bench = self.bench
        rng = bench.rng
        bank, bank_set, way = 1, 3, 9
        lines = await bench.fill_set(bank, bank_set, range(1, 17), store=True)
        target = lines[way]
        bench.block(way, bank_set * NUM_BANKS + bank, (1 << SET_W) - 1)
        start = bench.cycle
        bench.push_lock(1, bank, bank_set, way)
        for _ in range(200):
            bench.push(random_store(rng, target))
            await ClockCycles(bench.dut.clk_i, 8)
        stream_end = bench.cycle
        locked = [cycle for op, resp, cycle in bench.walk_answers if op[4] and resp == OKAY]
        assert locked, f"lock still refused after {stream_end - start} cycles of stores every 8 cycles"
        assert locked[0] - start < 400, f"lock took {locked[0] - start} cycles"
        await bench.drain()
        bench.unblock()
        bench.read_back(lines)


@pyuvm.test()
class UnlockAfterAbort(MeetTest):
    """A lock of one way aborted halfway over sets full of DIRTY lines, then an unlock of the way in every
    set: lines already locked were written back, the others stay DIRTY cache lines, and nothing is lost."""

    seed_offset = 4

    async def body(self):
        bench = self.bench
        bank, way, sets = 5, 7, 4
        lines = []
        for bank_set in range(sets):
            lines += await bench.fill_set(bank, bank_set, range(1, 17), store=True)
        # the region's sets are bank sets 0 to 3 of the bank
        mask = ((1 << SET_W) - 1) & ~((sets - 1) << 3)
        bench.block(way, bank, mask)
        for bank_set in range(sets // 2):
            bench.push_lock(bank_set, bank, bank_set, way)
        await bench.drain()
        # the abort lifts the block, and the unlock walk meets locked and DIRTY lines alike
        bench.unblock()
        bench.walk_answers.clear()
        for bank_set in range(sets):
            bench.walk_queue.append((16 + bank_set, bank, bank_set, way, False))
        await bench.drain()
        refused = [op for op, resp, _ in bench.walk_answers if not op[4] and resp != OKAY]
        assert not refused, f"unlock ops refused: {refused}"
        bench.read_back(lines)
        await bench.drain()
        for line in lines:
            await bench.maintain(line, clean=True, invalidate=True)
            bench.check_memory_line(line, "after the aborted lock and the unlock")


@pyuvm.test()
class RetryHoldsBank(MeetTest):
    """Bank 0's two MSHRs busy, a third miss of bank 0 retried, then a hit of bank 0 and hits of other
    banks: the hit of bank 0 answers only after the retried miss has taken its MSHR, the others at once."""

    seed_offset = 5

    async def body(self):
        bench = self.bench
        hit_zero = line_of(0, 3, 5)
        others = [line_of(bank, 3, 5) for bank in (1, 2)]
        for line in [hit_zero] + others:
            bench.fill(line, LINE_BYTES)
            bench.push(Op(line, False))
        await bench.drain()
        misses = [line_of(0, 4 + index, 20) for index in range(3)]
        for line in misses:
            bench.fill(line, LINE_BYTES)
        start = bench.cycle
        ops = [Op(line, False) for line in misses]
        hit = Op(hit_zero + ROW_BYTES, False)
        other_ops = [Op(line + ROW_BYTES, False) for line in others]
        for op in ops + [hit] + other_ops:
            bench.push(op)
        await bench.drain()
        third_ar = await bench.address_seen(bench.ar_log, misses[2], start)
        first_ar = await bench.address_seen(bench.ar_log, misses[0], start)
        assert third_ar - first_ar >= MEMORY_LATENCY, "the third miss took an MSHR before one was free"
        hit_cycle = bench.answer_cycle[id(hit)]
        assert hit_cycle > third_ar - 8 and hit_cycle - start > MEMORY_LATENCY, (f"hit of bank 0 answered at {hit_cycle - start}, before the retried "
                                          f"miss took its MSHR at {third_ar - start}")
        for op in other_ops:
            done = bench.answer_cycle[id(op)]
            assert done - start < MEMORY_LATENCY, f"hit of bank {split(op.addr)[0]} waited {done - start} cycles"


@pyuvm.test()
class PoisonedWriteBack(MeetTest):
    """A DIRTY line with an uncorrectable word in row 0 is cleaned and invalidated: the word is written with
    no strobe, so memory keeps its older copy, every other byte reaches memory, and a reload returns exactly
    that."""

    seed_offset = 6

    async def body(self):
        bench = self.bench
        rng = bench.rng
        line = line_of(7, 4, 33)
        bench.fill(line, LINE_BYTES)
        older = bench.memory_line(line)
        for row in range(2):
            bench.push(Op(line + ROW_BYTES * row, True, FULL_STRB, bytes(rng.randrange(256) for _ in range(ROW_BYTES))))
        await bench.drain()
        # the stores answered at their merge; the fill into way 0, the set's first empty way, comes later
        await ClockCycles(bench.dut.clk_i, 2 * MEMORY_LATENCY)
        RamInjector(Hierarchy(bench.dut), SETS).flip_word(line, 0, 1, 2)
        await ClockCycles(bench.dut.clk_i, 2)
        await bench.maintain(line, clean=True, invalidate=True)
        bad = slice(8, 16)
        for offset in range(bad.start, bad.stop):
            bench.image[line + offset] = older[offset]
        memory = bench.memory_line(line)
        if memory[bad] != older[bad]:
            bench._fail(f"the bad word reached memory: {memory[bad].hex()}, older {older[bad].hex()}")
        if memory != bench.image_line(line):
            bench._fail(f"the good bytes did not reach memory: {memory.hex()}, expected "
                        f"{bench.image_line(line).hex()}")
        bench.read_back([line])


@pyuvm.test()
class PoisonedWayUnderRefill(MeetTest):
    """A load misses into way 0 of an empty set, and way 0's tag entry turns uncorrectable while the refill
    is out. An unlock of way 0 is refused until the MSHR has let the way go, and then finds the line that the
    fill wrote under a good entry. A second line of the set missing after that takes a way of its own, and
    both lines read back."""

    seed_offset = 7

    async def body(self):
        bench = self.bench
        bank, bank_set, way, rtag = 3, 6, 0, 20
        first = line_of(bank, bank_set, 21)
        second = line_of(bank, bank_set, 22)
        for line in (first, second):
            bench.fill(line, LINE_BYTES)
        start = bench.cycle
        load = Op(first, False)
        bench.push(load)
        await bench.address_seen(bench.ar_log, first, start)
        RamInjector(Hierarchy(bench.dut), SETS).flip_entry(bank, bank_set, way, [1, 6])
        await ClockCycles(bench.dut.clk_i, 2)
        bench.walk_queue.append((rtag, bank, bank_set, way, False))
        done = await bench.walk_done(rtag)
        # the second line misses at once, as a core beat would after the walk has passed
        bench.push(random_store(bench.rng, second))
        bench.push(Op(second, False))
        bench.push(Op(first + ROW_BYTES, False))
        await bench.drain()
        refused = [cycle for op, resp, cycle in bench.walk_answers if op[0] == rtag and resp != OKAY]
        assert refused, "the unlock rewrote the entry of a way under refill at once"
        loaded = bench.answer_cycle[id(load)]
        assert done > loaded, (f"the unlock rewrote the entry at cycle {done - start}, before the refill "
                               f"answered at {loaded - start}")
        bench.read_back([first, second])
