import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    ERR_REMOTE_ACCESS,
    ERR_STALE_REPLY,
    ID_VALUE,
    KIND_CACHEABLE,
    KIND_NONCACHEABLE,
    NUM_WAYS,
    OKAY,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.spm import SpmTileModel
from dv.model.tile import Region, region_for
from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, OP_WRITE, Header, tile_of
from dv.net.packet import window as tile_window

from .env import MEMORY_LATENCY, SETS, TILE_ID, last_flit_cycle, send_held, window
from .link_env import MEMORY_TILE, LinkTest, LinkTopEnv
from .tb_cache_top import ALIAS, DOMAIN, AliasQueueCodeSeven, CoreTest, RandomTraffic, SlotsExhaustedAtBeat

WAY_BYTES = SETS * 64
WAY_LOG2 = WAY_BYTES.bit_length() - 1
INCARNATION = 0x21
DRAM_BASE = 0x1000_0000
DRAM_CACHEABLE = 0x2000_0000
STREAM_NETWORK_LATENCY = 20
PACKET_BYTES = 256
HANDOVER_INDEX = 20
HANDOVER_WAY = 6
HANDOVER_LOG2 = 10
HANDOVER_PEER = 9
HANDOVER_DOMAIN = 7
HANDOVER_STALL = 1500
RECOMMIT_INDEX = 3
RECOMMIT_WAYS = (2, 5)
RECOMMIT_BASE = 0x4000


class SpmEnv(LinkTopEnv):
    model_class = SpmTileModel
    memory_port = False


class SpmTest(LinkTest, CoreTest):
    env_class = SpmEnv

    async def open_ways(self, ways=range(NUM_WAYS), remote=1):
        """One region per way, way w at w spans into the window: the whole array."""
        regions = []
        for way in ways:
            region = region_for(window() + way * WAY_BYTES, WAY_LOG2, way, DOMAIN, 1, 1, remote, remote)
            await self.env.make_scratchpad(way, region)
            self.env.require_locked(region)
            regions.append(region)
        return regions

    async def word_of(self, addr):
        value, resp = await self.load_word(addr)
        assert resp == OKAY
        return value


@pyuvm.test()
class SpmBringUp(SpmTest):
    """After the zero walk all 512 KiB are zeroed SCRATCHPAD lines, in every way; any line can become an event
    line and back; registers and credits as after reset."""

    async def body(self):
        env = self.env
        await env.reset()
        regs = env.regs
        assert await regs.read(reg.ID) == ID_VALUE
        assert await regs.read(reg.TILE) == TILE_ID
        status = await regs.read(reg.STATUS)
        assert status & reg.STATUS_SPM_BUILD and not status & (reg.STATUS_RECONF_PRESENT | reg.STATUS_MAINT_PRESENT)
        await ClockCycles(env.dut.clk_i, 20)
        assert env.monitor.credits == [8, 8], f"credits returned after the walk: {env.monitor.credits}"
        regions = await self.open_ways()
        env.backpressure(0.2)
        # every byte, 4 KiB bursts with up to eight in flight
        events = []
        for region in regions:
            for offset in range(0, WAY_BYTES, 4096):
                events.append(self.issue_read(region.base + offset, 4096, ident=len(events) % 8))
                if len(events) >= 8:
                    await env.wait_for(events.pop(0), "read of the array")
        for event in events:
            await env.wait_for(event, "read of the array")
        env.no_backpressure()
        rng = random.Random(env.seed + 41)
        # line states: the first, last and random lines of every way read SCRATCHPAD at the alias
        for region in regions:
            lines = [0, WAY_BYTES - 64] + [64 * rng.randrange(SETS) for _ in range(24)]
            events = [self.issue_read((region.base + offset) | ALIAS, 8, ident=index % 8, size=3)
                      for index, offset in enumerate(lines)]
            for event in events:
                await env.wait_for(event, "alias read")
        # each way holds event lines too
        for region in regions:
            line = region.base + 64 * rng.randrange(SETS - 2)
            for state in (ST_COMMAND, ST_COUNTER, ST_QUEUE, ST_SCRATCHPAD):
                answer = await self.store_word(line | ALIAS, state)
                assert answer.resp == OKAY, f"state {state} at {line:#x}: {answer.resp}"
                await self.read(line | ALIAS, 8, size=3)
            await self.read(line, 64)
        assert env.monitor.noc_out_flits == 0
        await env.settle()


@pyuvm.test()
class SpmAbsentUnits(SpmTest):
    """Reconfiguration and maintenance are refused in the spm build and STATUS says they are absent; their
    registers still answer as the map gives them; MEMORY_TILE is read and written."""

    async def body(self):
        env = self.env
        await env.reset()
        regs = env.regs
        await regs.read(reg.STATUS)
        legal = region_for(window() + 3 * WAY_BYTES, WAY_LOG2, 3, DOMAIN)
        await regs.program(9, legal)
        for control in ((9 << 8) | 1, (9 << 8) | 3):
            await regs.write(reg.RECONF_CONTROL, control)
            await ClockCycles(env.dut.clk_i, 4)
            await regs.read(reg.RECONF_STATUS)
            await regs.read(reg.RECONF_CONTROL)
            await regs.read(reg.STATUS)
        await regs.read(reg.ART_ACTIVE_CTL)
        await regs.write(reg.MAINT_ADDR_LO, 0x12345678)
        await regs.write(reg.MAINT_ADDR_HI, 0x9A)
        for control in (0x3 | 0x4, 0x1, 0x9 | (5 << 8)):
            await regs.write(reg.MAINT_CONTROL, control)
            await ClockCycles(env.dut.clk_i, 4)
            await regs.read(reg.MAINT_STATUS)
            await regs.read(reg.MAINT_CONTROL)
        for offset in (reg.MAINT_ADDR_LO, reg.MAINT_ADDR_HI):
            await regs.read(offset)
        await regs.write(reg.MEMORY_TILE, 0xFF)
        await regs.read(reg.MEMORY_TILE)
        # a region named by the refused start is untouched, and a commit makes it usable at once
        await regs.commit(9)
        await self.write(legal.base + 0x40, bytes(range(32)))
        await self.read(legal.base, 128)
        await regs.read(reg.ERR_STATUS)
        await env.settle()


@pyuvm.test()
class SpmStartsRefused(SpmTest):
    """RC-18 in the spm build: every start of a reconfiguration or maintenance command, legal in the cache build
    or not, reads REFUSED with BUSY and DONE clear from the first read after it, and STATUS never shows a walk
    busy. An abort changes nothing."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        await regs.program(9, region_for(window() + 3 * WAY_BYTES, WAY_LOG2, 3, DOMAIN))
        await regs.write(reg.MAINT_ADDR_LO, 0x40)
        starts = [(reg.RECONF_CONTROL, reg.RECONF_STATUS, control) for control in (9 << 8 | 1, 9 << 8 | 3, 1)]
        starts += [(reg.MAINT_CONTROL, reg.MAINT_STATUS, control) for control in (0x3, 0x7, 0x1, 0xF | 2 << 8)]
        for control_offset, status_offset, control in starts:
            await regs.write(control_offset, control)
            for _ in range(3):
                assert await regs.read(status_offset) == reg.COMMAND_REFUSED
                await regs.read(reg.STATUS)
        await regs.write(reg.RECONF_CONTROL, reg.RECONF_ABORT)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_REFUSED
        await regs.read(reg.ART_ACTIVE_CTL)
        await env.settle()


class SpmRandom(SpmTest, RandomTraffic):
    """Scratchpad and counter traffic of every burst kind, random R and B ready, against the model."""


@pyuvm.test()
class SpmRandomShort(SpmRandom):
    operations = 500


@pyuvm.test()
class SpmRandomLong(SpmRandom):
    operations = 20000
    watchdog_cycles = 3000000


@pyuvm.test()
class SpmAliasQueueCodeSeven(SpmTest, AliasQueueCodeSeven):
    """AliasQueueCodeSeven in the spm build, where one way spans the 32 KiB."""


@pyuvm.test()
class SpmSlotsExhaustedAtBeat(SpmTest, SlotsExhaustedAtBeat):
    """SlotsExhaustedAtBeat in the spm build."""


@pyuvm.test()
class SpmEventLines(SpmTest):
    """Command buffers whose RDMA loops back through the own tile, acknowledgments into a counter, zero
    crossings that notify a peer and an own-tile address; ACKs from a peer, failure and stale ACKs."""

    async def body(self):
        env = self.env
        await env.reset()
        await env.regs.write(reg.INCARNATION, INCARNATION)
        (region,) = await self.open_ways([2])
        base = region.base
        peer_space = Region(1, KIND_NONCACHEABLE, 32, tile_window(9), 0, DOMAIN, 1, 1, 0, 0)
        await env.regs.program(20, peer_space)
        await env.regs.commit(20)
        rng = random.Random(env.seed + 5)
        source = base + 0x1003
        command = base + 0x6000
        counter = base + 0x7000
        notified = base + 0x7F00
        await self.write(source, bytes(rng.randrange(256) for _ in range(2000)))
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(counter | ALIAS, ST_COUNTER)
        await self.store_word(counter + 16, 0x5EED_0001)
        await self.write(counter + 32, (tile_window(9) + 0x800).to_bytes(8, "little")
                         + notified.to_bytes(8, "little"), size=3)

        # two transfers, arguments stored in reverse order, then one stored again after the fire
        for size, dest in ((1000, base + 0x3005), (777, base + 0x4100)):
            await self.store_word(counter + 8, -size)
            self.unsettle_transfer(dest, size, counter, notified)
            await self.store_word(command + 24, counter)
            await self.store_word(command + 16, dest)
            await self.store_word(command + 8, source)
            await self.read(command | ALIAS, 8, size=3)
            await self.store_word(command, size)
            await self.read(command | ALIAS, 8, size=3)
            await self.settle_transfer(dest, size, counter, notified)
        await self.store_word(command + 8, source + 64)
        await self.read(command | ALIAS, 8, size=3)
        await self.read(command, 64)

        # a command of size 0 is refused: nothing is sent and the counter keeps its value
        await self.store_word(command, 0)
        await self.store_word(command + 16, base + 0x5000)
        await self.store_word(command + 24, counter)
        await ClockCycles(env.dut.clk_i, 40)
        await self.read(counter, 8, size=3)
        await env.regs.read(reg.ERR_STATUS)
        await env.regs.read(reg.err_count(ERR_COMMAND_REFUSED))
        await env.regs.write(reg.ERR_STATUS, 0xFFF)

        # ACKs from a peer: adds, a crossing that notifies, a failure ACK marks the sticky bit, a stale one is dropped
        await self.store_word(counter + 8, -96)
        for length, failure, stamp in ((64, 0, INCARNATION), (16, 1, INCARNATION), (8, 0, INCARNATION ^ 1),
                                       (32, 0, INCARNATION)):
            header = Header(dest_tile=TILE_ID, source_tile=10, opcode=OP_ACK, length=length - 1, domain=DOMAIN,
                            target=counter, incarnation=stamp, failure=failure, error=failure)
            env.scoreboard.unsettle(counter | ALIAS, 8)
            env.scoreboard.unsettle(counter, 8)
            env.send(header)
            await ClockCycles(env.dut.clk_i, 30)
            await env.poll_until_model(counter | ALIAS, 8, size=3)
            await env.poll_until_model(counter, 8, size=3)
        await self.check_error_log(ERR_STALE_REPLY, addr=counter)
        await env.check_sent()

        # core adds that cross zero notify as well
        await self.store_word(counter + 40, 0)
        for amount in (5, -5, 7, -3, -4):
            await self.store_word(counter, amount)
        await self.read(counter, 64)
        await env.check_sent()
        await env.settle()

    def unsettle_transfer(self, dest, size, counter, notified):
        board = self.env.scoreboard
        board.unsettle(dest, size)
        board.unsettle(counter, 8)
        board.unsettle(notified, 8)

    async def settle_transfer(self, dest, size, counter, notified):
        env = self.env
        await env.poll_until_model(counter, 8, size=3, limit=400)
        env.scoreboard.settle(dest)
        env.scoreboard.settle(notified)
        await self.read(dest, size)
        await self.read(notified, 8, size=3)
        await self.read(counter | ALIAS, 8, size=3)
        await env.check_sent()


@pyuvm.test()
class SpmCounterLineRecommitted(SpmTest):
    """TOP-SPM-RECOMMIT, interface specification, Region table: in the spm build regions name which way holds
    which part of the window, so an entry committed again with another way names other lines at the same
    addresses. A COUNTER line of the first way keeps its slot and value while the same address in the second
    way, a SCRATCHPAD line, becomes COUNTER with a slot of its own. Naming the first way again finds its
    counter unchanged, and a slot freed on either side is the next one taken."""

    async def body(self):
        env = self.env
        await env.reset()
        first, second = (region_for(window() + RECOMMIT_BASE, 12, way, DOMAIN) for way in RECOMMIT_WAYS)
        counter = first.base + 0x140
        other = first.base + 0x1C0
        await env.make_scratchpad(RECOMMIT_INDEX, first)
        env.require_locked(first)
        await self.claim(counter, 0)
        # a COUNTER line made COUNTER again keeps its slot
        await self.claim(counter, 0)
        await self.store_word(counter + 8, 100)
        await self.store_word(counter, -30)
        assert await self.word_of(counter) == 70

        # the same address in the second way
        await env.make_scratchpad(RECOMMIT_INDEX, second)
        assert await self.word_of(counter | ALIAS) == ST_SCRATCHPAD << 24
        await self.read(counter, 64)
        await self.claim(counter, 1)
        await self.store_word(counter + 8, 7)
        assert await self.word_of(counter) == 7

        # the first way again: slot and value kept; its line leaves COUNTER, freeing slot 0, and comes back
        await env.make_scratchpad(RECOMMIT_INDEX, first)
        assert await self.word_of(counter | ALIAS) == ST_COUNTER << 24
        assert await self.word_of(counter) == 70
        await self.store_word(counter | ALIAS, ST_SCRATCHPAD)
        await self.claim(counter, 0)
        assert await self.word_of(counter) == 0
        await self.claim(other, 2)

        # the second way still holds slot 1 until its line leaves COUNTER
        await env.make_scratchpad(RECOMMIT_INDEX, second)
        assert await self.word_of(counter | ALIAS) == ST_COUNTER << 24 | 1
        assert await self.word_of(counter) == 7
        await self.store_word(counter | ALIAS, ST_SCRATCHPAD)
        await self.claim(other, 1)
        await self.read(first.base, 0x200)
        await env.settle()

    async def claim(self, line, slot):
        """A line made COUNTER, which takes the lowest free slot."""
        answer = await self.store_word(line | ALIAS, ST_COUNTER)
        assert answer.resp == OKAY, f"COUNTER at {line:#x}: {answer.resp}"
        assert await self.word_of(line | ALIAS) == ST_COUNTER << 24 | slot


@pyuvm.test()
class SpmResetInTraffic(SpmTest):
    """Reset while core bursts, a loopback transfer and peer packets are in flight; every port takes an access
    in the first cycle it opens after the walk; everything reads zero again."""

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset()
        regions = await self.open_ways([4, 5], remote=1)
        rng = random.Random(env.seed + 77)
        command = regions[1].base + 0x40
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.write(regions[0].base, bytes(rng.randrange(256) for _ in range(4096)))
        env.backpressure(0.3)
        # the transfer lands at 0x1000 and the peer's packets at 0x4000 of the second region, which the core
        # reads only at 0x2000 to 0x3000
        for _ in range(16):
            offset = rng.randrange(0, WAY_BYTES // 64) * 64
            self.issue_write(regions[0].base + offset, bytes(64), ident=rng.randrange(8))
            self.issue_read(regions[1].base + 0x2000 + offset % 0x1000, 128, ident=rng.randrange(8))
        self.issue_write(command, b"".join(value.to_bytes(8, "little") for value in (
            4096, regions[0].base, regions[1].base + 0x1000, 0)), ident=2)
        for index in range(6):
            header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_WRITE, length=255, domain=DOMAIN,
                            target=regions[1].base + 0x4000 + 256 * index)
            env.inject(header, bytes(range(256)))
        await ClockCycles(dut.clk_i, rng.randrange(20, 60))
        env.drive_reset(True)
        await ClockCycles(dut.clk_i, 4)
        env.reset_models()
        for peer in env.peers.values():
            peer.received.clear()
            peer.outbox.clear()
        await ClockCycles(dut.clk_i, 2)
        env.no_backpressure()
        env.drive_reset(False)

        # accesses waiting for the first open cycle: a core read and write, an APB read, a packet at the first
        # credit; the regions are gone, so the core beats fault and the packet fails
        read = self.issue_read(regions[0].base, 32, ident=3)
        write = self.issue_write(regions[0].base + 64, bytes(32), ident=4)
        packet = cocotb.start_soon(self.packet_at_first_credit(regions[1].base))
        assert await env.regs.read(reg.ID) == ID_VALUE
        await env.wait_for(read, "read offered in the first cycle after reset")
        await env.wait_for(write, "write offered in the first cycle after reset")
        await packet
        await env.check_sent()
        await env.settle()
        # which fault is captured first is free, so only status and counts are compared
        await env.regs.read(reg.ERR_STATUS)
        await env.regs.read(reg.err_count(ERR_LOCAL_ACCESS))
        await env.regs.read(reg.err_count(ERR_REMOTE_ACCESS))

        # the array is zero again
        regions = await self.open_ways([4, 5], remote=1)
        for region in regions:
            await self.read(region.base, 4096)
            await self.read(region.base + 0x4000, 2048)
        await self.read(command | ALIAS, 8, size=3)
        await env.settle()

    async def packet_at_first_credit(self, target):
        env = self.env
        dut = env.dut
        while not int(dut.noc_in_credit.value):
            await RisingEdge(dut.clk_i)
        header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_WRITE, length=31, domain=DOMAIN,
                        target=target, ack_addr=tile_window(9) + 0x80, incarnation=0x39)
        env.send(header, bytes(32))


@pyuvm.test()
class SpmDramThroughMemoryTile(SpmTest):
    """Core beats to DRAM space become remote ops to the memory tile named in MEMORY_TILE: single beats and
    bursts, narrow and unaligned, a cacheable entry served as non-cacheable."""

    async def body(self):
        env = self.env
        await env.reset()
        await env.regs.write(reg.INCARNATION, INCARNATION)
        await env.regs.write(reg.MEMORY_TILE, MEMORY_TILE)
        rng = random.Random(env.seed + 9)
        for base in (DRAM_BASE, DRAM_CACHEABLE):
            preload = bytes(rng.randrange(256) for _ in range(8192))
            env.memory_tile.write(base, preload)
            env.model.preload(base, preload)
        await env.regs.program(0, Region(1, KIND_NONCACHEABLE, 20, DRAM_BASE, 0, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(0)
        await env.regs.program(1, Region(1, KIND_CACHEABLE, 20, DRAM_CACHEABLE, 0, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(1)
        for base in (DRAM_BASE, DRAM_CACHEABLE):
            await self.read(base + 0x100, 32)
            await self.write(base + 0x200, bytes(range(32)))
            await self.read(base + 0x200, 32)
            await self.read(base + 0x3F8, 8, size=3)
            await self.write(base + 0x405, bytes([1, 2, 3]), size=0)
            await self.read(base + 0x400, 16, size=2)
            await self.read(base + 0x1000, 256)
            await self.write(base + 0x1800, bytes(rng.randrange(256) for _ in range(256)))
            await self.read(base + 0x1800, 256)
        await env.settle()
        problems = []
        for _, packet in env.memory_tile.received:
            header = packet.header
            seen = (header.dest_tile, header.source_tile, header.core, header.domain, header.incarnation)
            if header.opcode not in (OP_READ, OP_WRITE) or seen != (MEMORY_TILE, TILE_ID, 1, DOMAIN, INCARNATION):
                problems.append(str(packet))
        assert env.memory_tile.received, "no packet reached the memory tile"
        assert not problems, f"packets to the memory tile: {problems[:4]}"
        for base in (DRAM_BASE, DRAM_CACHEABLE):
            assert env.memory_tile.read(base + 0x1800, 256) == env.model.dram_bytes(base + 0x1800, 256)


# DRAM THROUGH THE MEMORY TILE


class SpmPullModel(SpmTileModel):
    """The spm model with DRAM-source transfers: READs to the memory tile, whose RDATAs the test lands."""

    def reset(self):
        super().reset()
        self.pulls = []

    def transfer(self, command):
        if not self.in_dram(command.source):
            return super().transfer(command)
        assert self._lookup(command.source, False, command.owner, False, False) is not None
        assert self._sender_check(command.dest, command.owner, True)
        offset = 0
        while offset < command.size:
            dest = command.dest + offset
            source = command.source + offset
            chunk = min(command.size - offset, PACKET_BYTES - dest % PACKET_BYTES,
                        PACKET_BYTES - source % PACKET_BYTES)
            self.pulls.append(Header(dest_tile=self.registers.memory_tile, source_tile=self.tile_id, opcode=OP_READ,
                                     length=chunk - 1, domain=command.owner, target=source, return_addr=dest,
                                     ack_addr=command.ack, incarnation=self.stamp_for(tile_of(command.ack))))
            offset += chunk

    def land_pulls(self, memory_tile):
        """Each READ answered by the memory tile as an RDATA to its return address."""
        for read in self.pulls:
            reply = Header(dest_tile=self.tile_id, source_tile=memory_tile, opcode=OP_RDATA, length=read.length,
                           domain=read.domain, target=read.return_addr, ack_addr=read.ack_addr,
                           incarnation=read.incarnation)
            self.receive(reply, self.dram_bytes(read.target, read.nbytes))


class SpmStreamEnv(SpmEnv):
    """A 20-cycle network, and a memory tile whose reads take as long as the cache build's memory."""

    model_class = SpmPullModel

    def start(self):
        super().start()
        self.network.latency = STREAM_NETWORK_LATENCY
        self.memory_tile.latency = MEMORY_LATENCY


@pyuvm.test()
class SpmDramToScratchpad64KiB(SpmTest):
    """TOP-DRAM, spm build: 64 KiB from DRAM through the memory tile into the scratchpad, bytes per cycle
    measured."""

    env_class = SpmStreamEnv

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset()
        await env.regs.write(reg.INCARNATION, INCARNATION)
        await env.regs.write(reg.MEMORY_TILE, MEMORY_TILE)
        size = 64 * 1024
        source = DRAM_BASE
        data = bytes(random.Random(env.seed + 11).randrange(256) for _ in range(size))
        env.memory_tile.write(source, data)
        env.model.preload(source, data)
        await env.regs.program(0, Region(1, KIND_NONCACHEABLE, 20, DRAM_BASE, 0, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(0)
        regions = await self.open_ways([1, 2, 3])
        dest = regions[0].base
        command = regions[2].base
        counter = regions[2].base + 0x40
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(counter | ALIAS, ST_COUNTER)
        await self.store_word(counter + 8, -size)

        # reply-class flits at the link input
        flits = []

        async def watch_replies():
            while True:
                await RisingEdge(dut.clk_i)
                if int(dut.noc_in_valid.value) and int(dut.noc_in_class.value) == 1:
                    flits.append(env.monitor.cycle)

        watcher = cocotb.start_soon(watch_replies())
        board = env.scoreboard
        board.unsettle(dest, size)
        board.unsettle(counter, 8)
        fired = env.monitor.cycle
        await self.write(command, b"".join(value.to_bytes(8, "little") for value in (size, source, dest, counter)))
        env.model.land_pulls(MEMORY_TILE)
        await env.poll_until_model(counter, 8, size=3, limit=4000, gap=2)
        done = env.monitor.cycle
        watcher.cancel()
        board.settle()

        # the READs the memory tile got, against the model's
        arrivals = [cycle for cycle, packet in env.memory_tile.received if packet.header.opcode == OP_READ]
        reads = [packet.header for _, packet in env.memory_tile.received if packet.header.opcode == OP_READ]
        expected = sorted((header.pack() for header in env.model.pulls))
        assert sorted(header.pack() for header in reads) == expected, (
            f"{len(reads)} READs at the memory tile, {len(expected)} expected; first {reads[:1]}")
        assert not env.memory_tile.errors, env.memory_tile.errors[:3]

        assert env.model.counter_value(counter, regions[2].way) == 0
        streaming = size / (flits[-1] - flits[0] + 1)
        end_to_end = size / (done - fired)
        cocotb.log.info("DRAM to spm scratchpad through the memory tile: %d reply flits, %.1f bytes per cycle at "
                        "the link input, %.1f from the fire to the counter read at zero; the %d READs reached the "
                        "memory tile over %d cycles", len(flits), streaming, end_to_end, len(arrivals),
                        arrivals[-1] - arrivals[0] + 1)
        print(f"spm DRAM to scratchpad 64 KiB over a {STREAM_NETWORK_LATENCY}-cycle network: {streaming:.1f} "
              f"B/cycle streaming, {end_to_end:.1f} B/cycle end to end")
        for offset in range(0, size, WAY_BYTES // 2):
            await self.read(dest + offset, WAY_BYTES // 2)
        await self.read(counter, 64)
        await self.read(counter | ALIAS, 8, size=3)
        await env.settle()


@pyuvm.test()
class SpmHandoverMidNetworkWrite(SpmTest):
    """RC-15: a peer's 256-byte WRITE into a region, its link stalled after the head and two data flits
    for HANDOVER_STALL cycles. Meanwhile software commits the region to another domain, polls
    ART_COMMIT.DRAINING until it reads 0, and zeroes the region as the new owner. DRAINING must read 1 until
    the WRITE's last flit has arrived, so no byte of the old owner's WRITE lands after the zeroing, and the
    WRITE completes under the entry it matched with an ACK of all its bytes."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 93)
        await env.reset()
        old = region_for(window() + HANDOVER_WAY * WAY_BYTES, HANDOVER_LOG2, HANDOVER_WAY, DOMAIN, 1, 1, 1, 1)
        new = region_for(old.base, HANDOVER_LOG2, HANDOVER_WAY, HANDOVER_DOMAIN, 1, 1, 1, 1)
        await env.make_scratchpad(HANDOVER_INDEX, old)
        size = 1 << HANDOVER_LOG2
        # the test checks the region itself: the model lands the WRITE whole at its send
        env.scoreboard.unsettle(old.base, size)

        header = Header(dest_tile=TILE_ID, source_tile=HANDOVER_PEER, opcode=OP_WRITE, length=PACKET_BYTES - 1,
                        domain=DOMAIN, target=old.base + PACKET_BYTES, ack_addr=tile_window(HANDOVER_PEER) + 0x40)
        pause = await send_held(env.dut.clk_i, env.network, env.send, header, rng.randbytes(PACKET_BYTES))

        # the link resumes on its own time, whatever software does
        async def stall():
            await ClockCycles(env.dut.clk_i, HANDOVER_STALL)
            env.network.resume(pause)

        cocotb.start_soon(stall())
        await env.regs.program(HANDOVER_INDEX, new)
        await env.regs.commit(HANDOVER_INDEX)
        seen_draining = False
        for _ in range(4 * HANDOVER_STALL):
            if not await env.regs.read(reg.ART_COMMIT) & reg.ART_COMMIT_DRAINING:
                break
            seen_draining = True
        else:
            raise AssertionError("ART_COMMIT.DRAINING still 1 long after the stall")
        drained = env.monitor.cycle
        await self.write(new.base, bytes(size), domain=HANDOVER_DOMAIN)

        arrival = await last_flit_cycle(env.dut.clk_i, env.network, pause, lambda: env.monitor.cycle,
                                        limit=4 * HANDOVER_STALL)
        await ClockCycles(env.dut.clk_i, 400)
        answer = await self.read(new.base, size, domain=HANDOVER_DOMAIN)
        assert answer.resp == OKAY, f"the new owner's read of its region answered {answer.resp}"
        cocotb.log.info("DRAINING read 0 at cycle %d, the WRITE's last flit arrived at cycle %d", drained, arrival)

        problems = []
        if not seen_draining:
            problems.append("ART_COMMIT.DRAINING never read 1 after the commit")
        if drained <= arrival:
            problems.append(f"DRAINING read 0 at cycle {drained}, before the WRITE's last flit arrived at {arrival}")
        written = [offset for offset, value in enumerate(answer.data) if value]
        if written:
            problems.append(f"{len(written)} bytes of the old owner's WRITE in the new owner's zeroed region, first "
                            f"at offset {written[0]:#x}")
        assert not problems, "\n".join(problems)
        env.scoreboard.settle(old.base)
        await self.read(new.base, size, domain=HANDOVER_DOMAIN)
        await env.check_sent()
        await env.settle()
