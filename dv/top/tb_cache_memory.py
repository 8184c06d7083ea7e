import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBurstType

from dv.model import burst as axb
from dv.model import registers as reg
from dv.model.cached import CachedRegisters, CachedTileModel, MemoryFault, line_of
from dv.model.params import (
    DECERR,
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    ERR_POISON,
    KIND_CACHEABLE,
    KIND_NONCACHEABLE,
    LINE_BYTES,
    NUM_WAYS,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
)
from dv.model.tile import Region, region_for
from dv.net.link import LinkPins, NetworkDriver
from dv.net.network import Network
from dv.net.packet import OP_ACK, OP_WRITE, Header, make_packet, tile_of

from .env import MEMORY_LATENCY, SETS, TILE_ID, TopEnv, release_from_env, user, window
from .memory import DMA_IDS, MISS_IDS, MemoryPortMonitor, MemorySide
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2, CoreTest

CACHED_BASE = 0x0040_0000  # cacheable entry, 1 MiB
UNCACHED_BASE = 0x0080_0000  # non-cacheable entry, 1 MiB
DRAM_LOG2 = 20
CACHED_INDEX = 20
UNCACHED_INDEX = 21
REMOTE_INDEX = 22
REMOTE_TILE = 9
MAINT_START = 1


def cached_line(set_index, tag):
    """Line of the cacheable entry with this set index; tag numbers lines of one set."""
    return CACHED_BASE + tag * WAY_BYTES + set_index * LINE_BYTES


def maint_control(clean, invalidate, set_way=False, way=0):
    return MAINT_START | int(clean) << 1 | int(invalidate) << 2 | int(set_way) << 3 | way << 8


# ENVIRONMENT


class MemoryEnv(TopEnv):
    """The cache top with the memory system behind its memory port and the cached reference model. The memory
    system is reset once, at power-on; every later reset is one of the tile alone."""

    memory_busy = 0.0
    memory_follows_tile = False

    def build_phase(self):
        super().build_phase()
        self.model = CachedTileModel(TILE_ID, SETS, release_from_env(), memory_view=self.memory_view)
        self.registers = CachedRegisters(self.model)
        self.scoreboard.model = self.model
        self.port = None
        self.network = None
        self.remote = None

    def make_memory(self):
        return MemorySide(self.dut, latency=MEMORY_LATENCY, busy=self.memory_busy, seed=self.seed, log=self.log)

    def start(self):
        super().start()
        self.port = MemoryPortMonitor(self.dut, self.log)
        self.memory.monitor = self.port

    def check_phase(self):
        assert not self.port.violations, f"memory port rules broken: {self.port.violations[:5]}"

    def memory_view(self, addr, nbytes):
        return self.memory.read(addr, nbytes)

    def attach_remote_tile(self):
        """Network with one more tile, a destination that acknowledges its WRITEs; before the first reset."""
        self.network = Network([TILE_ID], latency=10, seed=self.seed, log=self.log)
        self.remote = RemoteTile()
        self.network.attach_model(REMOTE_TILE, self.remote)
        NetworkDriver(self.dut.clk_i, {TILE_ID: LinkPins(self.dut, "")}, self.network).start()


class RemoteTile:
    """Another tile reduced to what a transfer's destination does: it stores WRITEs and acknowledges each."""

    def __init__(self, latency=10):
        self.tile = None
        self.latency = latency
        self.store = {}
        self.landed = {}  # times each byte was written
        self.acknowledged = 0
        self.outbox = []
        self.received = []
        self.errors = []

    def receive(self, packet, cycle):
        header = packet.header
        self.received.append(packet)
        if header.opcode != OP_WRITE:
            self.errors.append(f"unexpected {packet}")
            return
        failed = packet.poisoned
        if not failed:
            data, _ = packet.payload()
            for offset, value in enumerate(data):
                self.store[header.target + offset] = value
                self.landed[header.target + offset] = self.landed.get(header.target + offset, 0) + 1
            self.acknowledged += header.nbytes
        if header.ack_addr:
            reply = Header(dest_tile=tile_of(header.ack_addr), source_tile=self.tile, opcode=OP_ACK,
                           length=header.length, domain=header.domain, target=header.ack_addr,
                           incarnation=header.incarnation, failure=int(failed), error=int(failed))
            self.outbox.append((cycle + self.latency, make_packet(reply)))

    def poll(self, cycle):
        ready = [flits for when, flits in self.outbox if when <= cycle]
        self.outbox = [(when, flits) for when, flits in self.outbox if when > cycle]
        return ready

    def read(self, addr, nbytes):
        return bytes(self.store.get(addr + offset, 0) for offset in range(nbytes))


# TEST BASE


class CacheTest(CoreTest):
    """Core traffic in DRAM space against the cached model, and the memory port's rules."""

    memory_busy = 0.0

    def build_phase(self):
        MemoryEnv.memory_busy = self.memory_busy
        self.env = MemoryEnv("env", self)

    # SET-UP

    async def open_dram(self, cached=True, uncached=True):
        """A cacheable and a non-cacheable entry of 1 MiB, both with random contents in the parts used."""
        env = self.env
        if cached:
            await env.regs.program(CACHED_INDEX, Region(1, KIND_CACHEABLE, DRAM_LOG2, CACHED_BASE, 0, DOMAIN, 1, 1))
            await env.regs.commit(CACHED_INDEX)
        if uncached:
            await env.regs.program(UNCACHED_INDEX,
                                   Region(1, KIND_NONCACHEABLE, DRAM_LOG2, UNCACHED_BASE, 0, DOMAIN, 1, 1))
            await env.regs.commit(UNCACHED_INDEX)

    async def open_remote_window(self):
        """A non-cacheable entry over the whole window of the remote tile."""
        await self.env.regs.program(REMOTE_INDEX, Region(1, KIND_NONCACHEABLE, 32, window(REMOTE_TILE), 0, DOMAIN, 1, 1))
        await self.env.regs.commit(REMOTE_INDEX)

    def fill(self, addr, nbytes, rng):
        data = bytes(rng.randrange(256) for _ in range(nbytes))
        self.env.memory.write(addr, data)
        self.env.model.load_dram(addr, data)
        return data

    def fill_lines(self, lines, rng):
        for line in lines:
            self.fill(line, LINE_BYTES, rng)

    async def open_remote_scratchpad(self, index, offset, way, size_log2=WAY_LOG2):
        """A scratchpad region that packets of the owner domain may read and write (DMA landings, ACKs)."""
        region = region_for(window() + offset, size_log2, way, DOMAIN, 1, 1, 1, 1)
        await self.env.make_scratchpad(index, region)
        self.env.require_locked(region)
        return region

    # MAINTENANCE

    async def maintain(self, addr, clean, invalidate, set_way=False, way=0, limit=20000):
        regs = self.env.regs
        await regs.write(reg.MAINT_ADDR_LO, addr & 0xFFFFFFFF)
        await regs.write(reg.MAINT_ADDR_HI, (addr >> 32) & 0xFF)
        await regs.write(reg.MAINT_CONTROL, maint_control(clean, invalidate, set_way, way))
        for _ in range(limit):
            status = await regs.read(reg.MAINT_STATUS, check=False)
            if not status & reg.COMMAND_BUSY:
                break
        return await regs.read(reg.MAINT_STATUS)

    async def held_clean(self, lines, rng):
        """The lines made DIRTY, then a clean of the first, which the model holds BUSY until
        finish_maintenance. Returns the cycle of the start."""
        regs = self.env.regs
        self.fill_lines(lines, rng)
        for line in lines:
            await self.write(line + 16, rng.randrange(1 << 64).to_bytes(8, "little"), size=3)
        await self.memory_quiet()
        self.env.registers.hold_maintenance = True
        await regs.write(reg.MAINT_ADDR_LO, lines[0] & 0xFFFFFFFF)
        await regs.write(reg.MAINT_ADDR_HI, lines[0] >> 32)
        start = self.env.port.cycle
        await regs.write(reg.MAINT_CONTROL, maint_control(True, False))
        assert await regs.read(reg.MAINT_STATUS) == reg.COMMAND_BUSY
        return start

    async def maintenance_ended(self, limit=2000):
        """Until MAINT_STATUS reads BUSY low; these reads are not checked, since the model ends a held command
        only when the test says so."""
        for _ in range(limit):
            if not await self.env.regs.read(reg.MAINT_STATUS, check=False) & reg.COMMAND_BUSY:
                return
        raise AssertionError(f"maintenance still BUSY after {limit} reads")

    async def flush_sets(self, sets, invalidate=True):
        """Clean (and invalidate) every way of the sets by set and way, then check memory holds every line."""
        for set_index in sets:
            for way in range(NUM_WAYS):
                await self.maintain(set_index * LINE_BYTES, True, invalidate, set_way=True, way=way)
        await self.memory_quiet()
        wrong = self.env.model.settle()
        assert not wrong, f"{len(wrong)} lines not in memory after a clean, first {wrong[0][0]:#x}"

    async def memory_quiet(self, limit=20000):
        env = self.env
        for _ in range(limit):
            await RisingEdge(env.dut.clk_i)
            if env.port.idle() and env.memory.idle():
                await ClockCycles(env.dut.clk_i, 4)
                return
        raise AssertionError("memory port still busy")

    def check_memory_image(self):
        """After a full flush: memory holds the model's value of every line the test touched."""
        model = self.env.model
        assert not model.possibly_dirty, f"{len(model.possibly_dirty)} lines not flushed"
        wrong = [line for line, data in model.dram.items() if self.env.memory.read(line, LINE_BYTES) != bytes(data)]
        assert not wrong, f"{len(wrong)} lines of memory differ from the model, first {wrong[0]:#x}"

    async def check_local_error(self, line):
        """A memory response error: LOCAL_ACCESS logged at an address of the failed line; log cleared."""
        regs = self.env.regs
        status = await regs.read(reg.ERR_STATUS, check=False)
        assert status >> ERR_LOCAL_ACCESS & 1, f"ERR_STATUS {status:#x} lacks LOCAL_ACCESS"
        count = await regs.read(reg.err_count(ERR_LOCAL_ACCESS), check=False)
        assert count >= 1
        low = await regs.read(reg.err_addr_lo(ERR_LOCAL_ACCESS), check=False)
        high = await regs.read(reg.err_addr_hi(ERR_LOCAL_ACCESS), check=False)
        logged = (high << 32) | low
        assert line_of(logged) == line, f"logged address {logged:#x}, failed line {line:#x}"
        await self.clear_log()

    async def clear_log(self):
        regs = self.env.regs
        await regs.write(reg.ERR_STATUS, 0xFFF)
        for cls in range(12):
            await regs.write(reg.err_count(cls), 0)

    # TRANSFERS

    async def counter(self, addr, start):
        """A counter line holding start."""
        await self.store_word(addr | ALIAS, ST_COUNTER)
        await self.store_word(addr + 8, start)

    async def command(self, line, size, source, dest, ack):
        """Arguments in one 32-byte store, which fires; returns the model's checked transfer."""
        await self.store_word(line | ALIAS, ST_COMMAND)
        fired = len(self.env.model.commands)
        words = b"".join(value.to_bytes(8, "little") for value in (size, source, dest, ack))
        # the transfer's first bursts leave within cycles of this store, long before the check below ends
        self.fire_cycle = self.env.port.cycle
        answer = await self.write(line, words)
        assert answer.resp == OKAY
        assert len(self.env.model.commands) == fired + 1
        transfer = self.env.model.check_transfer(self.env.model.commands[-1])
        assert not transfer.refused, transfer.reason
        self.env.model.begin_transfer(transfer)
        await ClockCycles(self.env.dut.clk_i, 20)
        status = await self.env.regs.read(reg.ERR_STATUS, check=False)
        assert not status >> ERR_COMMAND_REFUSED & 1, f"the tile refused the {transfer.kind} command"
        return transfer

    async def wait_counter(self, addr, value, limit=4000):
        """Reads of the counter every two cycles until it holds value; returns the cycle it was seen."""
        env = self.env
        for _ in range(limit // 2):
            seen, resp = await self.load_word(addr)
            if resp == OKAY and seen == value & (2**64 - 1):
                return env.port.cycle
            await ClockCycles(env.dut.clk_i, 2)
        raise AssertionError(f"counter {addr:#x} never held {value}; last {seen:#x}")


# DIRECTED: MISSES


@pyuvm.test()
class StoresToMissingLine(CacheTest):
    """MS-1: 64 back-to-back 8-byte stores to one missing line merge into one refill; the line reads back."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 1)
        line = cached_line(5, 3)
        self.fill_lines([line, line + 64], rng)
        events = []
        for index in range(64):
            value = rng.randrange(1 << 64)
            events.append(self.issue_write(line + 8 * (index % 8), value.to_bytes(8, "little"), ident=index % 8,
                                           size=3))
        for event in events:
            await env.wait_for(event, "store to the missing line")
        await self.read(line, 64)
        await self.read(line + 64, 64)
        refills = env.port.refills_of(line)
        assert len(refills) == 1, f"{len(refills)} refills of one line for 64 stores"
        await env.settle()


@pyuvm.test()
class UncachedStoresOneBank(CacheTest):
    """Non-cacheable stores of eight IDs to lines of one bank, against a busy memory: a bank holds one such
    store at a time, so the others retry until it is written, and every store lands once."""

    memory_busy = 0.5

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 21)
        # One line per bank set apart, so all eight fall in one bank
        lines = [UNCACHED_BASE + 0x3000 + 0x200 * index for index in range(8)]
        self.fill_lines(lines, rng)
        events = [self.issue_write(line + 8 * rng.randrange(8), rng.randbytes(8), ident=index, size=3)
                  for index, line in enumerate(lines)]
        for event in events:
            await env.wait_for(event, "non-cacheable store")
            assert event.data.resp == OKAY
        for line in lines:
            await self.read(line, 64, size=3)
        await env.settle()


@pyuvm.test()
class IllegalBurstsToDram(CacheTest):
    """An INCR burst of three 16-byte beats that starts 32 bytes below a 4 KiB boundary, the same as FIXED,
    and a WRAP of three beats, each as a read and as a write, to a non-cacheable entry over 16 MiB of DRAM
    and to a cacheable one. Each answers SLVERR on every beat, puts nothing on the memory port and is
    logged as a local access error at the burst's address (interface specification, Bursts and sizes)."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        regions = [Region(1, KIND_NONCACHEABLE, 24, 0x0100_0000, 0, DOMAIN, 1, 1),
                   Region(1, KIND_CACHEABLE, 24, 0x0200_0000, 0, DOMAIN, 1, 1)]
        for index, region in enumerate(regions, start=23):
            await regs.program(index, region)
            await regs.commit(index)
        problems = []
        for region in regions:
            addr = region.base + 0x5000 - 32
            for burst, name in ((axb.INCR, "INCR"), (axb.FIXED, "FIXED"), (axb.WRAP, "WRAP")):
                for write in (False, True):
                    what = f"{'write' if write else 'read'} {name} at {addr:#x}, region kind {region.kind}"
                    port = (len(env.port.history), len(env.port.w_beats))
                    if write:
                        beats = [(bytes(range(32)), 0xFFFFFFFF)] * 3
                        resp = await env.raw_write(addr, 2, 4, burst, beats, ident=1, user_value=user(DOMAIN))
                    else:
                        resp = await env.raw_read(addr, 2, 4, burst, ident=2, user_value=user(DOMAIN))
                    await ClockCycles(env.dut.clk_i, 20)
                    assert resp == SLVERR, f"{what} answered {resp}"
                    if (len(env.port.history), len(env.port.w_beats)) != port:
                        problems.append(f"{what} reached the memory port")
                    problems += await self.local_access_logged(what, addr)
        await env.settle()
        assert not problems, "\n".join(problems)

    async def local_access_logged(self, what, addr):
        """The burst's LOCAL_ACCESS entry against the model; the log cleared in both."""
        regs = self.env.regs
        first = self.env.model.errors.first[ERR_LOCAL_ACCESS]
        assert first is not None and first.addr == addr
        problems = []
        status = await regs.read(reg.ERR_STATUS, check=False)
        if not status >> ERR_LOCAL_ACCESS & 1:
            problems.append(f"{what}: not logged, ERR_STATUS {status:#x}")
        else:
            logged = await regs.read(reg.err_addr_lo(ERR_LOCAL_ACCESS), check=False)
            logged |= await regs.read(reg.err_addr_hi(ERR_LOCAL_ACCESS), check=False) << 32
            if logged != addr:
                problems.append(f"{what}: logged at {logged:#x}")
        await self.clear_log()
        return problems


@pyuvm.test()
class YoungerStoreWins(CacheTest):
    """MS-2: a store miss, then a same-ID store to the same bytes during the refill: the younger data stays."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 2)
        lines = [cached_line(set_index, 7) for set_index in range(0, 40, 3)]
        self.fill_lines(lines, rng)
        for gap, line in enumerate(lines):
            offset = 8 * rng.randrange(8)
            first = self.issue_write(line + offset, rng.randrange(1 << 64).to_bytes(8, "little"), ident=1, size=3)
            await ClockCycles(env.dut.clk_i, gap * 12)
            second = self.issue_write(line + offset, rng.randrange(1 << 64).to_bytes(8, "little"), ident=1, size=3)
            await env.wait_for(first, "first store")
            await env.wait_for(second, "second store")
            await self.read(line, 64, ident=2)
        await env.settle()


@pyuvm.test()
class LoadThenStore(CacheTest):
    """MS-3: a load miss, then a younger store to the same word: the load returns memory's value."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 3)
        lines = [cached_line(set_index, 11) for set_index in range(1, 60, 4)]
        self.fill_lines(lines, rng)
        for gap, line in enumerate(lines):
            word = line + 8 * rng.randrange(8)
            load = self.issue_read(word, 8, ident=gap % 8, size=3)
            await ClockCycles(env.dut.clk_i, gap % 6)
            store = self.issue_write(word, rng.randrange(1 << 64).to_bytes(8, "little"), ident=(gap + 3) % 8,
                                     size=3)
            await env.wait_for(load, "load miss")
            await env.wait_for(store, "store behind it")
            await self.read(word, 8, size=3)
        await env.settle()


@pyuvm.test()
class SecondaryMisses(CacheTest):
    """MS-6, merging: loads and stores of several IDs to one missing line make one refill."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 6)
        lines = [cached_line(set_index, 2) for set_index in range(16, 24)]
        self.fill_lines(lines, rng)
        events = []
        for line in lines:
            for ident in range(4):
                events.append(self.issue_read(line + 16 * ident, 16, ident=ident, size=4))
            events.append(self.issue_write(line + 40, bytes(range(8)), ident=5, size=3))
            events.append(self.issue_read(line, 64, ident=6))
        for event in events:
            await env.wait_for(event, "access to a missing line")
        for line in lines:
            refills = env.port.refills_of(line)
            assert len(refills) == 1, f"line {line:#x}: {len(refills)} refills"
        await env.settle()


@pyuvm.test()
class MshrExhaustion(CacheTest):
    """Misses to 48 lines issued at once: no more refills outstanding than MSHRs, every access answered
    right."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 7)
        lines = [cached_line(set_index, tag) for set_index in range(0, SETS, 8) for tag in range(3)]
        self.fill_lines(lines, rng)
        events = []
        for index, line in enumerate(lines):
            if index % 3 == 2:
                events.append(self.issue_write(line + 8, rng.randrange(1 << 64).to_bytes(8, "little"),
                                               ident=index % 8, size=3))
            else:
                events.append(self.issue_read(line, 64, ident=index % 8))
        for event in events:
            await env.wait_for(event, "miss")
        peak = env.port.most_outstanding("ar", MISS_IDS)
        cocotb.log.info("refills outstanding at most: %d of 16 MSHRs", peak)
        assert peak <= 16, f"{peak} refills outstanding with 16 MSHRs"
        for line in lines:
            await self.read(line, 64)
        await env.settle()


# DIRECTED: COPY-OUT, MAINTENANCE, RECONFIGURATION


@pyuvm.test()
class StoreDuringCopyOut(CacheTest):
    """MS-4: core stores to a dirty line while it is evicted, while it is cleaned, and while its way is
    locked by a reconfiguration walk: after a flush, memory holds every store."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 4)
        set_index = 9
        lines = [cached_line(set_index, tag) for tag in range(24)]
        self.fill_lines(lines, rng)
        victim = lines[0]

        async def stream(line, count):
            events = []
            for index in range(count):
                data = rng.randrange(1 << 64).to_bytes(8, "little")
                events.append(self.issue_write(line + 8 * (index % 8), data, ident=index % 4, size=3))
                await RisingEdge(env.dut.clk_i)
            return events

        # eviction: sixteen other lines of the set push the dirty victim out while stores keep coming
        await self.write(victim, bytes(64))
        misses = [self.issue_read(line, 64, ident=4 + index % 4) for index, line in enumerate(lines[1:18])]
        events = await stream(victim, 40)
        for event in misses + events:
            await env.wait_for(event, "access during the eviction")
        # clean by address of a dirty line, with stores streaming
        line = lines[20]
        await self.write(line, bytes(range(64)))
        clean = cocotb.start_soon(self.maintain(line, True, False))
        events = await stream(line, 40)
        await clean
        for event in events:
            await env.wait_for(event, "store during the clean")
        # every line of the set dirty, then way 6 locked over all sets while stores stream to the set
        for line in lines[:NUM_WAYS]:
            await self.write(line, bytes(rng.randrange(256) for _ in range(64)))
        region = region_for(window(), WAY_LOG2, 6, DOMAIN)
        await env.regs.program(8, region)
        await env.regs.write(reg.RECONF_CONTROL, (8 << 8) | 1)
        walk = []
        for line in lines[:NUM_WAYS]:
            walk += await stream(line, 4)
        for _ in range(5000):
            if not await env.regs.read(reg.RECONF_STATUS, check=False) & reg.COMMAND_BUSY:
                break
        await env.regs.read(reg.RECONF_STATUS)
        for event in walk:
            await env.wait_for(event, "store during the walk")
        for line in lines:
            await self.read(line, 64)
        await self.read(region.base, WAY_BYTES // 2)
        await env.settle()
        await self.flush_sets([set_index])
        self.check_memory_image()


@pyuvm.test()
class Maintenance(CacheTest):
    """MS-7: clean, invalidate and both, by address and by set and way; locked lines untouched; refusal."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        region = await self.open_scratchpad(index=2, way=5)
        await self.write(region.base, bytes(range(64)))
        rng = random.Random(env.seed + 17)
        lines = [cached_line(set_index, tag) for set_index in (3, 4, 5) for tag in range(6)]
        self.fill_lines(lines, rng)
        memory_before = {line: self.env.memory.read(line, LINE_BYTES) for line in lines}
        for line in lines:
            await self.write(line + 8, rng.randrange(1 << 64).to_bytes(8, "little"), size=3)
        # by address: clean keeps the line and writes it back once
        line = lines[0]
        assert await self.maintain(line, True, False) == reg.COMMAND_DONE
        await self.memory_quiet()
        assert not env.model.settle()
        written = len(env.port.writes_to(line))
        assert written == 1, f"{written} writes of a line after its clean"
        refills = len(env.port.refills_of(line))
        await self.read(line, 64)
        assert len(env.port.refills_of(line)) == refills, "a cleaned line was not kept"
        # by address: invalidate alone drops the dirty data
        line = lines[1]
        assert await self.maintain(line + 0x25, False, True) == reg.COMMAND_DONE
        await self.memory_quiet()
        env.model.settle()
        assert env.model.dram_bytes(line, LINE_BYTES) == memory_before[line]
        await self.read(line, 64)
        assert len(env.port.refills_of(line)) == 2
        # by address: clean and invalidate writes back and drops the line
        line = lines[2]
        assert await self.maintain(line, True, True) == reg.COMMAND_DONE
        await self.memory_quiet()
        assert not env.model.settle()
        await self.read(line, 64)
        assert len(env.port.refills_of(line)) == 2
        # by set and way: invalidate alone over set 4, clean and invalidate over set 5
        for way in range(NUM_WAYS):
            await self.maintain(4 * LINE_BYTES, False, True, set_way=True, way=way)
        await self.memory_quiet()
        env.model.settle()
        for line in lines[6:12]:
            assert env.model.dram_bytes(line, LINE_BYTES) == memory_before[line]
            await self.read(line, 64)
        await self.flush_sets([5])
        # locked lines are never touched: set and way ops on the scratchpad way, and by its address
        for set_index in (0, 1):
            assert await self.maintain(set_index * LINE_BYTES, True, True, set_way=True, way=5) == reg.COMMAND_DONE
        assert await self.maintain(region.base, False, True) == reg.COMMAND_DONE
        await self.read(region.base, 128)
        # a start with neither operation is refused
        assert await self.maintain(lines[3], False, False) == reg.COMMAND_REFUSED
        await self.flush_sets([3, 4])
        self.check_memory_image()
        await env.settle()


@pyuvm.test()
class MaintenanceWhileBusy(CacheTest):
    """A clean of a DIRTY line stays BUSY until memory answers its write back; a start meanwhile is refused
    and changes nothing, and DONE comes only with the write response."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        await self.open_dram()
        lines = [cached_line(7, 0), cached_line(9, 1)]
        start = await self.held_clean(lines, random.Random(env.seed + 29))
        # an invalidate of the other dirty line while BUSY: refused, so its data stays cached
        await regs.write(reg.MAINT_ADDR_LO, lines[1] & 0xFFFFFFFF)
        await regs.write(reg.MAINT_CONTROL, maint_control(False, True))
        assert await regs.read(reg.MAINT_STATUS) == reg.COMMAND_BUSY | reg.COMMAND_REFUSED
        await self.maintenance_ended()
        busy = env.port.cycle - start
        env.registers.finish_maintenance()
        assert await regs.read(reg.MAINT_STATUS) == reg.COMMAND_DONE | reg.COMMAND_REFUSED
        assert busy >= MEMORY_LATENCY, f"DONE {busy} cycles after the start, before the write response"
        assert len(env.port.writes_to(lines[0])) == 1
        assert not env.port.writes_to(lines[1]), "the refused invalidate wrote its line back"
        await self.read(lines[1], 64)
        await self.read(lines[0], 64)
        env.registers.hold_maintenance = False
        assert await self.maintain(lines[1], True, True) == reg.COMMAND_DONE
        await self.flush_sets([7, 9])
        self.check_memory_image()
        await env.settle()


@pyuvm.test()
class MaintenanceRefusedStaysSet(CacheTest):
    """RC-18: a start written while a clean waits on its write back reads BUSY and REFUSED and leaves the clean
    alone. REFUSED stays beside DONE when the clean ends, until the next start: an accepted one clears both,
    and one with neither operation reads REFUSED alone."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        await self.open_dram()
        lines = [cached_line(5, 0), cached_line(6, 1)]
        await self.held_clean(lines, random.Random(env.seed + 31))
        await regs.write(reg.MAINT_CONTROL, maint_control(True, True))
        assert await regs.read(reg.MAINT_STATUS) == reg.COMMAND_BUSY | reg.COMMAND_REFUSED
        await self.maintenance_ended()
        env.registers.hold_maintenance = False
        env.registers.finish_maintenance()
        assert await regs.read(reg.MAINT_STATUS) == reg.COMMAND_DONE | reg.COMMAND_REFUSED
        assert len(env.port.writes_to(lines[0])) == 1
        # the next accepted start clears both
        assert await self.maintain(lines[1], True, False) == reg.COMMAND_DONE
        assert await self.maintain(lines[1], False, False) == reg.COMMAND_REFUSED
        await self.read(lines[0], 64)
        await self.read(lines[1], 64)
        await self.flush_sets([5, 6])
        self.check_memory_image()
        await env.settle()


@pyuvm.test()
class LockUnderRefill(CacheTest):
    """RC-1: a way is converted to scratchpad while refills target it: the region faults until the commit,
    the walk waits for the refills, and no stored byte is lost."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 21)
        set_index = 12
        lines = [cached_line(set_index, tag) for tag in range(NUM_WAYS)]
        self.fill_lines(lines, rng)
        # sixteen store misses to one set reserve every way of it, so one of the refills targets way 7
        events = [self.issue_write(line + 8, rng.randrange(1 << 64).to_bytes(8, "little"), ident=index % 8, size=3)
                  for index, line in enumerate(lines)]
        for _ in range(2000):
            if sum(len(env.port.refills_of(line)) for line in lines) == NUM_WAYS:
                break
            await RisingEdge(env.dut.clk_i)
        region = region_for(window() + WAY_BYTES, WAY_LOG2, 7, DOMAIN)
        before = list(env.model.regions.active)
        await env.regs.program(9, region)
        await env.regs.write(reg.RECONF_CONTROL, (9 << 8) | 1)
        env.scoreboard.open_window(before)
        answer = await self.read(region.base + set_index * LINE_BYTES, 32)
        outstanding = [item for line in lines for item in env.port.refills_of(line) if not item.data_cycles]
        assert outstanding, "the refills were already in before the region was read"
        assert answer.resp == SLVERR, "the region answered before the walk could commit"
        for _ in range(5000):
            if not await env.regs.read(reg.RECONF_STATUS, check=False) & reg.COMMAND_BUSY:
                break
        env.scoreboard.close_window()
        await env.regs.read(reg.RECONF_STATUS)
        for event in events:
            await env.wait_for(event, "store miss")
        await self.read(region.base, WAY_BYTES)
        for line in lines:
            await self.read(line, 64)
        await env.settle()
        await self.flush_sets([set_index])
        self.check_memory_image()


@pyuvm.test()
class CachedHitLatency(CacheTest):
    """TOP-HIT on cached lines: AR handshake to first RVALID of a single-beat read in an idle tile."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 8)
        lines = [cached_line(set_index, 1) for set_index in (2, 3, 10, 17)]
        self.fill_lines(lines, rng)
        for line in lines:
            await self.read(line, 64)
        await env.settle()
        measured = await self.hit_latencies([line + 32 for line in lines])
        latency = max(measured)
        cocotb.log.info("core-port hit latency on a cached line: %d cycles (target 6)", latency)
        print(f"core-port hit latency on a cached line: {latency} cycles (target 6)")
        assert latency == 6, f"cached hit latency {measured}, target 6"


@pyuvm.test()
class MemoryErrors(CacheTest):
    """SLVERR and DECERR from memory: the waiting beats answer SLVERR, LOCAL_ACCESS is logged, nothing is
    installed, and the next access refills again."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 9)
        once = cached_line(30, 1)
        always = cached_line(31, 1)
        uncached = UNCACHED_BASE + 0x1040
        self.fill_lines([once, always, uncached], rng)
        for resp, base, count, reads, writes in ((SLVERR, once, 1, True, False),
                                                 (DECERR, always, None, True, False),
                                                 (SLVERR, uncached, 1, True, False),
                                                 (DECERR, uncached + 8, 1, False, True)):
            limit = base + (8 if base >= UNCACHED_BASE else LINE_BYTES)
            env.memory.faults.append(MemoryFault(base, limit, resp, reads, writes, count))
            env.model.memory_faults.append(MemoryFault(base, limit, resp, reads, writes, count))
        # a refill answered SLVERR once: the load fails, the next one refills again and succeeds
        answer = await self.read(once, 32)
        assert answer.resp == SLVERR
        await self.check_local_error(once)
        answer = await self.read(once, 64)
        assert answer.resp == OKAY
        assert len(env.port.refills_of(once)) == 2
        # DECERR every time: each load refills and fails, three loads waiting on one refill all fail
        for _ in range(2):
            answer = await self.read(always + 8, 8, size=3)
            assert answer.resp == SLVERR
            await self.check_local_error(always)
        waiting = [self.issue_read(always + 16 * index, 16, ident=index, size=4) for index in range(3)]
        for event in waiting:
            await env.wait_for(event, "load waiting on a failing refill")
            assert event.data.resp == SLVERR
        assert len(env.port.refills_of(always)) >= 3
        await self.check_local_error(always)
        # non-cacheable beats: a failed read, a failed write that changes nothing
        answer = await self.read(uncached, 8, size=3)
        assert answer.resp == SLVERR
        await self.check_local_error(uncached)
        answer = await self.write(uncached + 8, bytes(8), size=3)
        assert answer.resp == SLVERR
        await self.check_local_error(uncached)
        await self.read(uncached, 16, size=4)
        await env.settle()


@pyuvm.test()
class RefillErrorKeepsStores(CacheTest):
    """MS-8, stores: stores that merged into a refill that then fails were answered OKAY, so their bytes are
    written to memory under their strobes; loads waiting in the MSHR answer SLVERR, and the line is read
    again afterwards."""

    memory_busy = 0.2

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        rng = random.Random(env.seed + 10)
        always = [cached_line(33, tag) for tag in (1, 2)]
        once = [cached_line(34, tag) for tag in (1, 2)]
        self.fill_lines(always + once, rng)
        for line in always:
            env.memory.faults.append(MemoryFault(line, line + LINE_BYTES, DECERR))
            env.model.memory_faults.append(MemoryFault(line, line + LINE_BYTES, DECERR))
        # The failures of the lines in once are taken by the stores' own refills, so the model, which does not
        # know which access refills, is not told of them: for it the stores simply land.
        for line in once:
            env.memory.faults.append(MemoryFault(line, line + LINE_BYTES, SLVERR, count=1))
        for line in always + once:
            writes_before = len(env.port.writes_to(line))
            events = []
            for index in range(6):
                offset = rng.choice((0, 8, 24, 40, 56)) + rng.randrange(0, 8, 4) * int(index == 5)
                size = 2 if index == 5 else 3
                data = bytes(rng.randrange(256) for _ in range(1 << size))
                events.append(self.issue_write(line + offset, data, ident=index % 4, size=size))
            for event in events:
                await env.wait_for(event, "store to a line whose refill fails")
            assert all(event.data.resp == OKAY for event in events), "a merged store was not answered OKAY"
            # the write follows the failed refill's last beat, so the port can be idle between the two
            for _ in range(4000):
                if len(env.port.writes_to(line)) > writes_before:
                    break
                await RisingEdge(env.dut.clk_i)
            await self.memory_quiet()
            writes = env.port.writes_to(line)[writes_before:]
            assert writes, "the merged stores were not written"
            assert all(write.ident == 8 + (line // LINE_BYTES) % 8 and write.length == 1 for write in writes), \
                "not a line write of ID 8+b"
            assert env.memory.read(line, LINE_BYTES) == env.model.dram_bytes(line, LINE_BYTES), \
                f"memory lacks the stores merged into the failed refill of {line:#x}"
            await self.check_local_error(line)
        # the lines are read again: always fails, also for loads waiting behind a store's refill, and once
        # now returns memory with the stored bytes
        for line in always:
            store = self.issue_write(line + 16, bytes(range(8)), ident=2, size=3)
            loads = [self.issue_read(line + 32 * row, 32, ident=5 + row) for row in range(2)]
            for event in [store] + loads:
                await env.wait_for(event, "access to a line whose refill fails")
            assert store.data.resp == OKAY and all(event.data.resp == SLVERR for event in loads)
            for _ in range(4000):
                if env.memory.read(line, LINE_BYTES) == env.model.dram_bytes(line, LINE_BYTES):
                    break
                await RisingEdge(env.dut.clk_i)
            await self.memory_quiet()
            assert env.memory.read(line, LINE_BYTES) == env.model.dram_bytes(line, LINE_BYTES)
            await self.check_local_error(line)
        for line in once:
            answer = await self.read(line, 64)
            assert answer.resp == OKAY
            assert len(env.port.refills_of(line)) == 2
        await env.settle()


@pyuvm.test()
class ResetMidMiss(CacheTest):
    """MS-5: tile reset with refills and write-backs outstanding and a write burst cut, memory running on;
    accesses from the first cycle after reset; no old beat is taken as new data, and the cut bursts are
    closed with zero strobes."""

    memory_busy = 0.5

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(env.seed + 5)
        # Missing stores merge into their MSHRs and write nothing, so the write bursts come from dirty
        # victims: every way of two sets is made dirty, then misses to those sets evict them.
        dirty = [cached_line(set_index, tag) for set_index in (40, 41) for tag in range(16)]
        lines = [cached_line(set_index, tag) for set_index in (40, 41) for tag in range(16, 24)]
        self.fill_lines(dirty + lines, rng)
        for round_index in range(2):
            await env.reset()
            await self.open_dram()
            for line in dirty:
                await self.write(line, bytes(rng.randrange(256) for _ in range(LINE_BYTES)))
            await env.settle()
            stored = {line: env.model.dram_bytes(line, LINE_BYTES) for line in dirty}
            before = {line: env.memory.read(line, LINE_BYTES) for line in dirty}
            # write data held at the memory, so the write-back beats wait behind the port when the reset comes
            env.memory.hold_write_data(True)
            for index, line in enumerate(lines):
                self.issue_read(line, 64, ident=index % 8)
            for _ in range(3000):
                await RisingEdge(dut.clk_i)
                if env.port.writes and env.port.reads:
                    break
            await ClockCycles(dut.clk_i, 8 + 20 * round_index)
            outstanding = len(env.port.reads) + len(env.port.writes)
            cut = sum(item.beats <= item.length for item in env.port.writes.values())
            env.drive_reset(True)
            env.memory.hold_write_data(False)
            await ClockCycles(dut.clk_i, 4)
            env.reset_models()
            env.drive_reset(False)
            # from the first cycle after reset: a load with no region yet, which faults
            first = self.issue_read(lines[0], 64, ident=1)
            await env.wait_for(first, "load in the first cycle after reset")
            assert first.data.resp == SLVERR
            await self.open_dram()
            # the lines whose refills the reset cut, read again while old responses may still arrive
            events = [self.issue_read(line, 64, ident=index % 8) for index, line in enumerate(lines)]
            for event in events:
                await env.wait_for(event, "load after reset")
            await env.settle()
            await self.memory_quiet()
            # a victim whose write-back the reset cut holds, byte by byte, its old or its stored value
            for line in dirty:
                now = env.memory.read(line, LINE_BYTES)
                bad = [offset for offset in range(LINE_BYTES) if now[offset] not in (before[line][offset],
                                                                                    stored[line][offset])]
                assert not bad, f"line {line:#x}: {len(bad)} bytes neither old nor stored"
                env.model.load_dram(line, now)
            cocotb.log.info("round %d: %d transactions open at reset, %d write bursts cut; %d old responses "
                            "discarded and %d zero-strobe beats so far", round_index, outstanding, cut,
                            env.port.discarded, env.port.zero_beats)
            assert outstanding, "nothing was outstanding on the memory port when the reset came"
            assert cut, "no write burst was open at the memory port when the reset came"
        assert env.port.discarded, "no response of a transaction from before a reset reached the isolator"
        assert env.port.zero_beats, "no cut write burst was closed with zero-strobe beats"


@pyuvm.test()
class ResetOfOneCycleUnderLoads(CacheTest):
    """MS-5, shortest reset: non-cacheable loads wait on the memory port and the core's bank request waits at
    the crossbar when a reset of one cycle comes; the tile reopens and serves loads again."""

    memory_busy = 0.5

    def core_request_waiting(self):
        xbar = self.env.dut.u_tile.u_xbar
        return int(xbar.req_valid[0].value) and not int(xbar.req_ready[0].value)

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset()
        await self.open_dram(cached=False)
        rng = random.Random(env.seed + 11)
        rows = [UNCACHED_BASE + 0x2000 + 256 * index for index in range(48)]
        for row in rows:
            self.fill(row, 32, rng)
        for index, row in enumerate(rows):
            self.issue_read(row, 32, ident=index % 8)
        for _ in range(4000):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if self.core_request_waiting() and env.port.reads:
                break
        else:
            raise AssertionError("the core's bank request never waited with loads open on the memory port")

        # rst_ni low for the one rising edge that follows
        await FallingEdge(dut.clk_i)
        env.drive_reset(True)
        await RisingEdge(dut.clk_i)
        env.reset_models()
        env.drive_reset(False)
        await env.wait_open()
        await self.open_dram(cached=False)
        for row in rows[:8]:
            answer = await self.read(row, 32)
            assert answer.resp == OKAY
        await env.settle()
        await self.memory_quiet()
        assert env.port.discarded, "no response of a load from before the reset reached the isolator"


# RANDOM


class CachedRandomTraffic(CacheTest):
    """Cacheable traffic over a working set several times the cache's share of its sets, mixed with
    non-cacheable, scratchpad and counter traffic and lines whose refills fail, under backpressure on both
    AXI ports."""

    memory_busy = 0.2
    operations = 400
    sets = 16
    tags = 48

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram()
        regions = [await self.open_scratchpad(index=10, way=13),
                   await self.open_scratchpad(index=11, offset=WAY_BYTES, way=14)]
        rng = random.Random(env.seed * 1000 + 31)
        set_list = rng.sample(range(SETS), self.sets)
        lines = [cached_line(set_index, tag) for set_index in set_list for tag in range(self.tags)]
        self.fill_lines(lines, rng)
        uncached = UNCACHED_BASE + 0x2000
        self.fill(uncached, 4096, rng)
        for region in regions:
            await self.write(region.base, bytes(rng.randrange(256) for _ in range(WAY_BYTES // 2)))
        counters = [regions[0].base + WAY_BYTES - LINE_BYTES * (index + 1) for index in range(2)]
        for line in counters:
            await self.store_word(line | ALIAS, ST_COUNTER)
        env.backpressure(0.3)
        hot = rng.sample(lines, 24)
        # lines whose refills always fail: loads answer SLVERR, stores keep their bytes in memory
        failing = [cached_line(set_index, self.tags) for set_index in set_list[:2]]
        self.fill_lines(failing, rng)
        for line in failing:
            env.memory.faults.append(MemoryFault(line, line + LINE_BYTES, DECERR))
            env.model.memory_faults.append(MemoryFault(line, line + LINE_BYTES, DECERR))
        pending = []
        for _ in range(self.operations):
            ident = rng.randrange(8)
            choice = rng.random()
            if choice < 0.03:
                line = rng.choice(failing)
                if rng.random() < 0.5:
                    pending.append(self.issue_read(line + 32 * rng.randrange(2), 32, ident=ident))
                else:
                    addr = line + 8 * rng.randrange(8)
                    pending.append(self.issue_write(addr, rng.randrange(1 << 64).to_bytes(8, "little"),
                                                    ident=ident, size=3))
            elif choice < 0.65:
                line = rng.choice(hot) if rng.random() < 0.4 else rng.choice(lines)
                pending.append(self._cached(rng, line, ident))
            elif choice < 0.75:
                addr = uncached + rng.randrange(0, 4096 - 32)
                size = rng.randrange(4)
                addr -= addr % (1 << size)
                if rng.random() < 0.5:
                    pending.append(self.issue_write(addr, bytes(rng.randrange(256) for _ in range(1 << size)),
                                                    ident=ident, size=size))
                else:
                    pending.append(self.issue_read(addr, 1 << size, ident=ident, size=size))
            elif choice < 0.95:
                region = rng.choice(regions)
                addr = region.base + rng.randrange(0, WAY_BYTES - 256) // LINE_BYTES * LINE_BYTES
                if rng.random() < 0.5 and region is regions[1]:
                    pending.append(self.issue_write(addr, bytes(rng.randrange(256) for _ in range(40)),
                                                    ident=ident))
                else:
                    pending.append(self.issue_read(addr, 64, ident=ident))
            else:
                line = rng.choice(counters)
                value = rng.choice((1, -1, 5, -5))
                pending.append(self.issue_write(line, (value & (2**64 - 1)).to_bytes(8, "little"), ident=ident,
                                                size=3))
            if len(pending) > 32:
                await env.wait_for(pending.pop(0), "random access")
        for event in pending:
            await env.wait_for(event, "random access")
        await env.settle()
        env.no_backpressure()
        # scratchpad lines never served as victims: their contents are as the model keeps them
        for region in regions:
            await self.read(region.base, WAY_BYTES // 2)
            await self.read(region.base + WAY_BYTES // 2, WAY_BYTES // 2)
        await self.flush_sets(set_list)
        self.check_memory_image()
        port = env.port
        refills = sum(1 for item in port.history if item.channel == "ar" and item.ident in MISS_IDS)
        write_backs = sum(1 for item in port.history if item.channel == "aw" and item.length == 1)
        cocotb.log.info("random cached traffic: %d reads and %d writes checked, %d refills, %d line writes, "
                        "at most %d refills outstanding", env.scoreboard.checked_reads,
                        env.scoreboard.checked_writes, refills, write_backs, port.most_outstanding("ar", MISS_IDS))
        assert refills and write_backs

    def _cached(self, rng, line, ident):
        size = rng.randrange(3, 6)
        if rng.random() < 0.15:
            nbytes = LINE_BYTES
            addr = line + rng.randrange(0, LINE_BYTES >> 5) * 32
            burst = AxiBurstType.WRAP
            size = 5
        else:
            addr = line + (rng.randrange(0, LINE_BYTES) & ~((1 << size) - 1))
            nbytes = min((1 << size) * rng.choice((1, 1, 2, 3)), LINE_BYTES * 2 - (addr - line))
            burst = AxiBurstType.INCR
            # bursts that leave the line reach the next line of its set's neighbour, a line of the set list
            # only by chance; keep them inside the line so the working set stays as drawn
            nbytes = min(nbytes, line + LINE_BYTES - addr)
        if rng.random() < 0.5:
            data = bytes(rng.randrange(256) for _ in range(nbytes))
            return self.env.axi.init_write(addr, data, awid=ident, burst=burst, size=size, user=user(DOMAIN))
        return self.env.axi.init_read(addr, nbytes, arid=ident, burst=burst, size=size, user=user(DOMAIN))


@pyuvm.test()
class CachedRandomShort(CachedRandomTraffic):
    operations = 400


@pyuvm.test()
class CachedRandomLong(CachedRandomTraffic):
    """The working set four times the whole cache."""

    operations = 30000
    sets = SETS
    tags = 64
    watchdog_cycles = 5000000


# DRAM TRANSFERS


class TransferTest(CacheTest):
    """Scratchpad regions that transfers may land in, a command line and counters."""

    async def open_transfer_regions(self, ways):
        """Scratchpad of len(ways) way spans from the window's start, and a line region after it."""
        regions = []
        for index, way in enumerate(ways):
            regions.append(await self.open_remote_scratchpad(30 + index, index * WAY_BYTES, way))
        control = await self.open_remote_scratchpad(29, len(ways) * WAY_BYTES, 15)
        return regions, control.base

    async def open_stream(self):
        """After reset: DRAM without a cacheable entry and 64 KiB of scratchpad in ways 1 to 8."""
        await self.env.reset()
        await self.open_dram(cached=False)
        return await self.open_transfer_regions(list(range(1, 9)))

    async def run_transfer(self, control, slot, size, source, dest):
        """One transfer with its own command line and counter; returns (transfer, fire cycle, done cycle)."""
        command_line = control + 128 * slot
        counter_line = command_line + 64
        await self.counter(counter_line, -size)
        transfer = await self.command(command_line, size, source, dest, counter_line)
        fired = self.fire_cycle
        done = await self.wait_counter(counter_line, 0, limit=4000 + size // 4)
        self.env.model.finish_transfer(transfer)
        await self.read(counter_line, 64)
        await self.read(counter_line | ALIAS, 8, size=3)
        return transfer, fired, done


@pyuvm.test()
class DramToScratchpad64KiB(TransferTest):
    """TOP-DRAM: 64 KiB from DRAM into scratchpad against the 150-cycle memory, bytes per cycle measured."""

    watchdog_cycles = 200000

    async def body(self):
        env = self.env
        regions, control = await self.open_stream()
        rng = random.Random(env.seed + 40)
        size = 64 * 1024
        source = UNCACHED_BASE
        self.fill(source, size, rng)
        transfer, fired, done = await self.run_transfer(control, 0, size, source, regions[0].base)
        beats = [cycle for cycle, ident, _ in env.port.r_beats if ident in DMA_IDS and cycle >= fired]
        assert beats, "no DMA read data on the memory port"
        covered = set()
        for item in env.port.dma_reads(since=fired):
            covered.update(range(item.addr - item.addr % 32, item.addr - item.addr % 32 + item.nbytes))
        assert set(range(source, source + size)) <= covered, "the DRAM reads do not cover the source"
        rate = size / (beats[-1] - beats[0] + 1)
        end_to_end = size / (done - fired)
        cocotb.log.info("DRAM to scratchpad: %.1f bytes per cycle at the memory port, %.1f from the fire to the "
                        "counter read at zero (target 28)", rate, end_to_end)
        print(f"DRAM to scratchpad 64 KiB: {rate:.1f} B/cycle streaming, {end_to_end:.1f} B/cycle end to end "
              "(target 28)")
        for region in regions:
            await self.read(region.base, WAY_BYTES // 2)
            await self.read(region.base + WAY_BYTES // 2, WAY_BYTES // 2)
        await env.settle()
        assert rate >= 28, f"DRAM to scratchpad streamed {rate:.1f} bytes per cycle, target 28"


@pyuvm.test()
class ScratchpadToDram64KiB(TransferTest):
    """64 KiB from scratchpad into DRAM against the 150-cycle memory, bytes per cycle reported: from the first
    to the last write beat, and from the fire to the counter read at zero."""

    watchdog_cycles = 200000

    async def body(self):
        env = self.env
        regions, control = await self.open_stream()
        rng = random.Random(env.seed + 44)
        size = 64 * 1024
        source = regions[0].base
        dest = UNCACHED_BASE
        for offset in range(0, size, WAY_BYTES):
            await self.write(source + offset, bytes(rng.randrange(256) for _ in range(WAY_BYTES)))
        transfer, fired, done = await self.run_transfer(control, 0, size, source, dest)
        await self.memory_quiet()
        beats = [cycle for cycle, row, strobes in env.port.w_beats
                 if cycle >= fired and dest <= row < dest + size and strobes]
        assert beats, "no DMA write data on the memory port"
        assert env.memory.read(dest, size) == env.model.dram_bytes(dest, size), "DRAM differs from the model"
        rate = size / (beats[-1] - beats[0] + 1)
        end_to_end = size / (done - fired)
        cocotb.log.info("scratchpad to DRAM: %.1f bytes per cycle from the first to the last write beat, %.1f "
                        "from the fire to the counter read at zero (no target)", rate, end_to_end)
        print(f"scratchpad to DRAM 64 KiB: {rate:.1f} B/cycle streaming, {end_to_end:.1f} B/cycle end to end "
              "(no target)")
        await env.settle()


@pyuvm.test()
class DramTransfersBackpressure(TransferTest):
    """DRAM to scratchpad, scratchpad to DRAM and DRAM to another tile at odd sizes and alignments, with
    random backpressure on every channel of the memory port."""

    memory_busy = 0.3

    async def body(self):
        env = self.env
        env.attach_remote_tile()
        await env.reset()
        await self.open_dram(cached=False)
        await self.open_remote_window()
        regions, control = await self.open_transfer_regions([1, 2])
        rng = random.Random(env.seed + 41)
        self.fill(UNCACHED_BASE, 0x4000, rng)
        await self.write(regions[0].base, bytes(rng.randrange(256) for _ in range(4096)))
        cases = [
            (1000, UNCACHED_BASE + 0x13, regions[0].base + 0x1005),
            (4096, UNCACHED_BASE + 0x1000, regions[1].base),
            (333, UNCACHED_BASE + 0x2FF0, regions[0].base + 0x1FF),
            (2000, regions[0].base + 0x21, UNCACHED_BASE + 0x3007),
            (777, regions[1].base + 0x100, UNCACHED_BASE + 0x8000),
            (1500, UNCACHED_BASE + 0x123, window(REMOTE_TILE) + 0x40F1),
        ]
        for slot, (size, source, dest) in enumerate(cases):
            transfer, _, _ = await self.run_transfer(control, slot, size, source, dest)
            if dest >> 39 == 0:
                await self.memory_quiet()
                assert env.memory.read(dest, size) == env.model.dram_bytes(dest, size), f"DRAM at {dest:#x}"
            elif tile_of(dest) == REMOTE_TILE:
                assert env.remote.read(dest, size) == env.model.dram_bytes(source, size)
                twice = [addr for addr, count in env.remote.landed.items() if count != 1]
                assert not twice and env.remote.acknowledged == size, "bytes landed more than once or not acknowledged"
            else:
                await self.read(dest, size)
        assert not env.remote.errors, env.remote.errors[:3]
        assert not env.network.violations, env.network.violations[:3]
        assert not env.network.format_violations, env.network.format_violations[:3]
        await env.settle()


@pyuvm.test()
class DramTransferReset(TransferTest):
    """A tile reset in mid-transfer, with DMA reads and writes outstanding and the memory running on; the
    same transfers afterwards get the right data."""

    memory_busy = 0.3

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(env.seed + 42)
        source = UNCACHED_BASE
        sink = UNCACHED_BASE + 0x10000
        self.fill(source, 0x4000, rng)
        self.fill(sink, 0x1000, rng)
        old = env.memory.read(sink, 0x1000)
        for round_index in range(2):
            await env.reset()
            await self.open_dram(cached=False)
            # the 16 KiB destination spans the first two way spans, the write source is the third
            regions, control = await self.open_transfer_regions([1, 2, 3])
            await self.write(regions[2].base, bytes(rng.randrange(256) for _ in range(0x1000)))
            written = env.model.local_bytes(regions[2].base, 0x1000)
            if round_index == 0:
                await self.counter(control + 64, -0x4000)
                await self.command(control, 0x4000, source, regions[0].base, control + 64)
                await self.counter(control + 192, -0x1000)
                await self.command(control + 128, 0x1000, regions[2].base, sink, control + 192)
                # at this seed a write burst is still taking data when the reset comes
                await ClockCycles(dut.clk_i, 90)
                reads_open = len(env.port.reads)
                writes_open = len(env.port.writes) + len(env.port.write_data)
                env.drive_reset(True)
                await ClockCycles(dut.clk_i, 4)
                env.reset_models()
                env.drive_reset(False)
                await env.wait_open()
                assert reads_open and writes_open, f"{reads_open} reads and {writes_open} writes open at the reset"
                await self.memory_quiet()
                # bytes of the cut transfer into DRAM are old or new, never anything else
                now = env.memory.read(sink, 0x1000)
                bad = [offset for offset in range(0x1000) if now[offset] not in (old[offset], written[offset])]
                assert not bad, f"{len(bad)} bytes of DRAM neither old nor written, first at {sink + bad[0]:#x}"
                env.model.load_dram(sink, now)
                continue
            await self.run_transfer(control, 0, 0x4000, source, regions[0].base)
            await self.run_transfer(control, 1, 0x1000, regions[2].base, sink)
            await self.memory_quiet()
            assert env.memory.read(sink, 0x1000) == written
            for offset in range(0, 0x4000, 0x1000):
                await self.read(regions[0].base + offset, 0x1000)
        cocotb.log.info("isolator discarded %d responses and closed bursts with %d zero-strobe beats",
                        env.memory.discarded, env.memory.zero_beats)
        await env.settle()


@pyuvm.test()
class DramTransferMemoryError(TransferTest):
    """A DRAM read answered SLVERR in mid-transfer: failure acknowledgment, a log entry, and the failed
    part not credited."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_dram(cached=False)
        regions, control = await self.open_transfer_regions([1, 2])
        rng = random.Random(env.seed + 43)
        size = 0x4000
        source = UNCACHED_BASE
        self.fill(source, size, rng)
        failed = (0x1000, 0x1000)
        env.memory.faults.append(MemoryFault(source + failed[0], source + failed[0] + failed[1], SLVERR))
        counter_line = control + 64
        await self.counter(counter_line, -size)
        transfer = await self.command(control, size, source, regions[0].base, counter_line)
        await self.wait_counter(counter_line, -failed[1], limit=4000 + size // 4)
        await ClockCycles(env.dut.clk_i, 500)
        env.model.finish_transfer(transfer, failed=[failed])
        for line in range(regions[0].base + failed[0], regions[0].base + failed[0] + failed[1], LINE_BYTES):
            env.model.volatile.add(line)
        await self.read(counter_line, 64)
        alias, _ = await self.load_word(counter_line | ALIAS)
        assert alias >> 6 & 1, "the counter's sticky error is not set by the failure acknowledgment"
        await self.read(regions[0].base, failed[0])
        await self.read(regions[0].base + sum(failed), size - sum(failed))
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        assert status & ((1 << ERR_LOCAL_ACCESS) | (1 << ERR_POISON)), f"nothing logged, ERR_STATUS {status:#x}"
        await env.settle()
