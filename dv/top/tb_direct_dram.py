import logging
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.cached import line_of
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    ERR_POISON,
    ERR_REMOTE_ACCESS,
    KIND_NONCACHEABLE,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.tile import Region, region_for
from dv.net.link import LinkPins, NetworkDriver
from dv.net.network import Network
from dv.net.packet import OP_ACK, OP_WRITE, Header

from .env import TILE_ID, window
from .link_env import PeerTile
from .memory import DMA_IDS, MemorySide
from .tb_cache_memory import UNCACHED_BASE, MemoryEnv, TransferTest
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES

PEER = 9
PEER_INDEX = 22
OTHER_DOMAIN = 7
RECONF_START = 1
RECONF_UNLOCK = 1 << 1
BURST_BYTES = 512
ROW = 32


def words(*values):
    return b"".join((value & (2**64 - 1)).to_bytes(8, "little") for value in values)


def burst_of(source, offset):
    """Transfer offsets of the DRAM burst that reads the source byte at offset: bursts end at 512-byte
    boundaries of the source."""
    start = source + offset
    block = start - start % BURST_BYTES
    return max(block, source) - source, block + BURST_BYTES - source


# ENVIRONMENT


class DirectEnv(MemoryEnv):
    """The cache top with its memory and one peer tile that sends packets and keeps what it receives."""

    memory_latency = 150

    def build_phase(self):
        super().build_phase()
        self.peer = None

    def make_memory(self):
        return MemorySide(self.dut, latency=self.memory_latency, busy=self.memory_busy, seed=self.seed,
                          log=self.log)

    def attach_peer(self):
        """Before the first reset."""
        log = logging.getLogger("cocotb.network")
        log.setLevel(logging.WARNING)
        self.network = Network([TILE_ID], latency=10, seed=self.seed, log=log)
        self.peer = PeerTile(logging.getLogger("cocotb.peer"))
        self.network.attach_model(PEER, self.peer)
        NetworkDriver(self.dut.clk_i, {TILE_ID: LinkPins(self.dut, "")}, self.network).start()


class DirectTest(TransferTest):
    """DRAM source to the own tile's scratchpad, with the rest of the tile touching the same state."""

    memory_latency = 150
    peer = False

    def build_phase(self):
        DirectEnv.memory_busy = self.memory_busy
        DirectEnv.memory_latency = self.memory_latency
        self.env = DirectEnv("env", self)

    async def setup(self, ways=(1, 2)):
        env = self.env
        if self.peer:
            env.attach_peer()
        await env.reset()
        await self.open_dram(cached=False)
        if self.peer:
            await env.regs.program(PEER_INDEX, Region(1, KIND_NONCACHEABLE, 32, window(PEER), 0, DOMAIN, 1, 1))
            await env.regs.commit(PEER_INDEX)
        return await self.open_transfer_regions(list(ways))

    async def fire(self, line, size, source, dest, ack):
        """A command fired by one 32-byte store; returns the model's checked transfer, not begun."""
        env = self.env
        await self.store_word(line | ALIAS, ST_COMMAND)
        fired = len(env.model.commands)
        answer = await self.write(line, words(size, source, dest, ack))
        assert answer.resp == OKAY and len(env.model.commands) == fired + 1
        return env.model.check_transfer(env.model.commands[-1])

    def dram_bursts_open(self, since):
        return [item for item in self.env.port.dma_reads(since) if len(item.data_cycles) <= item.length]

    async def raw_rows(self, addr, nbytes):
        """The bytes as the core reads them; the caller has left their lines out of the model's checks."""
        answer = await self.read(addr, nbytes)
        assert answer.resp == OKAY, f"read of {addr:#x} answered {answer.resp}"
        return answer.data

    async def check_refused(self, counter_line, size, logged):
        """Bursts that all failed: the counter still at -size with its sticky error, and a remote access error
        logged at one of the logged addresses."""
        env = self.env
        value, _ = await self.load_word(counter_line)
        alias, _ = await self.load_word(counter_line | ALIAS)
        assert value == -size & (2**64 - 1), f"counter {value:#x}: a refused burst added"
        assert alias >> 6 & 1, "sticky error not set by the refused bursts"
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        assert status >> ERR_REMOTE_ACCESS & 1, f"no remote access error logged, ERR_STATUS {status:#x}"
        low = await env.regs.read(reg.err_addr_lo(ERR_REMOTE_ACCESS), check=False)
        assert low in {addr & 0xFFFFFFFF for addr in logged}, f"remote access error logged at {low:#x}"

    async def quiet(self):
        await self.memory_quiet()
        await ClockCycles(self.env.dut.clk_i, 200)


# RESET


@pyuvm.test()
class DirectResetMidTransfer(DirectTest):
    """A reset of the tile while DRAM bursts of a transfer into the own scratchpad are open. After the walk
    every line is INVALID, so the counter is made again from a zeroed line. The same transfer fired again
    brings the counter exactly to zero and leaves it there: no add of an old burst reaches it."""

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(env.seed + 70)
        size = 0x2000
        source = UNCACHED_BASE + 0x4000
        self.fill(source, size, rng)
        regions, control = await self.setup()
        counter_line = control + 64
        await self.counter(counter_line, -size)
        fire = env.port.cycle
        await self.command(control, size, source, regions[0].base, counter_line)
        for _ in range(4000):
            beats = [cycle for cycle, ident, _ in env.port.r_beats if ident in DMA_IDS and cycle >= fire]
            if len(beats) >= 40:
                break
            await RisingEdge(dut.clk_i)
        assert self.dram_bursts_open(fire), "no DRAM burst open at the reset"
        env.drive_reset(True)
        await ClockCycles(dut.clk_i, 4)
        env.reset_models()
        env.drive_reset(False)
        await env.wait_open()

        await self.open_dram(cached=False)
        regions, control = await self.open_transfer_regions([1, 2])
        await self.read(counter_line, 64)
        await self.read(counter_line | ALIAS, 8, size=3)
        await self.run_transfer(control, 0, size, source, regions[0].base)
        await self.quiet()
        value, _ = await self.load_word(counter_line)
        assert value == 0, f"counter {value:#x} after it read zero: an add came after the reset"
        alias, _ = await self.load_word(counter_line | ALIAS)
        assert not alias >> 6 & 1, "sticky error set with no failure"
        for offset in range(0, size, WAY_BYTES // 2):
            await self.read(regions[0].base + offset, WAY_BYTES // 2)
        assert env.port.discarded, "no response of an old burst reached the isolator"
        await env.settle()


# MEMORY ERROR


@pyuvm.test()
class DirectMemoryErrorInBurst(DirectTest):
    """One source row answered SLVERR inside a burst, source and destination not agreeing in bits [4:0]. The
    failed row's destination bytes keep their old value, every other byte lands, the burst that holds the
    row adds nothing, the sticky error is set, and the memory error is logged once as a local access error
    at the burst's first row. No POISON entry is made."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 71)
        size = 0xFA0
        source = UNCACHED_BASE + 0x8013
        regions, control = await self.setup()
        dest = regions[0].base + 0x105
        self.fill(source, size, rng)
        await self.write(regions[0].base, rng.randbytes(WAY_BYTES // 2))
        bad_row = (source + 0x620) & ~(ROW - 1)
        env.memory.set_errors(bad_row, bad_row + ROW, SLVERR)
        failed_start = max(bad_row, source) - source
        failed = (failed_start, bad_row + ROW - source - failed_start)
        burst = burst_of(source, failed_start)
        credited = size - (burst[1] - burst[0])
        counter_line = control + 64
        await self.counter(counter_line, -size)
        transfer = await self.command(control, size, source, dest, counter_line)
        await self.wait_counter(counter_line, credited - size, limit=4000 + size // 4)
        await self.quiet()
        env.model.finish_transfer(transfer, failed=[failed], credited=credited)
        await self.read(counter_line, 64)
        alias, _ = await self.load_word(counter_line | ALIAS)
        assert alias >> 6 & 1, "the counter's sticky error is not set by the failed burst"
        await self.read(regions[0].base, WAY_BYTES // 2)
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        assert status >> ERR_LOCAL_ACCESS & 1, f"memory error not logged, ERR_STATUS {status:#x}"
        low = await env.regs.read(reg.err_addr_lo(ERR_LOCAL_ACCESS), check=False)
        high = await env.regs.read(reg.err_addr_hi(ERR_LOCAL_ACCESS), check=False)
        count = await env.regs.read(reg.err_count(ERR_LOCAL_ACCESS), check=False)
        logged = high << 32 | low
        first_row = (source + burst[0]) & ~(ROW - 1)
        assert logged == first_row, f"memory error logged at {logged:#x}, the burst's first row is {first_row:#x}"
        assert count == 1, f"{count} local access errors for one failed burst"
        assert not status >> ERR_POISON & 1, "POISON logged though no packet exists"
        await env.settle()


# CORE STORES AND NETWORK WRITES ON THE DESTINATION


class SharedRows(DirectTest):
    """Another agent writes whole destination rows while the transfer lands. Every byte of such a row ends
    as the agent's or the DRAM's, every other byte as the DRAM's, and the counter reaches zero."""

    size = 0x1000
    source_offset = 0x40
    dest_offset = 0x50  # bits [4:0] differ, so destination rows take two ops
    rows = 24

    async def write_rows(self, rows, rng):
        raise NotImplementedError

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 72)
        regions, control = await self.setup()
        source = UNCACHED_BASE + self.source_offset
        dest = regions[0].base + self.dest_offset
        self.fill(source, self.size, rng)
        first_row = dest - dest % ROW
        row_count = (dest + self.size - first_row + ROW - 1) // ROW
        rows = sorted(rng.sample(range(1, row_count - 1), self.rows))
        counter_line = control + 64
        await self.counter(counter_line, -self.size)
        transfer = await self.command(control, self.size, source, dest, counter_line)
        written = await self.write_rows([first_row + ROW * index for index in rows], rng)
        await self.wait_counter(counter_line, 0, limit=8000)
        await self.quiet()
        seen = await self.raw_rows(first_row, row_count * ROW)
        dram = env.model.dram_bytes(source, self.size)
        other = {}
        for row, data in written.items():
            for lane in range(ROW):
                other[row + lane] = data[lane]
        wrong = []
        for index, value in enumerate(seen):
            addr = first_row + index
            expected = {dram[addr - dest]} if dest <= addr < dest + self.size else set()
            if addr in other:
                expected.add(other[addr])
            if expected and value not in expected:
                wrong.append(addr)
        assert not wrong, f"{len(wrong)} bytes neither the DRAM's nor the other agent's, first at {wrong[0]:#x}"
        env.model.finish_transfer(transfer)
        start = dest - first_row
        env.model.store_local(dest, seen[start : start + self.size])
        await self.read(first_row, row_count * ROW)
        alias, _ = await self.load_word(counter_line | ALIAS)
        assert not alias >> 6 & 1, "sticky error set with no failure"
        await env.settle()


@pyuvm.test()
class DirectCoreStoreSameRows(SharedRows):
    async def write_rows(self, rows, rng):
        env = self.env
        await ClockCycles(env.dut.clk_i, self.memory_latency - 20)
        written = {}
        events = []
        for row in rows:
            written[row] = rng.randbytes(ROW)
            events.append(self.issue_write(row, written[row], ident=rng.randrange(8)))
            await ClockCycles(env.dut.clk_i, rng.randrange(2, 12))
        for event in events:
            await env.wait_for(event, "core store to a destination row")
            assert event.data.resp == OKAY
        return written


@pyuvm.test()
class DirectNetworkWriteSameRows(SharedRows):
    peer = True

    async def write_rows(self, rows, rng):
        env = self.env
        written = {}
        ack_line = self.ack_line
        await self.counter(ack_line, -ROW * len(rows))
        env.model.volatile.add(ack_line)
        await ClockCycles(env.dut.clk_i, self.memory_latency - 60)
        for row in rows:
            written[row] = rng.randbytes(ROW)
            header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_WRITE, length=ROW - 1, domain=DOMAIN,
                            target=row, ack_addr=ack_line)
            env.peer.send(header, written[row])
            await ClockCycles(env.dut.clk_i, rng.randrange(2, 12))
        await self.wait_counter(ack_line, 0, limit=8000)
        env.model.volatile.discard(ack_line)
        env.model.ack_add(ack_line, env.model.regions.lookup(ack_line)[1].way, ROW * len(rows))
        await self.read(ack_line, 64)
        return written

    async def setup(self, ways=(1, 2)):
        regions, control = await super().setup(ways)
        self.ack_line = control + 192
        return regions, control


# ACKNOWLEDGMENTS ON ONE COUNTER


@pyuvm.test()
class DirectAddsAndNetworkAcks(DirectTest):
    """ACKs from a peer land on the ack counter while the bursts add to it. The counter reaches zero exactly
    once, so exactly one notification reaches the peer."""

    peer = True

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 73)
        size = 0x1800
        acks = [64, 96, 32, 256, 8, 128]
        regions, control = await self.setup()
        source = UNCACHED_BASE + 0x10000
        self.fill(source, size, rng)
        counter_line = control + 64
        notify = window(PEER) + 0x300
        await self.counter(counter_line, -(size + sum(acks)))
        await self.write(counter_line + 16, words(0x5EED_0001))
        await self.write(counter_line + 32, words(notify, 0, 0, 0))
        counter_way = env.model.regions.lookup(counter_line)[1].way
        transfer = await self.command(control, size, source, regions[0].base, counter_line)
        await ClockCycles(env.dut.clk_i, self.memory_latency - 30)
        for nbytes in acks:
            header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_ACK, length=nbytes - 1, domain=DOMAIN,
                            target=counter_line)
            env.peer.send(header)
            env.model.ack_add(counter_line, counter_way, nbytes)
            await ClockCycles(env.dut.clk_i, rng.randrange(20, 80))
        await self.wait_counter(counter_line, 0, limit=8000)
        env.model.finish_transfer(transfer)
        await self.quiet()
        await self.read(counter_line, 64)
        notifications = [packet for packet in env.peer.received
                         if packet.header.opcode == OP_WRITE and packet.header.target == notify]
        assert len(notifications) == 1, f"{len(notifications)} notifications for one zero crossing"
        assert notifications[0].payload()[0] == words(0x5EED_0001)
        for offset in range(0, size, WAY_BYTES // 2):
            await self.read(regions[0].base + offset, WAY_BYTES // 2)
        await env.settle()


# COUNTER LINE CONVERTED


@pyuvm.test()
class DirectCounterConverted(DirectTest):
    """The ack counter becomes a SCRATCHPAD line before the first burst has data. The bursts' adds meet a
    line other than COUNTER and change nothing, and nothing is logged. The data lands."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 74)
        size = 0x1000
        regions, control = await self.setup()
        source = UNCACHED_BASE + 0x20000
        self.fill(source, size, rng)
        counter_line = control + 64
        await self.counter(counter_line, -size)
        transfer = await self.command(control, size, source, regions[0].base, counter_line)
        answer = await self.store_word(counter_line | ALIAS, ST_SCRATCHPAD)
        assert answer.resp == OKAY
        assert self.dram_bursts_open(self.fire_cycle), "the transfer's bursts ended before the conversion"
        last = regions[0].base + size - ROW
        dram_last = env.model.dram_bytes(source + size - ROW, ROW)
        for _ in range(200):
            if await self.raw_rows(last, ROW) == dram_last:
                break
            await ClockCycles(env.dut.clk_i, 20)
        await self.quiet()
        # the adds met a SCRATCHPAD line, so the model credits nothing
        env.model.volatile.discard(line_of(counter_line))
        transfer.ack = 0
        env.model.finish_transfer(transfer)
        await self.read(counter_line, 64)
        await self.read(counter_line | ALIAS, 8, size=3)
        for offset in range(0, size, WAY_BYTES // 2):
            await self.read(regions[0].base + offset, WAY_BYTES // 2)
        await env.regs.read(reg.ERR_STATUS)
        await self.store_word(counter_line | ALIAS, ST_COUNTER)
        await self.read(counter_line, 64)
        await env.settle()


# DESTINATION CLOSED TO PACKETS


@pyuvm.test()
class DirectDeniedDestination(DirectTest):
    """A destination region that the owner may write locally but not remotely. The fire check passes, every
    burst's lookup fails, nothing is written, no burst adds, the sticky error is set, and a remote access
    error is logged at the destination of a burst's first byte."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 78)
        size = 0x300
        regions, control = await self.setup(ways=(1,))
        closed = region_for(window() + 0x4000, 10, 2, DOMAIN, 1, 1, 1, 0)
        await env.make_scratchpad(28, closed)
        env.require_locked(closed)
        source = UNCACHED_BASE + 0x60000
        self.fill(source, size, rng)
        dest = closed.base + 0x20
        counter_line = control + 64
        await self.counter(counter_line, -size)
        await self.command(control, size, source, dest, counter_line)
        await self.quiet()
        await ClockCycles(env.dut.clk_i, 400)
        for line in range(line_of(dest), dest + size, 64):
            env.model.volatile.discard(line)
        await self.read(closed.base, 1024)
        await self.check_refused(counter_line, size, {dest + offset for offset in (0, burst_of(source, 0)[1])})
        await env.settle()


# QUEUE DESCRIPTOR AS DESTINATION


@pyuvm.test()
class DirectQueueDescriptorRow(DirectTest):
    """A burst whose destination is row 1 of a QUEUE descriptor. The direct path refuses every row of a
    descriptor, so the burst adds nothing and sets the sticky error, and a remote access error is logged at
    the destination. The model reads no QUEUE line in this release, so the row itself is not read back."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 77)
        regions, control = await self.setup()
        source = UNCACHED_BASE + 0x50000
        self.fill(source, ROW, rng)
        descriptor = regions[0].base + 0x400
        answer = await self.store_word(descriptor | ALIAS, ST_QUEUE)
        assert answer.resp == OKAY
        counter_line = control + 64
        await self.counter(counter_line, -ROW)
        await self.command(control, ROW, source, descriptor + ROW, counter_line)
        await self.quiet()
        await ClockCycles(env.dut.clk_i, 400)
        await self.check_refused(counter_line, ROW, {descriptor + ROW})
        await env.settle()


# ACK ADDRESS ON ANOTHER TILE


@pyuvm.test()
class DirectAckOnAnotherTile(DirectTest):
    """A DRAM source to the own tile with its ack counter on another tile. The checks at the fire accept it,
    so the ack tile must receive acknowledgments of exactly the transfer's size, or the command must be
    refused and logged."""

    peer = True

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 75)
        size = 0x400
        regions, control = await self.setup()
        source = UNCACHED_BASE + 0x30000
        self.fill(source, size, rng)
        ack = window(PEER) + 0x40
        transfer = await self.fire(control, size, source, regions[0].base, ack)
        env.model.begin_transfer(transfer)
        for _ in range(4000):
            acked = sum(packet.header.nbytes for packet in env.peer.received if packet.header.opcode == OP_ACK)
            if acked >= size:
                break
            await RisingEdge(env.dut.clk_i)
        await self.quiet()
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        refused = status >> ERR_COMMAND_REFUSED & 1
        acks = [packet.header for packet in env.peer.received if packet.header.opcode == OP_ACK]
        acked = sum(header.nbytes for header in acks if not header.failure)
        cocotb.log.info("ack tile got %d ACKs for %d bytes, ERR_STATUS %#x", len(acks), acked, status)
        assert refused or (acked == size and all(header.target == ack for header in acks)), (
            f"accepted transfer of {size} bytes acknowledged {acked} bytes to its ack tile, ERR_STATUS {status:#x}")
        if not refused:
            env.model.finish_transfer(transfer)
            await self.read(regions[0].base, size)
        await env.settle()


# DESTINATION REGION GIVEN TO ANOTHER DOMAIN


@pyuvm.test()
class DirectRegionReassigned(DirectTest):
    """The destination region is unlocked while the transfer's bursts wait for DRAM, and its way and sets are
    locked again for a region of another owner domain. The lock zeroes the lines, and bytes of the first
    owner's transfer must not land in the other domain's region."""

    memory_latency = 1000

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 76)
        size = 0x400
        regions, control = await self.setup(ways=(1,))
        source = UNCACHED_BASE + 0x40000
        self.fill(source, size, rng)
        dest_region = await self.open_remote_scratchpad(28, 0x4000, 2, size_log2=10)
        counter_line = control + 64
        await self.counter(counter_line, -size)
        fire = env.port.cycle
        transfer = await self.fire(control, size, source, dest_region.base, counter_line)
        assert not transfer.refused, transfer.reason
        env.model.volatile.add(line_of(counter_line))
        for _ in range(200):
            if env.port.dma_reads(fire):
                break
            await RisingEdge(env.dut.clk_i)
        assert env.port.dma_reads(fire), "no DRAM burst asked for"

        # The register model has no unlock walk. The lock that follows overwrites the entry and zeroes the
        # lines, which is the model's state after both walks, so the unlock goes round the model.
        await env.regs.master.write(reg.RECONF_CONTROL, 28 << 8 | RECONF_UNLOCK | RECONF_START)
        await self.reconf_done()
        other = region_for(dest_region.base, 10, 2, OTHER_DOMAIN, 1, 1, 1, 1)
        await env.make_scratchpad(28, other)
        env.require_locked(other)
        assert self.dram_bursts_open(fire), "the bursts had their data before the region changed hands"
        await self.quiet()
        await ClockCycles(env.dut.clk_i, 400)
        seen = await self.read(other.base, size, domain=OTHER_DOMAIN)
        assert seen.resp == OKAY
        await env.settle()

    async def reconf_done(self):
        regs = self.env.regs
        for _ in range(5000):
            status = await regs.read(reg.RECONF_STATUS, check=False)
            if not status & reg.COMMAND_BUSY:
                break
        assert status & reg.COMMAND_DONE, f"unlock ended with RECONF_STATUS {status:#x}"
