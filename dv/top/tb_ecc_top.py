"""Top-level ECC tests of the cache build: bit flips planted in the RAM models, met by traffic and the scrubber."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from dv.common.ram_inject import RamInjector
from dv.model import registers as reg
from dv.model.params import (
    ERR_ECC_CORRECTED,
    ERR_ECC_UNCORRECTED,
    ERR_POISON,
    OKAY,
    REQ_NI_OUT,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
)
from dv.model.tile import region_for

from .env import CLOCK_NS, SETS, window
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2, CoreTest

SCRUB_SOURCE = 0x1FFF
ROUNDS = 8  # of the counter test
MASK64 = (1 << 64) - 1


class EccTest(CoreTest):
    """Scratchpad with remote permissions, RAM access and the scrub registers."""

    async def setup(self, way=3):
        env = self.env
        await env.reset()
        self.ram = RamInjector(env.dut, SETS)
        self.way = way
        self.region = region_for(window() + way * WAY_BYTES, WAY_LOG2, way, DOMAIN, remote_read=1, remote_write=1)
        await env.make_scratchpad(0, self.region)
        env.require_locked(self.region)
        self.base = self.region.base

    # SCRUBBER
    async def scrub(self, enable=True, interval=0):
        await self.env.regs.write(reg.SCRUB_CONTROL, int(enable) | interval << reg.SCRUB_INTERVAL_LSB)

    async def passes(self):
        return (await self.env.regs.read(reg.SCRUB_PROGRESS, check=False)) >> 16

    async def wait_passes(self, count, limit=60):
        """Until count more passes have ended; each poll is an APB read of a few cycles."""
        start = await self.passes()
        for _ in range(limit):
            await ClockCycles(self.env.dut.clk_i, 200)
            if await self.passes() >= start + count:
                return
        raise AssertionError(f"scrub passes stuck at {await self.passes()}")

    async def scrub_counts(self):
        regs = self.env.regs
        return (await regs.read(reg.SCRUB_CORRECTED, check=False),
                await regs.read(reg.SCRUB_UNCORRECTED, check=False))

    async def clear_counts(self):
        regs = self.env.regs
        await regs.write(reg.SCRUB_CORRECTED, 0)
        await regs.write(reg.SCRUB_UNCORRECTED, 0)
        await regs.write(reg.ERR_STATUS, 0xFFF)
        for cls in (ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_POISON):
            await regs.write(reg.err_count(cls), 0)

    async def log_of(self, cls):
        """(count, first address, first source) of one class, read without the model."""
        regs = self.env.regs
        count = await regs.read(reg.err_count(cls), check=False)
        low = await regs.read(reg.err_addr_lo(cls), check=False)
        high = await regs.read(reg.err_addr_hi(cls), check=False)
        source = await regs.read(reg.err_source(cls), check=False)
        return count, high << 32 | low, source

    # RAM
    async def planted(self):
        """Backdoor writes land at the end of the time step."""
        await ClockCycles(self.env.dut.clk_i, 1)

    def word_of(self, addr):
        """64-bit word at addr, read from the RAM model."""
        code = self.ram.read_row(addr, self.way)
        return code >> (64 * ((addr % 32) // 8)) & MASK64

    async def counter(self, line, value):
        """A COUNTER line with its value set through the set word."""
        await self.store_word(line | ALIAS, ST_COUNTER)
        await self.store_word(line + 8, value & MASK64)


@pyuvm.test()
class EccDataRows(EccTest):
    """Single flips in data rows under core traffic are rewritten by the scrubber and logged once each; a
    double flip answers SLVERR, is logged once a pass by the scrubber and stays uncorrectable."""

    async def body(self):
        env = self.env
        await self.setup()
        rng = random.Random(env.seed)
        lines = [self.base + 64 * index for index in rng.sample(range(SETS), 24)]
        for line in lines:
            await self.write(line, bytes(rng.getrandbits(8) for _ in range(64)))
        await env.settle()

        # Single flips in six rows; the traffic below touches only the other lines
        targets = [lines[index] + 32 * (index & 1) for index in range(6)]
        clean = {addr: self.ram.read_row(addr, self.way) for addr in targets}
        for index, addr in enumerate(targets):
            self.ram.flip_row(addr, self.way, [rng.randrange(288)])
        await self.planted()
        await self.clear_counts()
        await self.scrub(interval=0)
        traffic = lines[6:]
        env.backpressure()
        for round_index in range(40):
            line = rng.choice(traffic)
            if rng.random() < 0.5:
                self.issue_write(line + 8 * rng.randrange(8), rng.getrandbits(64).to_bytes(8, "little"),
                                 ident=rng.randrange(8), size=3)
            else:
                self.issue_read(line, 64, ident=rng.randrange(8))
            await ClockCycles(env.dut.clk_i, rng.randrange(1, 8))
        await self.wait_passes(2)
        await env.settle()
        env.no_backpressure()
        for addr in targets:
            assert self.ram.read_row(addr, self.way) == clean[addr], f"row {addr:#x} not rewritten"
        corrected, uncorrected = await self.scrub_counts()
        assert (corrected, uncorrected) == (len(targets), 0), f"scrub counts {corrected}, {uncorrected}"
        count, first, source = await self.log_of(ERR_ECC_CORRECTED)
        assert count == len(targets), f"ECC_CORRECTED count {count}"
        locations = {self.ram.ram_location(addr, self.way, word) for addr in targets for word in range(4)}
        assert first in locations and source == SCRUB_SOURCE, f"first corrected {first:#x} source {source:#x}"
        # reads of the rewritten rows find nothing more
        for addr in targets:
            await self.read(addr, 32)
        assert (await self.log_of(ERR_ECC_CORRECTED))[0] == len(targets)

        # A double flip in word 2: reads and a partial store answer SLVERR, the scrubber reports it each pass
        addr = lines[0] + 32
        self.ram.flip_word(addr, self.way, 2, 2)
        env.model.inject_data(addr, self.way, 2)
        await self.planted()
        await self.scrub(enable=False)
        await self.clear_counts()
        answer = await self.read(addr, 32)
        assert answer.resp == SLVERR
        await self.write(addr + 1, bytes(3))
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count == 2 and first == self.ram.ram_location(addr, self.way, 2)
        # The pass cut when the scrubber stopped ends first, then one more is seen whole
        await self.scrub(interval=0)
        await self.wait_passes(1)
        await self.clear_counts()
        await self.wait_passes(2)
        await self.scrub(enable=False)
        corrected, uncorrected = await self.scrub_counts()
        assert corrected == 0 and 1 <= uncorrected <= 3, f"scrub counts {corrected}, {uncorrected}"
        assert self.ram.judge_row(self.ram.read_row(addr, self.way))[2] == "uncorrectable"
        # a full-row store makes it good again
        await self.write(addr, bytes(range(32)))
        await self.read(addr, 32)
        await env.settle()


@pyuvm.test()
class EccTagEntries(EccTest):
    """Single flips in the tag entries of scratchpad, command and counter lines and in the data rows of the
    command and counter lines are rewritten by the scrubber with state, metadata, arguments and value kept; a
    double flip in a counter row fails its reads, and one in a tag entry makes the line's accesses fail and
    stays."""

    async def body(self):
        env = self.env
        await self.setup(way=5)
        plain = self.base + 0x0C0
        command = self.base + 0x140
        counter = self.base + 0x280
        await self.write(plain, bytes(range(64)))
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(command + 8, 0x1234)
        await self.store_word(command + 24, 0x5678)
        await self.counter(counter, 5)
        await env.settle()
        entries = [self.ram.line_place(line)[:2] for line in (plain, command, counter)]
        clean = [self.ram.read_entry(bank, bank_set, 5) for bank, bank_set in entries]
        for (bank, bank_set), bit in zip(entries, (1, 0, 3)):
            self.ram.flip_entry(bank, bank_set, 5, [bit])
        rows = [command + 8, counter]  # an argument word and the counter value
        clean_rows = [self.ram.read_row(addr, 5) for addr in rows]
        self.ram.flip_row(command, 5, [64 + 7])
        self.ram.flip_row(counter, 5, [256 + 2])
        await self.planted()
        await self.clear_counts()
        await self.scrub(interval=0)
        await self.wait_passes(1)
        await self.scrub(enable=False)
        assert [self.ram.read_entry(bank, bank_set, 5) for bank, bank_set in entries] == clean
        assert [self.ram.read_row(addr, 5) for addr in rows] == clean_rows
        corrected, uncorrected = await self.scrub_counts()
        assert (corrected, uncorrected) == (5, 0), f"scrub counts {corrected}, {uncorrected}"
        count, first, source = await self.log_of(ERR_ECC_CORRECTED)
        assert count == 5 and source == SCRUB_SOURCE
        locations = {self.ram.entry_location(bank, bank_set, 5) for bank, bank_set in entries}
        locations |= {self.ram.ram_location(command, 5, 1), self.ram.ram_location(counter, 5, 0)}
        assert first in locations, f"first corrected error at {first:#x}"
        # state and metadata as the model has them
        for line in (plain, command, counter):
            await self.read(line | ALIAS, 8, size=3)
        await self.read(plain, 64)
        await self.read(command, 32)
        await self.read(counter, 32)
        await self.store_word(counter, MASK64 - 4)  # 5 - 5 crosses zero

        # Double flip in the counter's address row: its reads fail, the scrubber leaves it
        self.ram.flip_word(counter + 32, 5, 3, 2)
        env.model.inject_data(counter + 32, 5, 3)
        await self.planted()
        answer = await self.read(counter + 32, 32)
        assert answer.resp == SLVERR
        assert self.ram.judge_row(self.ram.read_row(counter + 32, 5))[3] == "uncorrectable"
        await self.write(counter + 32, bytes(range(32)))
        await self.read(counter + 32, 32)

        # Double flip in the plain line's entry: its accesses fail, the scrubber reports it and leaves it
        bank, bank_set = entries[0]
        self.ram.flip_entry(bank, bank_set, 5, [2, 9])
        env.model.inject_tag(plain, 5)
        await self.planted()
        await self.clear_counts()
        answer = await self.read(plain, 32)
        assert answer.resp == SLVERR
        await self.write(plain | ALIAS, ST_COUNTER.to_bytes(8, "little"), size=3)
        await self.scrub(interval=0)
        await self.wait_passes(2)
        await self.scrub(enable=False)
        _, uncorrected = await self.scrub_counts()
        assert 1 <= uncorrected <= 3, f"scrub found the poisoned entry {uncorrected} times in two passes"
        assert self.ram.judge_entry(bank, bank_set, 5) == "uncorrectable"
        # the read, the refused alias store and each scrub visit
        count, _, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count == 2 + uncorrected, f"ECC_UNCORRECTED count {count}"
        await env.settle()


class RdmaTest(EccTest):
    """A local copy through the own-tile loopback, acknowledged to a counter line of the same tile."""

    async def command(self, line, size, source, dest, ack):
        await self.store_word(line | ALIAS, ST_COMMAND)
        for word, value in ((0, size), (1, source), (2, dest), (3, ack)):
            await self.store_word(line + 8 * word, value)

    def counter_value(self, line):
        return self.word_of(line)

    def counter_meta(self, line):
        bank, bank_set, _ = self.ram.line_place(line)
        entry = self.ram.read_entry(bank, bank_set, self.way)
        payload_w = 3 + self.ram.tag_bits
        payload = entry & ((1 << payload_w) - 1)
        return payload >> self.ram.tag_bits, payload & ((1 << self.ram.tag_bits) - 1)

    async def wait_value(self, line, value, limit=4000):
        for _ in range(limit // 10):
            if self.counter_value(line) == value & MASK64:
                return True
            await ClockCycles(self.env.dut.clk_i, 10)
        return False


@pyuvm.test()
class EccRdmaSource(RdmaTest):
    """An uncorrectable word in an RDMA source row: the flit leaves poisoned, the acknowledgment is a failure,
    the counter does not reach zero and its sticky error is set."""

    async def body(self):
        env = self.env
        await self.setup(way=6)
        source = self.base + 0x400
        dest = self.base + 0x800
        counter = self.base + 0x1C0
        command = self.base + 0x100
        size = 128
        await self.write(source, bytes(range(64)))
        await self.write(source + 64, bytes(range(64, 128)))
        await self.counter(counter, -size)
        await env.settle()
        self.ram.flip_word(source + 64, self.way, 1, 2)
        env.model.inject_data(source + 64, self.way, 1)
        await self.planted()
        await self.clear_counts()
        await self.command(command, size, source, dest, counter)
        await ClockCycles(env.dut.clk_i, 2000)
        assert self.counter_value(counter) == -size & MASK64, "counter moved on a poisoned transfer"
        state, meta = self.counter_meta(counter)
        assert state == ST_COUNTER and meta >> 6 & 1, f"sticky error not set, meta {meta:#x}"
        count, first, source_field = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count >= 1 and first == self.ram.ram_location(source + 64, self.way, 1)
        assert source_field >> 11 == REQ_NI_OUT, f"uncorrectable word reported by {source_field:#x}"
        assert (await self.log_of(ERR_POISON))[0] == 1, "poisoned packet not logged"
        # The model takes the failure acknowledgment now that it has landed
        env.model.ack_add(counter, self.way, 0, failure=True)
        await self.read(counter | ALIAS, 8, size=3)
        await self.read(counter, 8, size=3)
        await env.settle()


@pyuvm.test()
class EccCounterUnderScrub(RdmaTest):
    """A correctable flip in a counter line's tag entry while an acknowledgment and a core store reach the
    counter within a few cycles of each other and the scrubber runs: value, slot and state kept, and
    exactly one fire per crossing."""

    @staticmethod
    def now():
        return int(get_sim_time(unit="ns")) // CLOCK_NS

    async def landings(self, line, count, limit=4000):
        """(cycle, value) of the next count changes of the counter value."""
        clock = self.env.dut.clk_i
        seen = []
        last = self.counter_value(line)
        for _ in range(limit):
            await RisingEdge(clock)
            value = self.counter_value(line)
            if value != last:
                seen.append((self.now(), value))
                last = value
                if len(seen) == count:
                    return seen
        raise AssertionError(f"counter changed {len(seen)} times, expected {count}")

    async def body(self):
        env = self.env
        await self.setup(way=7)
        counter = self.base + 0x240
        tally = self.base + 0x2C0  # counts the fires of `counter` through its notification
        command = self.base + 0x100
        source = self.base + 0x400
        dest = self.base + 0x800
        size = 64
        rng = random.Random(env.seed)
        await self.write(source, bytes(range(64)))
        await self.counter(tally, 0)
        await self.store_word(counter + 16, 1)  # notification word
        await self.store_word(counter + 32, tally)  # first notification address

        # Round 0 measures how long the acknowledgment and a store take to land
        await self.counter(counter, 0)
        await env.settle()
        watch = cocotb.start_soon(self.landings(counter, 1))
        await self.command(command, size, source, dest, counter)
        done = self.now()
        ack_delay = (await watch)[0][0] - done
        watch = cocotb.start_soon(self.landings(counter, 1))
        issued = self.now()
        store = self.issue_write(counter, (-size & MASK64).to_bytes(8, "little"), size=3, ident=2)
        store_delay = (await watch)[0][0] - issued
        await env.wait_for(store, "store to the counter")
        env.model.ack_add(counter, self.way, size)
        fires = 1
        assert await self.wait_value(tally, fires), "no fire for the measuring round"

        scrubbed = 0
        gaps = []
        for round_index in range(ROUNDS):
            start = rng.randrange(1, 1000)
            await self.counter(counter, start)
            await env.settle()
            state, slot = self.counter_meta(counter)
            bank, bank_set, _ = self.ram.line_place(counter)
            self.ram.flip_entry(bank, bank_set, self.way, [rng.randrange(3 + self.ram.tag_bits + 7)])
            await self.planted()
            await self.clear_counts()
            await self.scrub(interval=0)
            # the transfer adds size by its acknowledgment, the store takes start + size away, landing
            # within a few cycles of each other in either order
            watch = cocotb.start_soon(self.landings(counter, 2))
            await self.command(command, size, source, dest, counter)
            await ClockCycles(env.dut.clk_i, max(1, ack_delay - store_delay + rng.randrange(-3, 4)))
            store = self.issue_write(counter, (-(start + size) & MASK64).to_bytes(8, "little"), size=3, ident=2)
            (first, middle), (second, final) = await watch
            gaps.append(second - first if middle == (start + size) & MASK64 else first - second)
            assert final == 0, f"counter at {final:#x}"
            await env.wait_for(store, "store to the counter")
            fires += 1
            assert await self.wait_value(tally, fires), f"tally {self.counter_value(tally)} after {fires} fires"
            await ClockCycles(env.dut.clk_i, 600)
            assert self.counter_value(tally) == fires, "a crossing fired twice"
            assert self.counter_meta(counter) == (state, slot), "counter state or slot changed"
            assert self.ram.judge_entry(bank, bank_set, self.way) == "clean"
            await self.scrub(enable=False)
            corrected, _ = await self.scrub_counts()
            scrubbed += corrected
            env.model.ack_add(counter, self.way, size)
        # a positive gap: the acknowledgment landed first, by that many cycles
        env.log.info("landing gaps %s; the scrubber corrected the counter entry in %d of %d rounds", gaps, scrubbed,
                     ROUNDS)
        assert all(abs(gap) <= 8 for gap in gaps), f"acknowledgment and store did not meet: gaps {gaps}"
        assert scrubbed >= 1, "the scrubber never came first to the flipped entry"
        await env.settle()
