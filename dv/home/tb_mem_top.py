import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.model.home_messages import (
    ACK,
    DATA,
    ERR_DRAM_READ,
    ERR_DRAM_WRITE,
    ERR_MALFORMED,
    ERR_NOT_HOMED,
    ERR_POISON,
    ERR_PROBE_TIMEOUT,
    ERR_RECOVERY,
    ERR_STALE_REPLY,
    ERR_UNBLOCK_TIMEOUT,
    ERR_UNKNOWN_TILE,
    GETM,
    GETS,
    GRANT_E,
    GRANT_M,
    GRANT_NONE,
    GRANT_S,
    PROBE_ACK,
    PROBE_INV,
    PROBE_SHARE,
    PUT_ACK,
    PUTM,
    RDATA,
    READ,
    UNBLOCK,
    WRITE,
    HomeHeader,
    Message,
    line_message,
    packet_message,
)
from dv.net.packet import FLIT_BYTES, Flit, data_flits, window

from . import apb as reg
from . import env as env_module
from .agents import LineState
from .env import (
    CACHING,
    COUNT_LOG2,
    FIRST_TILE,
    HOME_INDEX,
    HOME_TILE,
    MEMORY_LATENCY,
    SETS,
    STRANGER,
    HomeTest,
    homed,
    line_in_set,
)
from .link import PROBE, REPLY, REQUEST

RAW = 40  # a tile that no agent plays: the bench sends its packets by hand and reads their replies
LINE = 64
PACKET = 256


class Done:
    """Completion callback of an agent operation."""

    def __init__(self):
        self.fired = False
        self.result = None

    def __call__(self, *args):
        self.fired = True
        self.result = args

    @property
    def ok(self):
        return bool(self.result and self.result[0])


def pattern(seed, nbytes):
    rng = random.Random(seed)
    return bytes(rng.randrange(256) for _ in range(nbytes))


class HomeCase(HomeTest):
    """Agent operations that wait for their completion, and queries of what the memory tile sent."""

    def build_phase(self):
        super().build_phase()
        self.caching_agents = []
        self.dma_agents = []

    async def _body(self):
        env = self.env
        self.caching_agents = env.caching(remote_timeout=self.remote_timeout)
        self.dma_agents = env.dma()
        await super()._body()

    # WAITING

    async def until(self, condition, what, limit=100000):
        await self.env.wait_until(condition, what, limit)

    async def cycles(self, count):
        await ClockCycles(self.env.dut.clk_i, count)
        self.env.check_failures()

    async def offer(self, attempt, what):
        """Call attempt(cycle) every cycle until the agent takes the operation."""
        await self.until(lambda: attempt(self.env.cycle), f"{what} taken by its agent")

    # AGENT OPERATIONS

    async def load(self, agent, addr, nbytes=8, wait=True):
        done = Done()
        await self.offer(lambda cycle: agent.load(addr, nbytes, cycle, done), f"load {addr:#x}")
        if wait:
            await self.until(lambda: done.fired, f"tile {agent.tile} load {addr:#x} answered")
        return done

    async def store(self, agent, addr, data, wait=True):
        done = Done()
        await self.offer(lambda cycle: agent.store(addr, data, cycle, done), f"store {addr:#x}")
        if wait:
            await self.until(lambda: done.fired, f"tile {agent.tile} store {addr:#x} answered")
        return done

    async def evict(self, agent, line, wait=True):
        await self.offer(lambda cycle: agent.evict(line, cycle), f"evict {line:#x}")
        if wait:
            await self.until(agent.idle, f"tile {agent.tile} write-back of {line:#x} acknowledged")

    async def dma_read(self, agent, addr, nbytes, noncoherent=False, core=False, wait=True, expect_failure=None):
        done = Done()
        agent.read(addr, nbytes, self.env.cycle, noncoherent=noncoherent, core=core, callback=done,
                   expect_failure=expect_failure)
        if wait:
            await self.until(lambda: done.fired, f"tile {agent.tile} READ {addr:#x} answered")
        return done

    async def dma_write(self, agent, addr, data, noncoherent=False, core=False, ack=True, wait=True,
                        expect_failure=None):
        done = Done()
        agent.write(addr, data, self.env.cycle, noncoherent=noncoherent, core=core, ack=ack, callback=done,
                    expect_failure=expect_failure)
        if wait:
            if ack or core:
                await self.until(lambda: done.fired, f"tile {agent.tile} WRITE {addr:#x} acknowledged")
            else:
                await self.until(agent.idle, f"tile {agent.tile} WRITE {addr:#x} sent")
        return done

    def state(self, agent, line):
        return agent.state(line)

    # RAW PACKETS

    def raw(self, message, source=RAW, at_open=False, delay=None):
        header = message.header
        header.dest_tile = header.dest_tile or HOME_TILE
        header.source_tile = source
        self.env.network.send(message.flits(), tag=message, delay=delay, at_open=at_open)
        return message

    def raw_flits(self, flits, delay=None):
        """Flits as given, the head's zero source and destination filled in."""
        for flit in flits:
            if flit.head:
                header = HomeHeader.unpack(flit.data)
                header.source_tile = header.source_tile or RAW
                header.dest_tile = header.dest_tile or HOME_TILE
                flit.data = header.pack()
        self.env.network.send(flits, delay=delay)

    def replies_to(self, tile, since=0):
        return [message for cycle, message in self.env.unrouted if cycle >= since and message.header.dest_tile == tile]

    async def reply(self, tile, since, count=1, limit=20000):
        await self.until(lambda: len(self.replies_to(tile, since)) >= count, f"{count} replies to tile {tile}", limit)
        return self.replies_to(tile, since)

    # WHAT THE MEMORY TILE SENT

    def sent(self, kind=None, since=0, dest=None, line=None):
        return [message for cycle, message in self.env.outputs
                if cycle >= since and (kind is None or message.kind == kind)
                and (dest is None or message.header.dest_tile == dest)
                and (line is None or message.header.target - message.header.target % LINE == line)]

    def accesses(self, write, since=0, line=None):
        return [burst for burst in self.env.memory.history
                if burst.write == write and burst.cycle >= since and (line is None or line in burst.lines)]

    # REGISTERS

    async def log_has(self, *classes):
        status = await self.env.check_log()
        for cls in classes:
            assert status >> cls & 1, f"ERR_STATUS {status:#x} lacks class {cls}"
        return status

    async def finish(self):
        """Drain, then the model's end checks, the error log and the counters."""
        env = self.env
        await env.settle()
        await env.check_log()
        await env.check_counters()
        await env.regs.read(reg.STATUS, expect=reg.STATUS_INIT_DONE | reg.STATUS_IDLE)
        opened = env.opened or 0
        waits = [cycle for cycle in env.apb_waits if cycle > opened + 4]
        assert not waits, f"APB wait states after the walk, cycles {waits[:4]}"


# BRING-UP AND REGISTERS


@pyuvm.test()
class BringUp(HomeCase):
    """Closed ports through reset and walk, eight credits per class, reset values, an access at opening."""

    bring_up = False

    async def _body(self):
        env = self.env
        dut = env.dut
        self.caching_agents = env.caching()
        env.dut.rst_ni.value = 0
        env.dut.mem_rst_ni.value = 0
        await ClockCycles(dut.clk_i, 10)
        env.regs.file.reset()
        dut.rst_ni.value = 1
        dut.mem_rst_ni.value = 1
        # an APB read started in the walk completes after it, and a READ queued then arrives first thing
        started = env.cycle
        status = cocotb.start_soon(env.regs.read(reg.STATUS, mask=reg.STATUS_INIT_DONE, expect=reg.STATUS_INIT_DONE))
        early = self.raw(packet_message(READ, homed(3), 64, return_addr=window(RAW) + 0x100, noncoherent=1),
                         at_open=True)
        await env.wait_open()
        opened = env.opened
        await status
        assert env.cycle >= opened, "the APB read completed before the walk ended"
        env.log.info("walk took %d cycles", opened - started)
        await ClockCycles(dut.clk_i, 40)
        # eight credits per class; the READ's slot may come back too if a queue behind the input takes it
        credits = env.network.credits_from_tile
        assert credits[1:] == [8, 8] and credits[0] in (8, 9), f"credits after the walk: {credits}"
        if credits[0] == 9:
            env.log.warning("the request taken off the input before ENABLE freed its slot")
        for cls in range(3):
            first = [cycle for cycle, bits in env.network.credit_cycles if bits >> cls & 1][:8]
            assert first[-1] - first[0] <= 12, f"class {cls} credits after the walk came at {first}"
        first = [packet for cycle, packet in env.inputs if packet.flits[0].data == early.flits()[0].data]
        assert first and first[0].delivered[0] == opened, "the READ queued in the walk did not go in at once"
        assert not self.sent(), "the memory tile sent before ENABLE"
        assert not env.memory.history, "memory accesses before ENABLE"
        # reset values
        regs = env.regs
        for offset in (reg.ID, reg.TILE, reg.HOME_SIZES, reg.HOME_CONTROL, reg.HOME_GEOMETRY, reg.PROBE_TIMEOUT,
                       reg.UNBLOCK_TIMEOUT, reg.INCARNATION, reg.ERR_IRQ_ENABLE, reg.IRQ_ENABLE,
                       reg.caching_tile(0), reg.caching_tile(15)):
            await regs.read(offset)
        for offset in [reg.ERR_STATUS, reg.ERR_FIRST_CLASS, reg.IRQ_STATUS, *reg.COUNTERS]:
            await regs.read(offset, expect=0)
        for cls in range(reg.ERR_CLASSES):
            for offset in (reg.err_count(cls), reg.err_addr_lo(cls), reg.err_addr_hi(cls), reg.err_source(cls)):
                await regs.read(offset, expect=0)
        assert await regs.read(reg.STATUS) & 0x3 == 0x3, "STATUS after reset: INIT_DONE and IDLE"
        assert not int(dut.irq_o.value)
        # no wait state once the walk has ended
        await env.bring_up()
        waits = [cycle for cycle in env.apb_waits if cycle > opened + 4]
        assert not waits, f"APB wait states after the walk: {waits[:4]}"
        # the READ that waited for ENABLE is served now
        replies = await self.reply(RAW, 0)
        assert replies[0].kind == RDATA and not replies[0].header.failure
        await env.settle()


@pyuvm.test()
class Registers(HomeCase):
    """Every read-write register with strobes and reserved bits, counters and counts cleared by a write,
    PSLVERR for unlisted, unaligned and read-only offsets."""

    bring_up = False

    async def body(self):
        env = self.env
        regs = env.regs
        rng = random.Random(env.seed + 5)
        await regs.read(reg.STATUS, mask=reg.STATUS_INIT_DONE, expect=reg.STATUS_INIT_DONE)
        plain = [reg.ERR_IRQ_ENABLE, reg.IRQ_ENABLE, reg.INCARNATION, reg.PROBE_TIMEOUT, reg.UNBLOCK_TIMEOUT]
        for offset in plain:
            for _ in range(3):
                await regs.write(offset, rng.getrandbits(32), strobes=rng.randrange(16))
                await regs.read(offset)
        # the caching-tile table in recovery mode: any entry, each tile once
        for index in range(reg.CACHING_TILES):
            await regs.write(reg.caching_tile(index), rng.getrandbits(32) & ~reg.TILE_VALID)
            await regs.read(reg.caching_tile(index))
            await regs.write(reg.caching_tile(index), reg.TILE_VALID | 0x60 | index)
            await regs.read(reg.caching_tile(index))
        for index in range(reg.CACHING_TILES):
            await regs.write(reg.caching_tile(index), 0)
        # geometry: the reset value, then a good one with strobes
        await regs.write(reg.HOME_GEOMETRY, reg.geometry(FIRST_TILE, COUNT_LOG2, HOME_INDEX) | 0xFF00_0000)
        await regs.read(reg.HOME_GEOMETRY)
        # RECOVERY: a write of 1 keeps it, ENABLE follows the write
        await regs.write(reg.HOME_CONTROL, 0xFFFF_FFFE)
        await regs.read(reg.HOME_CONTROL)
        await regs.write(reg.HOME_CONTROL, 0xFFFF_FFFC)
        await regs.read(reg.HOME_CONTROL)
        # counters and error counts clear on any write
        for offset in reg.COUNTERS:
            await regs.write(offset, rng.getrandbits(32))
            await regs.read(offset, expect=0)
        for cls in range(reg.ERR_CLASSES):
            await regs.write(reg.err_count(cls), 0xFFFF)
            await regs.read(reg.err_count(cls), expect=0)
        await regs.write(reg.ERR_STATUS, 0xFFF)
        await regs.read(reg.ERR_STATUS, expect=0)
        # refused accesses
        for offset in (0x018, 0x01C, 0x028, 0x03C, 0x080 + 0xC, 0x0B0, 0x0C4, 0x0E8, 0x1C0, 0x1FC, 0xFFC):
            await regs.read(offset)
            await regs.write(offset, 0xFFFFFFFF)
        for offset in (0x011, 0x022, 0x043, 0x101):
            await regs.read(offset)
            await regs.write(offset, 0)
        for offset in [reg.ID, reg.TILE, reg.STATUS, reg.HOME_SIZES, reg.ERR_FIRST_CLASS, reg.IRQ_STATUS,
                       reg.err_addr_lo(3), reg.err_addr_hi(7), reg.err_source(11)]:
            await regs.write(offset, 0x12345678)
            await regs.read(offset)
        assert regs.refused >= 24
        await env.bring_up()
        await env.settle()


@pyuvm.test()
class RegisterRefusals(HomeCase):
    """Writes the rules refuse: geometry, timeouts, ENABLE without timeouts, the caching-tile table."""

    bring_up = False

    async def body(self):
        env = self.env
        regs = env.regs
        await regs.read(reg.STATUS, mask=reg.STATUS_INIT_DONE, expect=reg.STATUS_INIT_DONE)
        # geometry that does not name this tile, or an index beyond the count
        for value in (reg.geometry(FIRST_TILE, 1, HOME_INDEX), reg.geometry(FIRST_TILE + 1, COUNT_LOG2, HOME_INDEX),
                      reg.geometry(FIRST_TILE, 3, HOME_INDEX), reg.geometry(HOME_TILE, 0, 0),
                      reg.geometry(127, 3, 3), reg.geometry(HOME_TILE - 7, 3, 7)):
            await regs.write(reg.HOME_GEOMETRY, value)
            await regs.read(reg.HOME_GEOMETRY)
        await regs.write(reg.HOME_GEOMETRY, reg.geometry(FIRST_TILE, COUNT_LOG2, HOME_INDEX))
        # ENABLE and RECOVERY clear with a zero timeout
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        await regs.write(reg.PROBE_TIMEOUT, 100)
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        await regs.write(reg.UNBLOCK_TIMEOUT, 100)
        # the table: duplicates refused, rewrites of a valid entry only in recovery
        await regs.write(reg.caching_tile(0), reg.TILE_VALID | CACHING[0])
        await regs.write(reg.caching_tile(1), reg.TILE_VALID | CACHING[0])
        await regs.write(reg.caching_tile(0), reg.TILE_VALID | CACHING[1])
        await regs.write(reg.caching_tile(1), reg.TILE_VALID | CACHING[0])
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE | reg.CONTROL_RECOVERY)
        await regs.write(reg.HOME_GEOMETRY, reg.geometry(FIRST_TILE, COUNT_LOG2, HOME_INDEX))
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        await regs.read(reg.HOME_CONTROL)
        # normal mode
        await regs.write(reg.HOME_GEOMETRY, reg.geometry(FIRST_TILE, COUNT_LOG2, HOME_INDEX))
        await regs.write(reg.PROBE_TIMEOUT, 0)
        await regs.write(reg.UNBLOCK_TIMEOUT, 0)
        await regs.write(reg.caching_tile(0), reg.TILE_VALID | 7)
        await regs.write(reg.caching_tile(0), 0)
        await regs.write(reg.caching_tile(2), reg.TILE_VALID | CACHING[1])
        await regs.write(reg.caching_tile(2), reg.TILE_VALID | CACHING[2])
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE | reg.CONTROL_RECOVERY)
        await regs.read(reg.HOME_CONTROL)
        await regs.write(reg.HOME_CONTROL, 0)
        await regs.write(reg.PROBE_TIMEOUT, 0)
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        await regs.write(reg.PROBE_TIMEOUT, 500)
        await regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        for offset in (reg.HOME_CONTROL, reg.HOME_GEOMETRY, reg.PROBE_TIMEOUT, reg.UNBLOCK_TIMEOUT,
                       reg.caching_tile(0), reg.caching_tile(1), reg.caching_tile(2)):
            await regs.read(offset)
        assert regs.refused >= 12, f"only {regs.refused} writes refused"
        # a tile that joined while the home runs is served
        agent = self.caching_agents[2]
        done = await self.load(agent, homed(1))
        assert done.ok
        await env.settle()


@pyuvm.test()
class ErrorLogAndInterrupt(HomeCase):
    """First error per class, counts, ERR_FIRST_CLASS, write-one-to-clear and the interrupt."""

    async def body(self):
        env = self.env
        regs = env.regs
        dut = env.dut
        await regs.write(reg.ERR_IRQ_ENABLE, 1 << ERR_MALFORMED)
        bad = line_message(GETS, homed(2), incarnation=1)
        bad.header.opcode = 7
        self.raw(bad)
        await self.cycles(60)
        await self.log_has(ERR_MALFORMED)
        await regs.read(reg.IRQ_STATUS, expect=1)
        assert not int(dut.irq_o.value)
        await regs.write(reg.IRQ_ENABLE, 1)
        await self.cycles(2)
        assert int(dut.irq_o.value)
        # a second class, a second error of the first
        self.raw(packet_message(READ, homed(2) ^ (1 << 12), 32, return_addr=window(RAW)))
        self.raw(bad)
        await self.reply(RAW, 0)
        await self.cycles(60)
        await self.log_has(ERR_MALFORMED, ERR_NOT_HOMED)
        await regs.read(reg.ERR_FIRST_CLASS, expect=(1 << 31) | ERR_MALFORMED)
        await regs.write(reg.ERR_STATUS, 1 << ERR_MALFORMED)
        await self.cycles(2)
        assert not int(dut.irq_o.value)
        await regs.read(reg.IRQ_STATUS, expect=0)
        await regs.read(reg.ERR_FIRST_CLASS, expect=(1 << 31) | ERR_MALFORMED)
        await regs.write(reg.ERR_STATUS, 1 << ERR_NOT_HOMED)
        await regs.read(reg.ERR_FIRST_CLASS, expect=0, mask=1 << 31)
        await regs.write(reg.err_count(ERR_MALFORMED), 0)
        await regs.read(reg.err_count(ERR_MALFORMED), expect=0)
        await env.settle()


# DECISIONS


@pyuvm.test()
class GetsDecisions(HomeCase):
    """GETS against no entry, O(req), O(other) clean and dirty, S, S with req listed, and an old owner."""

    async def body(self):
        env = self.env
        a, b, c = self.caching_agents[:3]
        x, y, z = homed(4), homed(4, 0x40), homed(4, 0x80)
        start = env.cycle
        assert (await self.load(a, x)).ok
        assert self.state(a, x) == LineState.E
        assert [message.header.grant for message in self.sent(DATA, start)] == [GRANT_E]
        # O(req): the E copy dropped silently
        await self.evict(a, x)
        mark = env.cycle
        assert (await self.load(a, x)).ok
        assert self.state(a, x) == LineState.E and not self.sent(PROBE_SHARE, mark) + self.sent(PROBE_INV, mark)
        # O(other), clean answer kept S
        mark = env.cycle
        assert (await self.load(b, x)).ok
        assert [message.header.dest_tile for message in self.sent(PROBE_SHARE, mark)] == [a.tile]
        assert self.state(b, x) == LineState.S and self.state(a, x) == LineState.S
        # S: no probe, S granted; and S with the requester listed after a silent drop
        mark = env.cycle
        assert (await self.load(c, x)).ok
        await self.evict(b, x)
        assert (await self.load(b, x)).ok
        assert not self.sent(PROBE_SHARE, mark) and self.state(c, x) == LineState.S
        # O(other) with a dirty answer: the data comes from the owner and goes to DRAM
        assert (await self.store(a, y, pattern(1, 8))).ok
        mark = env.cycle
        done = await self.load(b, y)
        assert done.ok and self.state(b, y) == LineState.S
        assert self.accesses(True, mark, y), "the dirty answer was not written to DRAM"
        # an owner entry of the requester from before its reset counts as another owner
        assert (await self.load(c, z)).ok
        c.reset(7, env.cycle)
        mark = env.cycle
        assert (await self.load(c, z)).ok
        assert [message.header.dest_tile for message in self.sent(PROBE_SHARE, mark)] == [c.tile]
        assert self.sent(DATA, mark, dest=c.tile)[-1].header.grant == GRANT_S
        await self.finish()


@pyuvm.test()
class GetmDecisions(HomeCase):
    """GETM against no entry, S (upgrade), O(req), O(other) clean and dirty."""

    async def body(self):
        env = self.env
        a, b, c = self.caching_agents[:3]
        x, y = homed(5), homed(5, 0x40)
        mark = env.cycle
        assert (await self.store(a, x, pattern(2, 8))).ok
        assert self.state(a, x) == LineState.M
        assert self.sent(DATA, mark)[-1].header.grant == GRANT_M
        # O(other) with dirty data
        mark = env.cycle
        assert (await self.store(b, x + 8, pattern(3, 8))).ok
        assert [message.header.dest_tile for message in self.sent(PROBE_INV, mark)] == [a.tile]
        assert self.state(a, x) == LineState.I and self.state(b, x) == LineState.M
        assert self.accesses(True, mark, x)
        # S: an upgrade invalidates every sharer but the requester
        for agent in (a, b, c):
            assert (await self.load(agent, y)).ok
        mark = env.cycle
        assert (await self.store(a, y, pattern(4, 8))).ok
        assert sorted(message.header.dest_tile for message in self.sent(PROBE_INV, mark)) == [b.tile, c.tile]
        # O(req): the E copy dropped silently, then a store misses
        z = homed(5, 0x80)
        assert (await self.load(c, z)).ok
        await self.evict(c, z)
        mark = env.cycle
        assert (await self.store(c, z, pattern(5, 8))).ok
        assert not self.sent(PROBE_INV, mark) and self.state(c, z) == LineState.M
        # O(other) with a clean answer (E owner)
        w = homed(5, 0xC0)
        assert (await self.load(b, w)).ok
        mark = env.cycle
        assert (await self.store(a, w, pattern(6, 8))).ok
        assert self.sent(PROBE_INV, mark, dest=b.tile) and not self.accesses(True, mark, w)
        await self.finish()


@pyuvm.test()
class PutmDecisions(HomeCase):
    """PUTM of the owner written and acknowledged; stale PUTMs of S, O(other) and an old incarnation."""

    async def body(self):
        env = self.env
        a, b = self.caching_agents[:2]
        x, y, z = homed(6), homed(6, 0x40), homed(6, 0x80)
        assert (await self.store(a, x, pattern(7, 16))).ok
        mark = env.cycle
        await self.evict(a, x)
        assert self.accesses(True, mark, x), "PUTM not written"
        acks = self.sent(PUT_ACK, mark)
        assert acks and not acks[-1].header.failure
        # the entry is gone: a GETS finds no entry and gets E without a probe
        mark = env.cycle
        assert (await self.load(b, x)).ok and self.state(b, x) == LineState.E
        assert not self.sent(PROBE_SHARE, mark)
        # stale against S: a GETS overtakes the PUTM, which then finds S
        assert (await self.store(a, y, pattern(8, 8))).ok
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == PUTM)
        await self.evict(a, y, wait=False)
        await self.until(lambda: hold.packets, "PUTM held")
        assert (await self.load(b, y)).ok
        mark = env.cycle
        env.network.release_in(hold)
        await self.until(a.idle, "stale PUTM acknowledged")
        assert not self.accesses(True, mark, y), "a stale PUTM was written"
        # stale against an old incarnation: the tile resets and takes the line again first
        assert (await self.store(a, z, pattern(9, 8))).ok
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == PUTM)
        await self.evict(a, z, wait=False)
        await self.until(lambda: hold.packets, "PUTM held")
        a.reset(9, env.cycle)
        env.scoreboard.forget(z, LINE)
        assert (await self.store(a, z, pattern(10, 8))).ok
        mark = env.cycle
        env.network.release_in(hold)
        await self.cycles(200)
        assert not self.accesses(True, mark, z), "an old incarnation's PUTM was written"
        await self.finish()


@pyuvm.test()
class ReadDecisions(HomeCase):
    """Coherent READ against no entry, S and O with clean and dirty answers; a READ over lines in each
    state; the same for non-coherent READs, which never probe."""

    async def body(self):
        env = self.env
        a, b = self.caching_agents[:2]
        dma = self.dma_agents[0]
        base = homed(7)
        lines = [base + LINE * k for k in range(4)]
        assert (await self.dma_read(dma, base, LINE)).ok
        assert (await self.load(a, lines[1])).ok
        assert (await self.load(b, lines[1])).ok
        assert (await self.store(a, lines[2], pattern(11, 32))).ok
        assert (await self.load(b, lines[3])).ok
        mark = env.cycle
        done = await self.dma_read(dma, base + 8, PACKET - 8)
        assert done.ok
        probes = self.sent(PROBE_SHARE, mark)
        assert sorted(message.header.target for message in probes) == [lines[2], lines[3]]
        assert not self.sent(PROBE_INV, mark)
        assert self.accesses(True, mark, lines[2]), "the dirty answer was not written to DRAM"
        # the non-coherent READ of the same bytes takes no probe
        mark = env.cycle
        assert (await self.dma_read(dma, base + 4, 200, noncoherent=True)).ok
        assert not self.sent(PROBE_SHARE, mark) and not self.sent(PROBE_INV, mark)
        # core remote op READ, and a READ of one byte
        assert (await self.dma_read(dma, base + 0x21, 1, core=True)).ok
        assert (await self.dma_read(dma, base + 0x3F, 2)).ok
        await self.finish()


@pyuvm.test()
class WriteDecisions(HomeCase):
    """Coherent WRITE against no entry, S and O with a dirty answer merged under the packet's bytes."""

    async def body(self):
        env = self.env
        a, b, c = self.caching_agents[:3]
        dma = self.dma_agents[0]
        base = homed(8)
        lines = [base + LINE * k for k in range(4)]
        assert (await self.load(a, lines[1])).ok
        assert (await self.load(b, lines[1])).ok
        assert (await self.store(c, lines[2], pattern(12, 64))).ok
        assert (await self.load(a, lines[3])).ok
        mark = env.cycle
        assert (await self.dma_write(dma, base + 0x10, pattern(13, PACKET - 0x30))).ok
        invalidated = sorted((message.header.target, message.header.dest_tile) for message in self.sent(PROBE_INV, mark))
        assert invalidated == sorted([(lines[1], a.tile), (lines[1], b.tile), (lines[2], c.tile), (lines[3], a.tile)])
        assert self.state(c, lines[2]) == LineState.I
        # whole lines, partial bytes, core WRITE, one byte
        assert (await self.store(b, lines[0], pattern(14, 8))).ok
        assert (await self.dma_write(dma, lines[0] + 3, pattern(15, 5))).ok
        assert (await self.dma_write(dma, lines[1], pattern(16, 1), core=True)).ok
        assert (await self.load(a, lines[0])).ok
        # non-coherent WRITE, then coherent READ of the bytes
        assert (await self.dma_write(dma, base + 0x80, pattern(17, 0x80), noncoherent=True)).ok
        assert (await self.dma_read(dma, base, PACKET)).ok
        await self.finish()


# WHERE REQUESTS MEET


@pyuvm.test()
class GetsMeetGets(HomeCase):
    """Gets of one line from several tiles at once, and two tiles storing to one SHARED line at once."""

    async def body(self):
        agents = self.caching_agents
        x, y = homed(9), homed(9, 0x40)
        loads = [await self.load(agent, x, wait=False) for agent in agents]
        await self.until(lambda: all(done.fired for done in loads), "loads answered")
        assert all(done.ok for done in loads)
        for agent in agents[:2]:
            assert (await self.load(agent, y)).ok
        stores = [await self.store(agent, y + 8 * index, pattern(20 + index, 8), wait=False)
                  for index, agent in enumerate(agents[:2])]
        await self.until(lambda: all(done.fired for done in stores), "stores answered")
        owners = [agent for agent in agents[:2] if self.state(agent, y) == LineState.M]
        assert len(owners) == 1, "one writer"
        assert (await self.load(agents[2], y, 16)).ok
        await self.finish()


@pyuvm.test()
class GetMeetsPutm(HomeCase):
    """A Get and a PUTM of one line from different tiles, in both orders."""

    async def body(self):
        env = self.env
        a, b = self.caching_agents[:2]
        x, y = homed(10), homed(10, 0x40)
        # PUTM first
        assert (await self.store(a, x, pattern(30, 8))).ok
        await self.evict(a, x)
        mark = env.cycle
        assert (await self.load(b, x)).ok
        assert not self.sent(PROBE_SHARE, mark) and self.state(b, x) == LineState.E
        # Get first: the probe finds the write-back line, the PUTM is then stale
        assert (await self.store(a, y, pattern(31, 8))).ok
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == PUTM)
        await self.evict(a, y, wait=False)
        await self.until(lambda: hold.packets, "PUTM held")
        mark = env.cycle
        assert (await self.store(b, y + 8, pattern(32, 8))).ok
        answers = [packet.tag for _, packet in env.inputs if packet.tag is not None and packet.tag.kind == PROBE_ACK
                   and packet.tag.header.target == y]
        assert answers and answers[-1].header.dirty and not answers[-1].header.kept
        env.network.release_in(hold)
        await self.until(a.idle, "stale PUTM acknowledged")
        assert (await self.load(a, y, 16)).ok
        await self.finish()


@pyuvm.test()
class PutmCrossesProbe(HomeCase):
    """A PUTM crossing a PROBE_SHARE of a READ and a PROBE_INV of a WRITE of its line."""

    async def body(self):
        env = self.env
        a = self.caching_agents[0]
        dma = self.dma_agents[0]
        for index, (kind, line) in enumerate(((READ, homed(11)), (WRITE, homed(11, 0x40)))):
            assert (await self.store(a, line, pattern(40 + index, 8))).ok
            hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == PUTM)
            await self.evict(a, line, wait=False)
            await self.until(lambda: hold.packets, "PUTM held")
            if kind == READ:
                assert (await self.dma_read(dma, line, LINE)).ok
            else:
                assert (await self.dma_write(dma, line + 32, pattern(50, 32))).ok
            env.network.release_in(hold)
            await self.until(a.idle, "PUTM acknowledged")
        await self.finish()


@pyuvm.test()
class PacketsShareLines(HomeCase):
    """READs and WRITEs, coherent and not, that share lines, sent together; each line is atomic."""

    async def body(self):
        d0, d1 = self.dma_agents
        a = self.caching_agents[0]
        base = homed(12)
        assert (await self.store(a, base + 0x40, pattern(60, 8))).ok
        operations = [
            self.dma_write(d0, base, pattern(61, PACKET), wait=False),
            self.dma_write(d1, base + 0x20, pattern(62, 0xC0), wait=False),
            self.dma_read(d0, base + 0x10, 0xE0, wait=False),
            self.dma_read(d1, base, PACKET, wait=False),
            self.dma_write(d0, base + 0x140, pattern(63, 0x40), noncoherent=True, wait=False),
            self.dma_read(d1, base + 0x100, 0x80, noncoherent=True, wait=False),
            self.dma_write(d1, base + 0x120, pattern(64, 0x80), noncoherent=True, wait=False),
        ]
        done = [await operation for operation in operations]
        await self.until(lambda: all(item.fired for item in done), "packets answered")
        await self.finish()


# DIRECTORY EVICTION


def set_lines(set_index, count, first_tag=1):
    return [line_in_set(set_index, first_tag + k) for k in range(count)]


@pyuvm.test()
class DirectoryEviction(HomeCase):
    """A full set evicts: a victim held MODIFIED (its data to DRAM), then one shared by three tiles."""

    async def body(self):
        env = self.env
        a, b, c, d = self.caching_agents
        lines = set_lines(17, 10)
        # eight ways, the first line held M, the others E
        assert (await self.store(a, lines[0], pattern(70, 8))).ok
        for line in lines[1:8]:
            assert (await self.load(b, line)).ok
        mark = env.cycle
        assert (await self.load(c, lines[8])).ok
        victims = self.sent(PROBE_INV, mark)
        assert len(victims) == 1, f"one victim expected, probes {[str(message) for message in victims]}"
        victim = victims[0].header.target
        assert victim in lines[:8]
        # the victim line's requester finds no entry
        mark = env.cycle
        assert (await self.load(d, victim)).ok and self.state(d, victim) == LineState.E
        # a victim shared by three tiles
        other = set_lines(18, 9)
        for agent in (a, b, c):
            for line in other[:8]:
                assert (await self.load(agent, line)).ok
        mark = env.cycle
        assert (await self.store(d, other[8], pattern(71, 8))).ok
        probes = self.sent(PROBE_INV, mark)
        assert len(probes) == 3 and len({message.header.target for message in probes}) == 1
        await self.finish()


@pyuvm.test()
class OneHome(HomeCase):
    """A single memory tile (COUNT_LOG2 0): no interleave bits leave the set, so lines 64 KiB apart meet in one
    set, and a ninth such line evicts."""

    async def _body(self):
        env_module.GEOMETRY.update(first_tile=HOME_TILE, count_log2=0, index=0)
        await super()._body()

    async def body(self):
        env = self.env
        a, b = self.caching_agents[:2]
        lines = [0x5000 + 0x40 * 3 + k * SETS * LINE for k in range(1, 10)]
        for line in lines[:8]:
            assert (await self.load(a, line)).ok
        mark = env.cycle
        assert (await self.load(b, lines[8])).ok
        victims = self.sent(PROBE_INV, mark)
        assert len(victims) == 1 and victims[0].header.target in lines[:8], [str(item) for item in victims]
        # traffic on another line afterwards
        x = 0x1000 * 7 + 0x40
        assert (await self.load(b, x)).ok and (await self.store(a, x + 8, pattern(200, 8))).ok
        await self.finish()


@pyuvm.test()
class WaitForWay(HomeCase):
    """Every line of a set busy: a GETS of a ninth line waits for a way, and requests behind it wait too."""

    async def body(self):
        env = self.env
        a, b, c, d = self.caching_agents
        lines = set_lines(33, 9)
        other = homed(40)
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == UNBLOCK
                                   and packet.tag.header.target in lines[:8])
        loads = [await self.load(a if k % 2 else b, line, wait=False) for k, line in enumerate(lines[:8])]
        await self.until(lambda: len(hold.packets) == 8, "eight UNBLOCKs held")
        mark = env.cycle
        waiting = await self.load(c, lines[8], wait=False)
        behind = await self.load(d, other, wait=False)
        await self.cycles(2000)
        assert not waiting.fired, "the ninth line got a way while every line of its set was busy"
        assert not self.sent(DATA, mark, dest=c.tile)
        env.network.release_in(hold, count=1)
        await self.until(lambda: waiting.fired and behind.fired, "ninth line and the request behind it")
        env.network.release_in(hold)
        await self.until(lambda: all(done.fired for done in loads), "loads answered")
        await self.finish()


@pyuvm.test()
class RequestToVictimLine(HomeCase):
    """A GETS to the line that a directory eviction has made busy chains on the victim and finds no entry."""

    async def body(self):
        env = self.env
        a, b, c, d = self.caching_agents
        lines = set_lines(49, 9)
        for line in lines[:8]:
            assert (await self.load(a, line)).ok
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == PROBE_ACK)
        mark = env.cycle
        evicting = await self.load(b, lines[8], wait=False)
        await self.until(lambda: hold.packets, "the victim's PROBE_ACK held")
        victim = self.sent(PROBE_INV, mark)[0].header.target
        chained = await self.load(c, victim, wait=False)
        await self.cycles(500)
        assert not chained.fired, "a request to a victim line started beside its eviction"
        env.network.release_in(hold)
        await self.until(lambda: evicting.fired and chained.fired, "eviction and chained GETS")
        assert self.state(c, victim) == LineState.E
        await self.finish()


# CHAINS


@pyuvm.test()
class Chains(HomeCase):
    """Many requests on one line at once: Gets, stores, PUTM, coherent READ and WRITE, run one at a time."""

    async def body(self):
        env = self.env
        a, b, c, d = self.caching_agents
        d0, d1 = self.dma_agents
        x = homed(13)
        assert (await self.store(a, x, pattern(80, 8))).ok
        operations = [
            self.store(b, x + 8, pattern(81, 8), wait=False),
            self.load(c, x, 16, wait=False),
            self.store(d, x + 16, pattern(82, 8), wait=False),
            self.dma_read(d0, x, LINE, wait=False),
            self.dma_write(d1, x + 4, pattern(83, 20), wait=False),
            self.evict(a, x, wait=False),
            self.load(a, x + 32, 8, wait=False),
        ]
        for operation in operations:
            await operation
        await self.until(env.agents_idle, "chain drained", 60000)
        await self.finish()


# RECOVERY MODE


@pyuvm.test()
class RecoveryMode(HomeCase):
    """Recovery mode after power-on: Gets and coherent packets fail, PUTMs from any tile are written,
    non-coherent packets are served; then its end."""

    recovery = True

    async def body(self):
        env = self.env
        a = self.caching_agents[0]
        dma = self.dma_agents[0]
        x = homed(14)
        done = await self.load(a, x)
        assert not done.ok
        failure = self.sent(DATA)[-1].header
        assert failure.failure and failure.error and failure.grant == GRANT_NONE
        done = await self.dma_read(dma, x, LINE)
        assert not done.ok
        done = await self.dma_write(dma, x, pattern(90, 32))
        assert not done.ok
        assert (await self.dma_write(dma, x + 0x40, pattern(91, 64), noncoherent=True)).ok
        assert (await self.dma_read(dma, x + 0x40, 64, noncoherent=True)).ok
        # a PUTM from a tile the table does not name is written in recovery mode
        mark = env.cycle
        data = pattern(92, LINE)
        self.raw(line_message(PUTM, x + 0x80, data, incarnation=3, req_tag=1, req_gen=2), source=STRANGER)
        await self.reply(STRANGER, mark)
        ack = self.replies_to(STRANGER, mark)[0]
        assert ack.kind == PUT_ACK and not ack.header.failure
        assert self.env.dram.read(x + 0x80, LINE) == data
        await self.log_has(ERR_RECOVERY)
        await env.end_recovery()
        assert (await self.load(a, x)).ok and self.state(a, x) == LineState.E
        await self.finish()


@pyuvm.test()
class RecoveryRefusals(HomeCase):
    """More refusals in recovery mode than the home has entries: every one gets its failure reply."""

    recovery = True

    async def body(self):
        a = self.caching_agents[0]
        dma = self.dma_agents[0]
        for index in range(40):
            done = await self.dma_read(dma, homed(30, index * LINE), LINE)
            assert not done.ok, f"READ {index} in recovery mode not refused"
        for index in range(40):
            done = await self.load(a, homed(31, index * LINE))
            assert not done.ok, f"GETS {index} in recovery mode not refused"
        for index in range(40):
            done = await self.dma_write(dma, homed(32, index * LINE), pattern(index, LINE))
            assert not done.ok, f"WRITE {index} in recovery mode not refused"
        await self.log_has(ERR_RECOVERY)
        await self.finish()


# ERRORS


@pyuvm.test()
class DramReadErrors(HomeCase):
    """A failed read beat: a GETS gets DATA with error and the failed words poisoned, a READ a failure RDATA."""

    async def body(self):
        env = self.env
        a = self.caching_agents[0]
        dma = self.dma_agents[0]
        x = homed(15)
        env.memory.fail(False, lambda burst: x in burst.lines, beats=(1,))
        mark = env.cycle
        done = await self.load(a, x)
        data = self.sent(DATA, mark)[-1].header
        assert data.error and not data.failure and data.word_poison == 0xF0, str(data)
        assert done.result is not None
        env.scoreboard.forget(x, LINE)
        y = homed(15, 0x100)
        env.memory.fail(False, lambda burst: y + 0x40 in burst.lines)
        done = await self.dma_read(dma, y, PACKET)
        assert not done.ok
        reply = self.sent(RDATA, mark)[-1]
        assert reply.header.failure and reply.header.error and reply.payload is None
        z = homed(15, 0x200)
        env.memory.fail(False, lambda burst: z in burst.lines)
        done = await self.dma_read(dma, z, 64, noncoherent=True)
        assert not done.ok
        await self.log_has(ERR_DRAM_READ)
        await self.finish()


@pyuvm.test()
class DramWriteErrors(HomeCase):
    """Failed write responses: PUTM gets a failure PUT_ACK, WRITE a failure ACK, a dirty answer keeps going."""

    async def body(self):
        env = self.env
        a, b = self.caching_agents[:2]
        dma = self.dma_agents[0]
        x, y, z = homed(16), homed(16, 0x100), homed(16, 0x200)
        assert (await self.store(a, x, pattern(100, 8))).ok
        env.memory.fail(True, lambda burst: x in burst.lines)
        mark = env.cycle
        await self.evict(a, x)
        ack = self.sent(PUT_ACK, mark)[-1].header
        assert ack.failure and ack.error
        env.scoreboard.forget(x, LINE)
        env.memory.fail(True, lambda burst: y in burst.lines)
        assert not (await self.dma_write(dma, y, pattern(101, 128))).ok
        env.scoreboard.forget(y, 128)
        env.memory.fail(True, lambda burst: y + 0x80 in burst.lines)
        assert not (await self.dma_write(dma, y + 0x80, pattern(102, 64), noncoherent=True)).ok
        env.scoreboard.forget(y + 0x80, 64)
        assert (await self.store(a, z, pattern(103, 8))).ok
        env.memory.fail(True, lambda burst: z in burst.lines)
        assert (await self.store(b, z + 8, pattern(104, 8))).ok
        await self.log_has(ERR_DRAM_WRITE)
        await self.finish()


@pyuvm.test()
class StaleReplies(HomeCase):
    """PROBE_ACK and UNBLOCK that match no waiting entry, generation or incarnation are dropped and logged."""

    async def body(self):
        a = self.caching_agents[0]
        x = homed(17)
        assert (await self.load(a, x)).ok
        await self.cycles(200)
        data = self.sent(DATA)[-1].header
        stale = [
            line_message(UNBLOCK, x, home_tag=data.home_tag, home_gen=data.home_gen, home_inc=data.home_inc),
            line_message(UNBLOCK, x, home_tag=data.home_tag, home_gen=(data.home_gen + 1) % 16,
                         home_inc=data.home_inc),
            line_message(PROBE_ACK, x, home_tag=data.home_tag, home_gen=data.home_gen, home_inc=data.home_inc,
                         incarnation=1),
            line_message(PROBE_ACK, x, pattern(110, LINE), home_tag=3, home_gen=0, home_inc=data.home_inc ^ 0x55,
                         dirty=1, incarnation=1),
        ]
        for message in stale:
            self.raw(message, source=a.tile)
        await self.cycles(200)
        await self.log_has(ERR_STALE_REPLY)
        assert (await self.load(self.caching_agents[1], x)).ok
        await self.finish()


def bad_packets(x):
    """Packets the memory tile must drain, drop and log as malformed, each with its reason."""
    cases = []
    message = line_message(GETS, x, incarnation=1)
    message.header.opcode = 7
    cases.append(("opcode 7", message.flits()))
    for opcode, sub_op, cls in ((4, 3, REQUEST), (5, 2, PROBE), (6, 4, REPLY)):
        message = line_message(GETS, x, incarnation=1)
        message.header.opcode, message.header.sub_op = opcode, sub_op
        cases.append((f"sub-op {opcode}.{sub_op}", [Flit(cls, 1, 1, 0, message.header.pack())]))
    message = line_message(GETS, x, incarnation=1)
    cases.append(("GETS in the reply class", [Flit(REPLY, 1, 1, 0, message.header.pack())]))
    message = line_message(PROBE_SHARE, x, home_tag=1)
    cases.append(("probe class", [Flit(PROBE, 1, 1, 0, message.header.pack())]))
    cases.append(("class 3", [Flit(3, 1, 1, 0, line_message(GETS, x).header.pack())]))
    for kind in (DATA, PUT_ACK):
        message = line_message(kind, x, incarnation=1)
        cases.append((f"{kind} at the home", message.flits()))
    cases.append(("ACK at the home", packet_message(ACK, window(RAW), 8).flits()))
    cases.append(("RDATA at the home", packet_message(RDATA, x, 32, bytes(32)).flits()))
    message = line_message(GETS, x, incarnation=1)
    message.header.length = 7
    cases.append(("GETS with a length", message.flits()))
    message = line_message(GETM, x + 8, incarnation=1)
    cases.append(("target not a line", message.flits()))
    message = line_message(PUTM, x, bytes(LINE), incarnation=1)
    flits = message.flits()
    flits[1].tail = 1
    cases.append(("PUTM tail early", flits[:2]))
    message = line_message(GETS, x, incarnation=1)
    message.header.dest_tile = HOME_TILE + 1
    cases.append(("another dest_tile", message.flits()))
    message = packet_message(WRITE, x + 0xF0, 32, bytes(32), ack_addr=window(RAW))
    cases.append(("WRITE across 256 bytes", message.flits()))
    message = packet_message(READ, x, 32, return_addr=x)
    cases.append(("READ returning to DRAM", message.flits()))
    message = packet_message(WRITE, x, 32, bytes(32), ack_addr=window(RAW))
    flits = message.flits()
    flits[0].head = 0
    cases.append(("no head", flits))
    return cases


@pyuvm.test()
class MalformedPackets(HomeCase):
    """Malformed packets of every kind are drained to their tail, dropped, logged once and never answered,
    and the input goes on serving."""

    async def body(self):
        env = self.env
        regs = env.regs
        x = homed(18)
        for reason, flits in bad_packets(x):
            mark = env.cycle
            self.raw_flits(flits)
            self.raw(packet_message(READ, x, 32, return_addr=window(RAW) + 0x40, noncoherent=1))
            replies = await self.reply(RAW, mark)
            await self.cycles(20)
            assert len(self.replies_to(RAW, mark)) == 1, f"{reason}: answered"
            assert replies[0].kind == RDATA, reason
            count = await regs.read(reg.err_count(ERR_MALFORMED), expect=None)
            assert count == 1, f"{reason}: MALFORMED counted {count} times"
            await env.check_log()
            await env.clear_log()
        await self.finish()


@pyuvm.test()
class PoisonedFlits(HomeCase):
    """A poisoned head drops its packet; a WRITE with a poisoned data flit writes the rest and fails; a PUTM
    with one is dropped whole."""

    async def body(self):
        env = self.env
        x = homed(19)
        mark = env.cycle
        message = packet_message(READ, x, 64, return_addr=window(RAW))
        message.poison = [1]
        self.raw(message)
        dma = self.dma_agents[0]
        writes = [
            dma.write(x, pattern(120, 96), env.cycle, noncoherent=True, callback=Done(), expect_failure=True,
                      poison_flits=(2,)),
            dma.write(x + 0x80, pattern(121, 128), env.cycle, callback=Done(), expect_failure=True, poison_flits=(1,)),
        ]
        await self.until(dma.idle, "poisoned WRITEs answered")
        await self.cycles(100)
        assert not self.replies_to(RAW, mark), "a READ with a poisoned head was answered"
        assert len(writes) == 2
        assert env.dram.read(x, 32) == pattern(120, 96)[:32], "the good rows of a poisoned WRITE were not written"
        a = self.caching_agents[0]
        assert (await self.store(a, x + 0x40, pattern(122, 8))).ok
        putm = line_message(PUTM, x + 0x40, pattern(123, LINE), incarnation=1, req_tag=0, req_gen=0)
        putm.poison = [0, 1, 0]
        self.raw(putm, source=a.tile)
        await self.cycles(300)
        assert not self.sent(PUT_ACK, mark), "a poisoned PUTM was answered"
        # packets cut by their sender's reset: a head and a poisoned tail, whatever the length says
        mark = env.cycle
        cut = packet_message(WRITE, x + 0xC0, 64, pattern(124, 64), ack_addr=window(RAW) + 0x10).flits()
        self.raw_flits([cut[0], Flit(REQUEST, 0, 1, 1, 0)])
        cut = line_message(PUTM, x + 0x80, pattern(125, LINE), incarnation=1).flits()
        self.raw_flits([cut[0], Flit(REQUEST, 0, 1, 1, 0)])
        replies = await self.reply(RAW, mark)
        await self.cycles(200)
        assert len(self.replies_to(RAW, mark)) == 1 and replies[0].kind == ACK and replies[0].header.failure
        await self.log_has(ERR_POISON)
        await self.finish()


@pyuvm.test()
class MalformedAndPoisoned(HomeCase):
    """A packet both malformed and poisoned makes one report, MALFORMED, and no reply."""

    async def body(self):
        env = self.env
        x = homed(19)
        mark = env.cycle
        for opcode, poison in ((7, [1]), (7, [0, 1]), (None, [1, 0])):
            bad = line_message(GETS, x, incarnation=1) if opcode else line_message(PUTM, x + 8, bytes(LINE))
            if opcode:
                bad.header.opcode = opcode
            bad.poison = poison
            self.raw(bad)
        await self.cycles(300)
        assert not self.replies_to(RAW, mark)
        await self.log_has(ERR_MALFORMED)
        await self.finish()


@pyuvm.test()
class UnknownTile(HomeCase):
    """GETS, GETM and PUTM from a tile not in the caching-tile table."""

    async def body(self):
        env = self.env
        x = homed(20)
        mark = env.cycle
        self.raw(line_message(GETS, x, incarnation=2, req_tag=1, req_gen=1), source=STRANGER)
        self.raw(line_message(GETM, x + 0x40, incarnation=2, req_tag=2, req_gen=1), source=STRANGER)
        self.raw(line_message(PUTM, x + 0x80, pattern(130, LINE), incarnation=2, req_tag=3, req_gen=1),
                 source=STRANGER)
        replies = await self.reply(STRANGER, mark, 3)
        assert all(reply.header.failure and reply.header.error for reply in replies)
        assert sorted(reply.kind for reply in replies) == sorted([DATA, DATA, PUT_ACK])
        assert not self.accesses(True, mark) and not self.accesses(False, mark)
        await self.log_has(ERR_UNKNOWN_TILE)
        await self.finish()


@pyuvm.test()
class NotHomed(HomeCase):
    """Requests for lines another home serves get a failure reply of their kind."""

    async def body(self):
        env = self.env
        other = homed(21) ^ (1 << 12)
        mark = env.cycle
        self.raw(line_message(GETS, other, incarnation=1, req_tag=1, req_gen=1))
        self.raw(line_message(PUTM, other + 0x40, pattern(140, LINE), incarnation=1, req_tag=2, req_gen=1))
        self.raw(packet_message(READ, other, 64, return_addr=window(RAW) + 0x80, noncoherent=1))
        self.raw(packet_message(WRITE, other, 64, pattern(141, 64), ack_addr=window(RAW) + 8))
        self.raw(packet_message(READ, other + 0x80, 64, return_addr=window(RAW) + 0x80))
        replies = await self.reply(RAW, mark, 5)
        await self.cycles(100)
        for reply in self.replies_to(RAW, mark):
            assert reply.header.failure and reply.header.error, str(reply)
            if reply.kind == RDATA:
                assert reply.payload is None
        assert sorted(reply.kind for reply in replies) == sorted([DATA, PUT_ACK, RDATA, ACK, RDATA])
        assert not self.accesses(True, mark) and not self.accesses(False, mark)
        await self.log_has(ERR_NOT_HOMED)
        await self.finish()


@pyuvm.test()
class ManyRefusals(HomeCase):
    """More refused requests of each kind than the home has entries, one at a time: READs, WRITEs and PUTMs
    not homed here, and PUTMs from a tile not in the table. Each gets its failure reply."""

    async def body(self):
        other = homed(21) ^ (1 << 12)
        for kind in (READ, PUTM, "UNKNOWN", WRITE):
            for index in range(40):
                before = len(self.replies_to(RAW))
                line = other + index % 4 * LINE
                if kind == READ:
                    self.raw(packet_message(READ, line, 64, return_addr=window(RAW) + 0x80))
                elif kind == WRITE:
                    self.raw(packet_message(WRITE, line, 64, pattern(index, 64), ack_addr=window(RAW) + 8))
                elif kind == PUTM:
                    self.raw(line_message(PUTM, line, pattern(index, LINE), incarnation=1, req_tag=1, req_gen=1))
                else:
                    self.raw(line_message(PUTM, homed(22, index % 4 * LINE), pattern(index, LINE), incarnation=1,
                                          req_tag=1, req_gen=1))
                await self.until(lambda: len(self.replies_to(RAW)) > before, f"refused {kind} {index} answered", 5000)
                reply = self.replies_to(RAW)[before]
                assert reply.header.failure, f"{kind} {index}: {reply}"
        await self.log_has(ERR_NOT_HOMED, ERR_UNKNOWN_TILE)
        await self.finish()


# TIMEOUTS


@pyuvm.test()
class ProbeTimeout(HomeCase):
    """A probe lost to its tile's reset times out, counts as not present and is logged."""

    async def _body(self):
        env = self.env
        self.caching_agents = env.caching()
        self.dma_agents = env.dma()
        await env.reset()
        await env.bring_up(probe_timeout=3000, unblock_timeout=3000)
        a, b = self.caching_agents[:2]
        x = homed(22)
        assert (await self.store(a, x, pattern(150, 8))).ok
        env.network.drop(lambda packet: Message.from_flits(packet.flits).header.dest_tile == a.tile
                         and Message.from_flits(packet.flits).kind in (PROBE_SHARE, PROBE_INV))
        a.reset(5, env.cycle)
        env.scoreboard.forget(x, LINE)
        mark = env.cycle
        done = await self.load(b, x)
        assert done.ok and env.cycle - mark >= 3000
        await self.log_has(ERR_PROBE_TIMEOUT)
        await self.finish()


@pyuvm.test()
class UnblockTimeout(HomeCase):
    """A DATA lost to its tile's reset: the transaction ends after UNBLOCK_TIMEOUT with the entry as granted."""

    async def _body(self):
        env = self.env
        self.caching_agents = env.caching()
        self.dma_agents = env.dma()
        await env.reset()
        await env.bring_up(probe_timeout=3000, unblock_timeout=3000)
        a, b = self.caching_agents[:2]
        x = homed(23)
        lost = env.network.drop(lambda packet: Message.from_flits(packet.flits).kind == DATA
                                and Message.from_flits(packet.flits).header.dest_tile == a.tile, limit=1)
        await self.load(a, x, wait=False)
        await self.until(lambda: lost.packets, "DATA lost")
        a.reset(6, env.cycle)
        mark = env.cycle
        done = await self.load(b, x)
        assert done.ok
        assert self.sent(PROBE_SHARE, mark, dest=a.tile), "the entry was not left as granted"
        await self.log_has(ERR_UNBLOCK_TIMEOUT)
        await self.finish()


# RESET OF THE MEMORY TILE ALONE


@pyuvm.test()
class ResetInTraffic(HomeCase):
    """The memory tile resets alone under traffic with the memory port busy; recovery, an access in the
    first cycle after the walk, clean and invalidate by the tiles, the end of recovery, traffic again.

    The traffic is bounded (six tiles on sixteen lines), so its waits stay far below these timeouts, which
    follow the order of the coherence specification's bounds at this traffic's figures."""

    watchdog_cycles = 900000
    probe_timeout = 20000
    unblock_timeout = 20000
    remote_timeout = 100000

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(env.seed + 99)
        lines = [homed(24 + k // 8, LINE * (k % 8)) for k in range(16)]
        traffic = self.start_random(rng, lines, 3000)
        await self.cycles(rng.randrange(800, 1600))
        assert env.memory.outstanding(), "no DRAM access open at the reset"
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 12)
        env.regs.file.reset()
        for line in lines:
            env.scoreboard.forget(line, LINE)
        # an access queued for the first cycle the link opens, an APB access for the first cycle APB does
        first = self.raw(packet_message(READ, lines[0], 64, return_addr=window(RAW), noncoherent=1), at_open=True)
        dut.rst_ni.value = 1
        status = cocotb.start_soon(env.regs.read(reg.STATUS, mask=reg.STATUS_INIT_DONE, expect=reg.STATUS_INIT_DONE))
        await env.wait_open()
        await status
        await self.cycles(2)
        delivered = [packet for _, packet in env.inputs if packet.flits[0].data == first.flits()[0].data]
        assert delivered and delivered[0].delivered[0] == env.opened
        assert env.checker.tile_resets == 1
        await env.bring_up(recovery=True)
        replies = await self.reply(RAW, env.opened)
        assert replies[0].kind == RDATA and not replies[0].header.failure
        # the tiles go on through the reset and recovery mode
        await traffic
        # the tiles' waits time out; then every tile cleans and invalidates its lines
        await self.until(env.agents_idle, "agents idle after the reset", 2 * self.remote_timeout)
        for agent in self.caching_agents:
            for line in lines:
                await self.evict(agent, line)
        await env.end_recovery()
        await self.run_random(rng, lines, 1500)
        await self.finish()

    def start_random(self, rng, lines, count):
        return cocotb.start_soon(self.run_random(rng, lines, count, drain=False))

    async def run_random(self, rng, lines, count, drain=True):
        await random_traffic(self, rng, lines, count)
        if drain:
            await self.until(self.env.agents_idle, "random traffic drained", 400000)


def answers(reply, request):
    """Whether a reply header answers a request header."""
    if request.kind == READ:
        return reply.kind == RDATA and reply.target == (request.target if request.core else request.return_addr)
    if request.kind == WRITE:
        return reply.kind == ACK and request.ack_addr and reply.target == request.ack_addr
    kind = {GETS: DATA, GETM: DATA, PUTM: PUT_ACK}.get(request.kind)
    return (reply.kind == kind and reply.dest_tile == request.source_tile and reply.target == request.target
            and (reply.req_tag, reply.req_gen) == (request.req_tag, request.req_gen))


async def random_traffic(case, rng, lines, count, nc_lines=(), dma_share=0.3, gap=6):
    """Random loads, stores, evictions and DMA packets on the lines, one new operation every few cycles.
    Non-coherent packets go to nc_lines only, which no tile caches, as the software rules ask."""
    env = case.env
    for _ in range(count):
        line = rng.choice(lines)
        if case.dma_agents and rng.random() < dma_share:
            agent = rng.choice(case.dma_agents)
            nc = bool(nc_lines) and rng.random() < 0.4
            if nc:
                line = rng.choice(nc_lines)
            offset = rng.randrange(0, LINE, 4)
            block_end = PACKET - line % PACKET
            nbytes = rng.randint(1, min(block_end - offset, 128))
            if rng.random() < 0.5:
                agent.write(line + offset, pattern(rng.random(), nbytes), env.cycle, noncoherent=nc,
                            ack=rng.random() < 0.9, callback=Done(), expect_failure=None)
            else:
                agent.read(line + offset, nbytes, env.cycle, noncoherent=nc, callback=Done(), expect_failure=None)
        else:
            agent = rng.choice(case.caching_agents)
            offset = rng.randrange(0, LINE, 8)
            choice = rng.random()
            if choice < 0.45:
                agent.load(line + offset, 8, env.cycle, Done())
            elif choice < 0.9:
                agent.store(line + offset, pattern(rng.random(), 8), env.cycle, Done())
            else:
                agent.evict(line, env.cycle)
        await ClockCycles(env.dut.clk_i, rng.randint(1, gap))
    env.check_failures()


@pyuvm.test()
class ResetInStream(HomeCase):
    """The memory tile resets alone while non-coherent and coherent 256-byte streams fill the memory port,
    with write bursts cut; the isolator closes them, and the streams run again after bring-up."""

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(env.seed + 7)
        d0, d1 = self.dma_agents
        for index in range(96):
            base = homed(88 + index // 16, (index % 16) * PACKET)
            noncoherent = index % 4 != 0
            d0.write(base, pattern(index, PACKET), env.cycle, noncoherent=noncoherent, callback=Done(),
                     expect_failure=None)
            d1.read(base + 0x8000, PACKET, env.cycle, noncoherent=noncoherent, callback=Done(), expect_failure=None)
        await self.until(lambda: len(env.memory.outstanding(True)) >= 4, "write bursts open", 5000)
        await self.cycles(rng.randrange(0, 40))
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 10)
        env.regs.file.reset()
        dut.rst_ni.value = 1
        await env.wait_open()
        assert env.checker.tile_resets == 1
        assert env.checker.discarded, "no access was open at the reset"
        await env.bring_up()
        await self.until(env.agents_idle, "streams after the reset", 100000)
        for index in range(32):
            base = homed(88 + index // 16, (index % 16) * PACKET)
            d0.write(base, pattern(index + 500, PACKET), env.cycle, noncoherent=True, callback=Done())
            d1.read(base, PACKET, env.cycle, noncoherent=index % 2 == 0, callback=Done())
        await self.until(env.agents_idle, "streams after bring-up", 100000)
        env.log.info("reset closed %d accesses, %d write beats without strobes, %d DMA requests lost",
                     env.checker.discarded, env.checker.zero_beats, len(env.lost))
        await self.finish()


# NON-COHERENT BYPASS AND RATES


class RateCase(HomeCase):
    """Streams of 256-byte packets at full rate with the figures they reach."""

    async def _body(self):
        env = self.env
        env.network.jitter = 0
        env.network.latency = 2
        await super()._body()

    def figure(self, name, value, unit="B/cycle", target=None):
        text = f"FIGURE {name}: {value:.2f} {unit}" + (f" (target {target})" if target is not None else "")
        self.env.log.info(text)
        print(text, flush=True)

    def rdata_rate(self, since, steady=False):
        """RDATA payload bytes per cycle on the link, from the first to the last RDATA flit; steady leaves out
        the first and last eighth of the packets, where the stream fills and drains."""
        packets = [packet for packet in self.env.network.received if packet.sent[0] >= since
                   and Message.from_flits(packet.flits).kind == RDATA]
        packets.sort(key=lambda packet: packet.sent[0])
        if steady:
            packets = packets[len(packets) // 8 : len(packets) - len(packets) // 8]
        if not packets:
            return 0.0
        first = packets[0].sent[0] if steady else min(packet.sent[0] for packet in packets)
        last = packets[-1].sent[-1] if steady else max(packet.sent[-1] for packet in packets)
        nbytes = sum(Message.from_flits(packet.flits).header.nbytes for packet in packets)
        if steady:
            # from the first flit of the first packet to the first flit of the last, which its bytes follow
            nbytes -= Message.from_flits(packets[-1].flits).header.nbytes
            last = packets[-1].sent[0] - 1
        return nbytes / (last - first + 1)

    def write_rate(self, since, steady=False):
        """Bytes written to DRAM per cycle, from the first to the last W beat, or with steady over the middle
        three quarters of the bursts."""
        bursts = [burst for burst in self.env.memory.history if burst.write and burst.cycle >= since and burst.beats]
        bursts.sort(key=lambda burst: burst.due)
        if steady:
            bursts = bursts[len(bursts) // 8 : len(bursts) - len(bursts) // 8]
        if len(bursts) < 2:
            return 0.0
        landed = [burst.due - MEMORY_LATENCY for burst in bursts]
        if steady:
            # bytes of the bursts after the first, over the cycles between the first and the last landing
            nbytes = sum(bin(strobes).count("1") for burst in bursts[1:] for _, strobes, _ in burst.beats)
            return nbytes / (landed[-1] - landed[0])
        first = min(burst.cycle for burst in bursts)
        nbytes = sum(bin(strobes).count("1") for burst in bursts for _, strobes, _ in burst.beats)
        return nbytes / (landed[-1] - first + 1)

    async def stream(self, reads, writes, noncoherent=True, packets=256):
        env = self.env
        dma = self.dma_agents
        mark = env.cycle
        done = []
        for index in range(packets):
            base = homed(64 + index // 16, (index % 16) * PACKET)
            if reads:
                done.append(await self.dma_read(dma[0], base, PACKET, noncoherent=noncoherent, wait=False))
            if writes:
                done.append(await self.dma_write(dma[1], base + 0x80000, pattern(index, PACKET),
                                                 noncoherent=noncoherent, wait=False))
        await self.until(lambda: all(item.fired for item in done), "stream answered", 200000)
        return mark


@pyuvm.test()
class BypassReadRate(RateCase):
    async def body(self):
        mark = await self.stream(True, False)
        self.figure("bypass READ alone, whole run", self.rdata_rate(mark))
        self.figure("bypass READ alone", self.rdata_rate(mark, steady=True), target=28)
        await self.finish()
        assert self.rdata_rate(mark, steady=True) >= 28


@pyuvm.test()
class BypassWriteRate(RateCase):
    async def body(self):
        mark = await self.stream(False, True)
        self.figure("bypass WRITE alone, whole run", self.write_rate(mark))
        self.figure("bypass WRITE alone", self.write_rate(mark, steady=True), target=28)
        await self.finish()
        assert self.write_rate(mark, steady=True) >= 28


@pyuvm.test()
class BypassBothWays(RateCase):
    async def body(self):
        mark = await self.stream(True, True)
        self.figure("bypass READ with WRITE", self.rdata_rate(mark, steady=True), target="25.6 link bound")
        self.figure("bypass WRITE with READ", self.write_rate(mark, steady=True), target="25.6 link bound")
        await self.finish()


@pyuvm.test()
class CoherentStreams(RateCase):
    async def body(self):
        mark = await self.stream(True, False, noncoherent=False, packets=64)
        self.figure("coherent READ stream", self.rdata_rate(mark, steady=True))
        mark = await self.stream(False, True, noncoherent=False, packets=64)
        self.figure("coherent WRITE stream", self.write_rate(mark, steady=True))
        await self.finish()


@pyuvm.test()
class BypassMixed(RateCase):
    """Coherent 256-byte READs that hold every entry share the input with non-coherent READs."""

    async def body(self):
        env = self.env
        dma = self.dma_agents
        mark = env.cycle
        done = []
        for index in range(96):
            base = homed(80 + index // 16, (index % 16) * PACKET)
            nc = index % 2 == 1
            done.append(await self.dma_read(dma[index % 2], base, PACKET, noncoherent=nc, wait=False))
        await self.until(lambda: all(item.fired for item in done), "mixed stream answered", 200000)
        self.figure("mixed coherent and bypass READ", self.rdata_rate(mark, steady=True))
        await self.finish()


@pyuvm.test()
class BypassHeldByEntry(HomeCase):
    """A non-coherent WRITE to a line whose dirty write of a directory eviction is outstanding lands after
    it, so DRAM keeps the newer bytes."""

    async def body(self):
        env = self.env
        a, b, c = self.caching_agents[:3]
        dma = self.dma_agents[0]
        lines = set_lines(65, 9)
        victim = lines[0]
        # the victim held M by a; the other seven lines busy with held UNBLOCKs, so a must be the victim
        assert (await self.store(a, victim, pattern(160, 64))).ok
        hold = env.network.hold_in(lambda packet: packet.tag is not None and packet.tag.kind == UNBLOCK
                                   and packet.tag.header.target in lines[1:8])
        for line in lines[1:8]:
            await self.load(b, line, wait=False)
        await self.until(lambda: len(hold.packets) == 7, "seven UNBLOCKs held")
        slow = env.memory.hold(True, lambda burst: victim in burst.lines)
        await self.load(c, lines[8], wait=False)
        await self.until(lambda: slow.bursts, "the victim's dirty write issued")
        newer = pattern(161, 64)
        done = await self.dma_write(dma, victim, newer, noncoherent=True, wait=False)
        await self.cycles(600)
        assert not done.fired, "the non-coherent WRITE was acknowledged while the eviction's write was open"
        env.memory.release(slow)
        env.network.release_in(hold)
        await self.until(lambda: done.fired, "non-coherent WRITE acknowledged")
        assert done.ok
        await env.settle()
        assert env.dram.read(victim, LINE) == newer, "the eviction's late write landed over the newer bytes"
        await self.finish()


@pyuvm.test()
class NoReplyWrites(HomeCase):
    """WRITEs with ack address 0, coherent and not, beyond every slot and entry, then traffic that needs
    every slot and entry."""

    async def body(self):
        d0, d1 = self.dma_agents
        for index in range(40):
            await self.dma_write(d0, homed(96 + index // 16, (index % 16) * PACKET), pattern(170 + index, PACKET),
                                 noncoherent=index % 4 != 0, ack=False, wait=False)
        await self.until(d0.idle, "WRITEs without reply sent", 100000)
        done = []
        for index in range(24):
            done.append(await self.dma_read(d1, homed(104, index * 128 % 4096), 128, noncoherent=True, wait=False))
        for index in range(8):
            done.append(await self.dma_read(d1, homed(105, index * PACKET), PACKET, wait=False))
        await self.until(lambda: all(item.fired for item in done), "every slot and entry served again", 100000)
        await self.finish()


# CUT AND MALFORMED WRITES

WRITE_SLOTS = 24


def closing_flit():
    """The flit the network adds to close a packet cut by its sender's reset."""
    return Flit(REQUEST, 0, 1, 1, 0)


def write_flits(message, shape):
    """A WRITE's flits as they arrive: whole, cut after its head or after two data flits, or with one data
    flit too few or too many."""
    flits = message.flits()
    if shape == "head":
        return [flits[0], closing_flit()]
    if shape == "two":
        return flits[:3] + [closing_flit()]
    if shape == "few":
        flits = flits[:-1]
        flits[-1].tail = 1
        return flits
    if shape == "many":
        flits[-1].tail = 0
        extra = pattern(message.header.target, FLIT_BYTES)
        return flits + [Flit(REQUEST, 0, 1, 0, int.from_bytes(extra, "little"))]
    return flits


def dram_copy(dram):
    return {line: bytearray(data) for line, data in dram.lines.items()}


def dram_put(image, addr, data):
    for offset, value in enumerate(data):
        byte = addr + offset
        image.setdefault(byte - byte % LINE, bytearray(LINE))[byte % LINE] = value


def dram_differences(dram, expected):
    """Lines whose bytes differ from expected, as text; a line in neither reads 0."""
    problems = []
    for line in sorted(set(dram.lines) | set(expected)):
        seen = bytes(dram.lines.get(line, bytes(LINE)))
        want = bytes(expected.get(line, bytes(LINE)))
        wrong = [offset for offset in range(LINE) if seen[offset] != want[offset]]
        if wrong:
            problems.append(f"line {line:#x}: {len(wrong)} bytes from byte {wrong[0]} to {wrong[-1]} "
                            f"read {seen[wrong[0]:wrong[-1] + 1].hex()}, expected {want[wrong[0]:wrong[-1] + 1].hex()}")
    return problems


def landing_rows(shape, due):
    """Data flits of a shape that land, and those after them that may land or not. A malformed packet (a
    flit too few or too many, none poisoned) has no reply, and its rows before the flit that breaks its
    length may land (interface specification, Receiving errors)."""
    return {"two": (2, 0), "head": (0, 0), "few": (0, due - 2), "many": (0, due - 1)}[shape]


class WriteShapeCase(HomeCase):
    """WRITEs of nbytes sent by hand in the shapes of cases, (shape, noncoherent, core) each, one at a time
    to targets of their own once every WRITE slot has held another tile's packet. Each checks its reply and
    DRAM whole."""

    nbytes = 128
    cases = []
    other_home = False  # targets homed at another memory tile, so every WRITE is refused

    async def body(self):
        env = self.env
        # targets filled behind the home's back, so that no slot has held their bytes
        targets = [homed(130, index * PACKET) ^ (1 << 12 if self.other_home else 0) for index in range(len(self.cases))]
        for index, target in enumerate(targets):
            env.dram.write(target, pattern(280 + index, PACKET))
        await self.use_write_slots(132)
        for index, (shape, noncoherent, core) in enumerate(self.cases):
            await self.send_shape(targets[index], shape, noncoherent, core, 290 + index)
        malformed = sum(1 for shape, _, _ in self.cases if shape in ("few", "many"))
        await env.regs.read(reg.err_count(ERR_POISON), expect=len(self.cases) - malformed)
        await env.regs.read(reg.err_count(ERR_MALFORMED), expect=malformed)
        await self.finish()

    async def use_write_slots(self, page):
        """Full-packet non-coherent WRITEs of both DMA tiles, twice as many as there are slots, all at once."""
        done = []
        for index in range(2 * WRITE_SLOTS):
            addr = homed(page + index // 16, index % 16 * PACKET)
            done.append(await self.dma_write(self.dma_agents[index % 2], addr, pattern(300 + index, PACKET),
                                             noncoherent=True, wait=False))
        await self.until(lambda: all(item.fired for item in done), "earlier WRITEs acknowledged")
        assert all(item.ok for item in done), "an earlier WRITE failed"
        await self.env.settle()

    async def send_shape(self, target, shape, noncoherent, core, seed):
        env = self.env
        nbytes = self.nbytes
        malformed = shape in ("few", "many")
        rows, free = (0, 0) if self.other_home else landing_rows(shape, data_flits(target, nbytes))
        tag = seed & 0xFF
        fields = dict(dest_tile=HOME_TILE, source_tile=RAW, incarnation=5, noncoherent=int(noncoherent))
        if core:
            fields.update(core=1, core_tag=tag)
        else:
            fields.update(ack_addr=window(RAW) + 0x40 * tag)
        data = pattern(seed, nbytes)
        message = packet_message(WRITE, target, nbytes, data, **fields)
        expected = dram_copy(env.dram)
        dram_put(expected, target, data[: rows * FLIT_BYTES])
        what = f"{'non-coherent' if noncoherent else 'coherent'} WRITE of {nbytes} bytes at {target:#x} ({shape})"
        mark = env.cycle
        self.raw_flits(write_flits(message, shape))
        if malformed:
            await self.cycles(1500)
        else:
            await self.reply(RAW, mark)
        await env.settle()
        # a row that may land is taken whole or not at all
        for row in range(rows, rows + free):
            bytes_in = data[row * FLIT_BYTES : (row + 1) * FLIT_BYTES]
            if env.dram.read(target + row * FLIT_BYTES, FLIT_BYTES) == bytes_in:
                dram_put(expected, target + row * FLIT_BYTES, bytes_in)
        replies = self.replies_to(RAW, mark)
        if malformed:
            assert not replies, f"{what}: malformed, answered by {replies[0]}"
        else:
            assert len(replies) == 1, f"{what}: {len(replies)} replies"
            header = replies[0].header
            assert replies[0].kind == ACK and header.error and header.failure, f"{what}: answered by {replies[0]}"
            assert header.nbytes == nbytes and header.core == int(core), f"{what}: answered by {replies[0]}"
            assert header.core_tag == tag if core else header.target == fields["ack_addr"], f"{what}: {replies[0]}"
        problems = dram_differences(env.dram, expected)
        assert not problems, f"{what}: DRAM differs in " + "; ".join(problems[:6])


@pyuvm.test()
class CutWriteAfterTwoFlits(WriteShapeCase):
    """A non-coherent WRITE of 128 bytes with the core flag, cut by its sender's reset after two data flits:
    those two rows land, the others keep their bytes, and a failure ACK follows."""

    cases = [("two", True, True)]


@pyuvm.test()
class CutWriteAfterHead(WriteShapeCase):
    """A non-coherent WRITE of 128 bytes with the core flag, cut right after its head: nothing lands and a
    failure ACK follows."""

    cases = [("head", True, True)]


@pyuvm.test()
class BypassWriteFlitShort(WriteShapeCase):
    """A non-coherent WRITE of 128 bytes with the core flag and one data flit too few: malformed, no reply,
    and only its first two rows may land."""

    cases = [("few", True, True)]


@pyuvm.test()
class BypassWriteFlitLong(WriteShapeCase):
    """A non-coherent WRITE of 128 bytes with the core flag and one data flit too many: malformed, no reply,
    and only its first three rows may land."""

    cases = [("many", True, True)]


@pyuvm.test()
class CutCoherentWrites(WriteShapeCase):
    """Coherent WRITEs of 128 bytes with the core flag, cut after two data flits and after the head."""

    cases = [("two", False, True), ("head", False, True)]


@pyuvm.test()
class BypassWriteFlitCounts(WriteShapeCase):
    """Non-coherent WRITEs of 152 bytes (five data flits) with four and six, with the core flag or an ack
    address: malformed and no reply."""

    nbytes = 152
    cases = [(shape, True, core) for shape in ("few", "many") for core in (True, False)]


@pyuvm.test()
class CoherentWriteFlitCounts(WriteShapeCase):
    """Coherent WRITEs of 152 bytes with four and six data flits, with the core flag or an ack address."""

    nbytes = 152
    cases = [(shape, False, core) for shape in ("few", "many") for core in (True, False)]


@pyuvm.test()
class RefusedWriteFlitCounts(WriteShapeCase):
    """WRITEs of 152 bytes for lines that another home serves, with four and six data flits: malformed goes
    first, so each is logged MALFORMED alone, answered by nothing and writes nothing."""

    nbytes = 152
    other_home = True
    cases = [(shape, noncoherent, True) for shape in ("few", "many") for noncoherent in (True, False)]

@pyuvm.test()
class WritePartOfBadWord(HomeCase):
    """A coherent WRITE to a line whose owner answers dirty with a word marked bad: one byte of that word gets
    a failure ACK and DRAM keeps its older copy of the word; all eight bytes make the word good; a WRITE
    beside the word writes its bytes, and the word keeps its older copy."""

    async def body(self):
        env = self.env
        a = self.caching_agents[0]
        dma = self.dma_agents[0]
        word = 3
        cases = [(word * 8 + 3, 1, True), (word * 8, 9, False), (word * 8 + 8, 4, False)]
        for index, (offset, nbytes, failure) in enumerate(cases):
            x = homed(139, index * LINE)
            older = pattern(330 + index, LINE)
            assert (await self.dma_write(dma, x, older)).ok
            owner = pattern(340 + index, LINE)
            assert (await self.store(a, x, owner)).ok
            assert self.state(a, x) == LineState.M
            a.lines[x].bad_words = 1 << word
            env.scoreboard.forget(x + word * 8, 8)
            # the dirty answer merged under the packet's bytes, and the bad word old unless the packet covers it
            data = pattern(350 + index, nbytes)
            expected = dram_copy(env.dram)
            dram_put(expected, x, owner)
            dram_put(expected, x + offset, data)
            if not (offset <= word * 8 and offset + nbytes >= word * 8 + 8):
                dram_put(expected, x + word * 8, older[word * 8 : word * 8 + 8])
            mark = env.cycle
            done = await self.dma_write(dma, x + offset, data, core=True)
            assert self.sent(PROBE_INV, mark, dest=a.tile), f"WRITE at {x + offset:#x}: the owner was not probed"
            acks = self.sent(ACK, mark, dest=dma.tile)
            assert len(acks) == 1, f"WRITE at {x + offset:#x}: {len(acks)} ACKs"
            header = acks[0].header
            assert header.nbytes == nbytes, f"WRITE at {x + offset:#x}: ACK credits {header.nbytes} bytes"
            assert (header.error, header.failure) == (int(failure), int(failure)), \
                f"WRITE of {nbytes} bytes at {x + offset:#x} over part of bad word {word}: ACK {acks[0]}"
            assert done.ok != failure
            await env.settle()
            problems = dram_differences(env.dram, expected)
            assert not problems, f"WRITE at {x + offset:#x}: DRAM differs in " + "; ".join(problems[:6])
        await self.finish()


# RANDOM


class RandomCase(HomeCase):
    count = 1500
    lines_used = 24

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 13 + 7)
        env.network.set_stall(0.2)
        env.network.gaps = 0.1
        env.memory.busy = 0.2
        env.memory.gaps = 0.1
        # a few lines in a few sets, some packets spanning lines
        sets = [rng.randrange(SETS) for _ in range(3)]
        lines = [line_in_set(rng.choice(sets), rng.randrange(1, 4)) for _ in range(self.lines_used)]
        lines += [homed(120, LINE * k) for k in range(4)]
        nc_lines = [homed(121, LINE * k) for k in range(8)]
        await random_traffic(self, rng, sorted(set(lines)), self.count, nc_lines)
        await self.until(env.agents_idle, "random traffic drained", 400000)
        await self.finish()


@pyuvm.test()
class RandomShort(RandomCase):
    pass


@pyuvm.test()
class EnableCleared(RandomCase):
    """ENABLE cleared under traffic: started transactions end, requests wait, replies are still taken."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 29 + 1)
        lines = [homed(126, LINE * k) for k in range(12)]
        nc_lines = [homed(127, LINE * k) for k in range(4)]
        traffic = cocotb.start_soon(random_traffic(self, rng, lines, 1200, nc_lines, gap=3))
        for _ in range(2):
            await self.cycles(rng.randrange(600, 1200))
            assert await env.regs.write(reg.HOME_CONTROL, 0)
            paused = env.cycle
            await self.cycles(3000)
            # a request whole in the input after the write (a few cycles of slack) waits for ENABLE
            waiting = [Message.from_flits(packet.flits).header for cycle, packet in env.inputs
                       if cycle > paused + 4 and packet.cls == REQUEST]
            for cycle, message in env.outputs:
                if cycle > paused:
                    answered = [request for request in waiting if answers(message.header, request)]
                    assert not answered, f"{message} answered {answered[0]}, which came while ENABLE was clear"
            assert await env.regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)
        await traffic
        await self.until(env.agents_idle, "random traffic drained", 400000)
        await self.finish()


@pyuvm.test()
class RandomBackpressure(RandomCase):
    """One output credit per class, slow draining, a busy memory with gaps, and the link input with gaps."""

    async def _body(self):
        env = self.env
        env.network.credits = 1
        await super()._body()

    async def body(self):
        env = self.env
        env.network.set_stall(0.6)
        env.network.gaps = 0.3
        env.memory.busy = 0.5
        env.memory.gaps = 0.4
        rng = random.Random(env.seed * 17 + 3)
        lines = [line_in_set(rng.randrange(SETS), 1) for _ in range(6)] + [homed(122, LINE * k) for k in range(6)]
        nc_lines = [homed(123, LINE * k) for k in range(6)]
        await random_traffic(self, rng, lines, self.count, nc_lines, gap=3)
        await self.until(env.agents_idle, "random traffic drained", 400000)
        await self.finish()


@pyuvm.test()
class RandomErrors(RandomCase):
    """Random traffic with DRAM read and write errors on some bursts."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 19 + 5)
        chance = random.Random(env.seed * 23 + 1)
        env.memory.fail(False, lambda burst: chance.random() < 0.05, beats=(0,), count=10**6)
        env.memory.fail(True, lambda burst: chance.random() < 0.05, count=10**6)
        lines = [line_in_set(rng.randrange(SETS), 1) for _ in range(8)] + [homed(124, LINE * k) for k in range(4)]
        nc_lines = [homed(125, LINE * k) for k in range(6)]
        await random_traffic(self, rng, lines, self.count, nc_lines)
        await self.until(env.agents_idle, "random traffic drained", 400000)
        await self.finish()


@pyuvm.test()
class RandomLong(RandomCase):
    count = 20000
    watchdog_cycles = 3000000
