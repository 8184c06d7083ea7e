import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.cached import line_of
from dv.model.params import OKAY, ST_SCRATCHPAD
from dv.model.tile import Region, region_for
from dv.net.packet import OP_ACK, OP_WRITE, Header

from .env import SETS, TILE_ID, last_flit_cycle, send_held, window
from .memory import DMA_IDS
from .tb_cache_memory import UNCACHED_BASE
from .tb_direct_dram import OTHER_DOMAIN, PEER, PEER_INDEX, RECONF_START, RECONF_UNLOCK, DirectTest
from .tb_cache_top import ALIAS, DOMAIN

REGION_INDEX = 28
REGION_OFFSET = 0x4000
REGION_WAY = 2
REGION_LOG2 = 10
STALL_CYCLES = 3000
BURST_BYTES = 512
PACKET_BYTES = 256
COUNTER_STICKY = 1 << 6
STATE_LSB = 39 - 6 - (SETS.bit_length() - 1)  # state above the metadata at the control alias


class RelockTest(DirectTest):
    """A write to a scratchpad region is looked up under its owner and then stalled: the memory holds back
    the rest of a DRAM burst, or the link the rest of a WRITE packet. Meanwhile software unlocks the region
    and locks its way and sets again for another domain. The walk must not issue its first line op before
    the write has reached its bank, so RECONF_STATUS.BUSY stays high through the stall, and no byte of the
    write may appear in the region of the new owner, whose lines were zeroed by the lock. In the by_commit
    variants software removes the entry with a commit instead, and the lock walk that follows must wait the
    same way before its first line op. In the commit_in_wait variant software commits an unrelated entry again
    while the unlock waits, and the flip that commit asks for must not end the walk's wait early."""

    by_commit = False
    commit_in_wait = False

    async def destination(self):
        region = await self.open_remote_scratchpad(REGION_INDEX, REGION_OFFSET, REGION_WAY, size_log2=REGION_LOG2)
        for line in range(region.base, region.limit, 64):
            self.env.model.volatile.add(line)
        return region

    async def walk_status(self):
        return await self.env.regs.read(reg.RECONF_STATUS, check=False)

    async def wait_walk(self, limit=20000):
        """Cycle of the first read that shows BUSY low."""
        env = self.env
        start = env.port.cycle
        while env.port.cycle - start < limit:
            status = await self.walk_status()
            if not status & reg.COMMAND_BUSY:
                assert status & reg.COMMAND_DONE, f"walk ended with RECONF_STATUS {status:#x}"
                return env.port.cycle
        raise AssertionError(f"walk still busy after {limit} cycles")

    async def relock(self, region, resume, last_arrival):
        """During the stall, unlock and lock again for OTHER_DOMAIN, or remove the entry by a commit and lock
        at once. Returns (BUSY fell inside the stall, cycle BUSY was seen low after the first walk, cycle the
        write's last part arrived)."""
        env = self.env
        other = region_for(region.base, REGION_LOG2, REGION_WAY, OTHER_DOMAIN, 1, 1, 1, 1)
        if self.by_commit:
            await env.regs.program(REGION_INDEX, Region())
            await env.regs.commit(REGION_INDEX)
            await env.regs.program(REGION_INDEX, other)
            await env.regs.write(reg.RECONF_CONTROL, REGION_INDEX << 8 | RECONF_START)
        else:
            await env.regs.write(reg.RECONF_CONTROL, REGION_INDEX << 8 | RECONF_UNLOCK | RECONF_START)
        if self.commit_in_wait:
            await env.regs.commit(PEER_INDEX)
            draining = await env.regs.read(reg.ART_COMMIT) & reg.ART_COMMIT_DRAINING
            assert draining, "ART_COMMIT.DRAINING read 0 after a commit made while the WRITE is held"
        stall_end = env.port.cycle + STALL_CYCLES
        fell = None
        while env.port.cycle < stall_end:
            if not await self.walk_status() & reg.COMMAND_BUSY:
                fell = env.port.cycle
                break
        if fell is not None:
            # the walk did not wait: relock at once, so a late row meets the new owner's lines
            if not self.by_commit:
                await env.make_scratchpad(REGION_INDEX, other)
            await ClockCycles(env.dut.clk_i, 100)
            resume()
            return True, fell, await last_arrival()
        resume()
        fell = await self.wait_walk()
        arrival = await last_arrival()
        if not self.by_commit:
            await env.make_scratchpad(REGION_INDEX, other)
        return False, fell, arrival

    async def new_owner_bytes(self, region):
        answer = await self.read(region.base, 1 << REGION_LOG2, domain=OTHER_DOMAIN)
        assert answer.resp == OKAY, f"the new owner's read of its region answered {answer.resp}"
        state, _ = await self.load_word(region.base | ALIAS, domain=OTHER_DOMAIN)
        assert state >> STATE_LSB & 7 == ST_SCRATCHPAD, f"control word {state:#x} after the lock"
        return answer.data

    @staticmethod
    def verdict(early, fell, arrival, data, outcome):
        cocotb.log.info("BUSY seen low at cycle %d, the write's last part arrived at cycle %d", fell, arrival)
        problems = []
        if early:
            problems.append(f"RECONF_STATUS.BUSY fell at cycle {fell}, inside the stall, before the write's last "
                            f"part arrived at cycle {arrival}")
        elif fell <= arrival:
            problems.append(f"BUSY fell at cycle {fell}, before the write's last part arrived at {arrival}")
        written = [offset for offset, value in enumerate(data) if value]
        if written:
            problems.append(f"{len(written)} bytes of the old owner's write in the new owner's region, first at "
                            f"offset {written[0]:#x}")
        if outcome:
            problems.append(outcome)
        return problems


@pyuvm.test()
class RelockMidDramBurst(RelockTest):
    """TOP-RELOCK: an own-tile DRAM burst of 16 rows into the region, its R channel stalled after five beats for
    STALL_CYCLES, with the unlock and the relock inside the stall."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 90)
        regions, control = await self.setup(ways=(1,))
        region = await self.destination()
        size = BURST_BYTES
        source = UNCACHED_BASE + 0x44000
        self.fill(source, size, rng)
        counter_line = control + 64
        await self.counter(counter_line, -size)
        env.model.volatile.add(line_of(counter_line))
        stall = env.memory.stall_reads(lambda burst: burst.ident in DMA_IDS, after=5)
        fire = env.port.cycle
        transfer = await self.fire(control, size, source, region.base, counter_line)
        assert not transfer.refused, transfer.reason
        for _ in range(2000):
            if stall.burst is not None and any(len(item.data_cycles) == 5 for item in env.port.dma_reads(fire)):
                break
            await RisingEdge(env.dut.clk_i)
        assert stall.burst is not None, "no DRAM burst reached the stall"
        await ClockCycles(env.dut.clk_i, 100)

        async def last_beat():
            await self.memory_quiet()
            burst = [item for item in env.port.dma_reads(fire) if item.ident == stall.burst.ident][0]
            assert len(burst.data_cycles) == burst.length + 1
            return burst.data_cycles[-1]

        early, fell, arrival = await self.relock(region, env.memory.resume_reads, last_beat)
        await ClockCycles(env.dut.clk_i, 400)
        data = await self.new_owner_bytes(region)

        # the burst lands whole before the walk's line ops, or is refused; either way it adds once or not at all
        value, _ = await self.load_word(counter_line)
        meta, _ = await self.load_word(counter_line | ALIAS)
        outcome = ""
        if (value, meta & COUNTER_STICKY) not in ((0, 0), (-size & (2**64 - 1), COUNTER_STICKY)):
            outcome = f"ack counter {value:#x} with sticky bit {meta >> 6 & 1}"
        problems = self.verdict(early, fell, arrival, data, outcome)
        assert not problems, "\n".join(problems)
        await env.settle()


@pyuvm.test()
class RelockMidNetworkWrite(RelockTest):
    """TOP-RELOCK: a peer's 256-byte WRITE into the region, its link stalled after the head and two data flits for
    STALL_CYCLES, with the unlock and the relock inside the stall. The ACK goes back to the peer."""

    peer = True

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 91)
        await self.setup(ways=(1,))
        region = await self.destination()
        target = region.base + PACKET_BYTES
        ack = window(PEER) + 0x40
        header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_WRITE, length=PACKET_BYTES - 1,
                        domain=DOMAIN, target=target, ack_addr=ack)
        pause = await send_held(env.dut.clk_i, env.network, env.peer.send, header, rng.randbytes(PACKET_BYTES))

        async def last_flit():
            return await last_flit_cycle(env.dut.clk_i, env.network, pause, lambda: env.port.cycle)

        def resume():
            env.network.resume(pause)

        early, fell, arrival = await self.relock(region, resume, last_flit)
        await ClockCycles(env.dut.clk_i, 400)
        data = await self.new_owner_bytes(region)
        acks = [packet.header for packet in env.peer.received if packet.header.opcode == OP_ACK]
        outcome = ""
        if len(acks) != 1 or acks[0].target != ack or acks[0].nbytes != PACKET_BYTES:
            outcome = f"ACKs to the peer: {[str(header) for header in acks]}"
        problems = self.verdict(early, fell, arrival, data, outcome)
        assert not problems, "\n".join(problems)
        await env.settle()


@pyuvm.test()
class RelockByCommitMidDramBurst(RelockMidDramBurst):
    by_commit = True


@pyuvm.test()
class RelockByCommitMidNetworkWrite(RelockMidNetworkWrite):
    by_commit = True


@pyuvm.test()
class RelockCommitInWaitMidNetworkWrite(RelockMidNetworkWrite):
    commit_in_wait = True
