"""Core remote ops whose replies come long after REMOTE_TIMEOUT, in either build."""

import random

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import ERR_LOCAL_ACCESS, ERR_STALE_REPLY, ERR_TIMEOUT, KIND_NONCACHEABLE, SLVERR
from dv.model.tile import Region
from dv.net.memory_tile import MemoryTile
from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, tile_of

from .env import TILE_ID, window
from .link_env import LinkTest
from .tb_cache_top import DOMAIN, CoreTest
from .tb_spm_top import SpmTest

LATE_TILE = 13
LATE_INDEX = 30
REMOTE_TIMEOUT = 40
INCARNATION = 0x21
OPS = 96
# Ops issued between a request and its reply. The reply comes while the op that many later is in flight,
# whatever the spacing of the ops in cycles, and 32 and 64 are among the lags, because a tag that holds
# fewer generations wraps at such a power of two.
LAGS = (32, 1, 64, 2, 16, 33, 4, 31, 8, 63, 65, 3)


class LatePeer(MemoryTile):
    """Another tile whose window serves core READs and WRITEs from a byte store. It holds the reply to its
    k-th request, with that request's core tag and incarnation, until request k + lags[k mod len(lags)] has
    arrived, and the replies still held when the ops end until release(). It rewrites the bytes a READ read
    once it has read them."""

    def __init__(self, lags, log):
        super().__init__(latency=0, log=log)
        self.lags = lags
        self.requests = 0
        self.held = []  # (request that releases it, flits)
        self.reads = 0

    def _allowed(self, header, write):
        return tile_of(header.target) == self.tile

    def _reply(self, cycle, reply, request, failed, payload=None):
        super()._reply(cycle, reply, request, failed, payload)
        _, flits = self.outbox.pop()
        index = self.requests
        self.held.append((index + self.lags[index % len(self.lags)], flits))

    def receive(self, packet, cycle):
        super().receive(packet, cycle)
        header = packet.header
        if header.opcode == OP_READ:
            self.reads += 1
            self.write(header.target, pattern(self.reads, header.nbytes))
        self.release(cycle, upto=self.requests)
        self.requests += 1

    def release(self, cycle, upto=None):
        due = [flits for when, flits in self.held if upto is None or when <= upto]
        self.held = [(when, flits) for when, flits in self.held if upto is not None and when > upto]
        self.outbox += [(cycle, flits) for flits in due]


def pattern(index, nbytes):
    return bytes((0x20 * index + 7 * offset) & 0xFF for offset in range(nbytes))


class LateRepliesTest(CoreTest):
    """One address A in the window of a tile whose every reply comes after REMOTE_TIMEOUT, each while a later
    op to A is in flight, up to 65 ops later. Each core op to A, issued after the one before it has answered,
    must answer SLVERR at its timeout and be logged as a timeout, and every reply must be dropped and logged
    as a stale reply, however many ops to A lie between the reply and its own op. The model knows the tile is
    late, so every answer that the scoreboard sees must be SLVERR."""

    store_ops = False
    lags = LAGS
    watchdog_cycles = 200000

    async def body(self):
        env = self.env
        await env.reset()
        rng = random.Random(env.seed + 61)
        await env.regs.write(reg.INCARNATION, INCARNATION)
        await env.regs.write(reg.REMOTE_TIMEOUT, REMOTE_TIMEOUT)
        await env.regs.program(LATE_INDEX, Region(1, KIND_NONCACHEABLE, 32, window(LATE_TILE), 0, DOMAIN, 1, 1, 0, 0))
        await env.regs.commit(LATE_INDEX)
        peer = LatePeer(self.lags, env.log)
        env.network.attach_model(LATE_TILE, peer)
        env.model.late_tiles.add(LATE_TILE)
        replies = []
        env.network.on_delivered.append(lambda packet: self.reply_delivered(packet, replies))
        target = window(LATE_TILE) + 0x1240
        peer.write(target, pattern(0, 32))

        for index in range(OPS):
            env.log.info("op %d to %#x", index, target)
            if self.store_ops:
                answer = await self.write(target, bytes(rng.randrange(256) for _ in range(32)), ident=index % 8)
            else:
                answer = await self.read(target, 32, ident=index % 8)
            # the scoreboard has checked the answer against the model already
            assert answer.resp == SLVERR, f"op {index} answered {answer.resp}"

        # the replies still held come long after their ops
        await ClockCycles(env.dut.clk_i, 200)
        peer.release(env.network.cycle)
        for _ in range(2000):
            await RisingEdge(env.dut.clk_i)
            if len(replies) == OPS and env.network.idle():
                break
        await ClockCycles(env.dut.clk_i, 40)
        await env.settle()
        assert not peer.errors, peer.errors[:3]
        problems = []
        model = env.model
        if model.late_sent + model.late_refused != OPS:
            problems.append(f"the model took {model.late_sent + model.late_refused} of {OPS} ops")
        if peer.requests != model.late_sent:
            problems.append(f"{peer.requests} requests reached the late tile, model {model.late_sent}")
        if len(replies) != peer.requests:
            problems.append(f"{len(replies)} replies reached the tile for {peer.requests} requests")
        problems += self.early_answers()
        problems += await self.logged(target)
        assert not problems, "\n".join(problems)

    def reply_delivered(self, packet, replies):
        header = packet.header
        if packet.dest == TILE_ID and header.core and header.opcode in (OP_ACK, OP_RDATA):
            replies.append(header)
            self.env.model.receive(header)

    def early_answers(self):
        """Ops that answered before their timeout, other than those the model refuses at once. In these tests
        an op is refused only once the replies held reach a guard's generations, and from then on every op is."""
        sent = self.env.model.late_sent
        early = [(index, first - start) for index, (start, first, _) in enumerate(self.env.scoreboard.latencies)
                 if first - start < REMOTE_TIMEOUT and index < sent]
        if not early:
            return []
        return [f"{len(early)} loads answered before REMOTE_TIMEOUT, the first (load, cycles from AR): {early[:4]}"]

    async def logged(self, target):
        """The error log against the model: status, the counts of the classes in play, and the first timeout's
        address and source. The specification gives no address or requester for a stale core reply, so those
        are not compared."""
        regs = self.env.regs
        errors = self.env.model.errors
        problems = []
        status = await regs.read(reg.ERR_STATUS, check=False)
        if status != errors.status:
            problems.append(f"ERR_STATUS {status:#x}, model {errors.status:#x}")
        for cls, name in ((ERR_TIMEOUT, "TIMEOUT"), (ERR_STALE_REPLY, "STALE_REPLY"), (ERR_LOCAL_ACCESS, "LOCAL_ACCESS")):
            count = await regs.read(reg.err_count(cls), check=False)
            if count != errors.count[cls]:
                problems.append(f"{name} counted {count}, model {errors.count[cls]}")
        first = errors.first[ERR_TIMEOUT]
        logged = await regs.read(reg.err_addr_lo(ERR_TIMEOUT), check=False)
        logged |= await regs.read(reg.err_addr_hi(ERR_TIMEOUT), check=False) << 32
        if logged != first.addr:
            problems.append(f"TIMEOUT first at {logged:#x}, model {first.addr:#x}")
        source = await regs.read(reg.err_source(ERR_TIMEOUT), check=False)
        if source != first.source:
            problems.append(f"TIMEOUT source {source:#x}, model {first.source:#x}")
        return problems


class LateAcksTest(LateRepliesTest):
    store_ops = True


# CACHE BUILD


@pyuvm.test()
class CacheLateReadsAfterTimeout(LinkTest, LateRepliesTest):
    """96 loads of 32 bytes to one address, REMOTE_TIMEOUT at 40, each RDATA coming while a later load is in
    flight: each load answers SLVERR at its timeout, never OKAY on the RDATA of an earlier load, and each RDATA
    is a stale reply."""


@pyuvm.test()
class CacheLateAcksAfterTimeout(LinkTest, LateAcksTest):
    """96 stores of 32 bytes to one address, REMOTE_TIMEOUT at 40, each ACK coming while a later store is in
    flight: each store answers SLVERR at its timeout, never OKAY on the ACK of an earlier store, and each ACK
    is a stale reply."""


# SPM BUILD


@pyuvm.test()
class SpmLateReadsAfterTimeout(SpmTest, LateRepliesTest):
    """CacheLateReadsAfterTimeout in the spm build."""


@pyuvm.test()
class SpmLateAcksAfterTimeout(SpmTest, LateAcksTest):
    """CacheLateAcksAfterTimeout in the spm build."""


# EVERY REPLY AFTER THE LAST OP


@pyuvm.test()
class CacheRepliesAfterAllOps(LinkTest, LateRepliesTest):
    """96 loads of 32 bytes to one address, REMOTE_TIMEOUT at 40, every RDATA held until all 96 have answered:
    the first 32 loads go out and answer SLVERR at their timeout, the other 64 find every generation of their
    guard held and answer SLVERR at once as local access errors, and each RDATA is a stale reply."""

    lags = (OPS,)


@pyuvm.test()
class SpmRepliesAfterAllOps(SpmTest, LateRepliesTest):
    """CacheRepliesAfterAllOps in the spm build."""

    lags = (OPS,)
