"""Miss unit answers and remote op completions meeting on the core port's shared return path, cache build."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.model.cached import CachedRegisters, CachedTileModel
from dv.model.params import ERR_LOCAL_ACCESS, OKAY, SLVERR
from dv.model.tile import BeatResult
from dv.net.link import LinkPins, NetworkDriver
from dv.net.memory_tile import MemoryTile
from dv.net.network import Network
from dv.net.packet import OP_RDATA, tile_of

from .env import TILE_ID, SETS, release_from_env, window
from .tb_cache_memory import REMOTE_TILE, CacheTest, MemoryEnv, cached_line
from .tb_cache_top import DOMAIN

MISS_WAIT_BOUND = 4  # cycles in a row the specification lets a miss unit answer be refused
PEER_BYTES = 0x4000
REMOTE_READS = 4  # one per remote op the core port keeps in flight
EMPTY_BEATS = 16
OFFSETS = range(-12, 13)  # cycles from the release of the held RDATAs to the release of the refill data


class PeerTile(MemoryTile):
    """Another tile whose window answers core READs from a byte store."""

    def _allowed(self, header, write):
        return tile_of(header.target) == self.tile


class ReturnPathModel(CachedTileModel):
    """The cached model with the peer tile's window: loads read the peer's store, stores carry no bytes."""

    def __init__(self, *args, peer=None, **kwargs):
        self.peer = peer
        super().__init__(*args, **kwargs)

    @staticmethod
    def _peer_window(addr):
        return tile_of(addr) == REMOTE_TILE

    def read_beat(self, addr, nbytes, domain=0, privileged=False, log=True, size=None):
        if not self._peer_window(addr):
            return super().read_beat(addr, nbytes, domain, privileged, log, size)
        if self._lookup(addr, False, domain, privileged, False) is None:
            self._fault(addr, domain, log=log)
            return BeatResult(SLVERR, None)
        return BeatResult(OKAY, self.peer.read(addr, nbytes))

    def write_beat(self, addr, data, strobes, domain=0, privileged=False, exclusive=False, size=None):
        """A remote store with bytes answers OKAY once its WRITE is acknowledged; the peer's byte store then
        holds what landed, and the test checks it. Strobes that are not one run refuse the beat."""
        if not self._peer_window(addr):
            return super().write_beat(addr, data, strobes, domain, privileged, exclusive, size)
        if self._lookup(addr, True, domain, privileged, False) is None:
            self._fault(addr, domain)
            return SLVERR
        run = strobes >> ((strobes & -strobes).bit_length() - 1) if strobes else 0
        if run & (run + 1):
            self._fault(addr, domain)
            return SLVERR
        return OKAY


class ReturnPathEnv(MemoryEnv):
    def build_phase(self):
        super().build_phase()
        self.peer = PeerTile(latency=2, log=self.log)
        self.model = ReturnPathModel(TILE_ID, SETS, release_from_env(), memory_view=self.memory_view, peer=self.peer)
        self.registers = CachedRegisters(self.model)
        self.scoreboard.model = self.model

    def attach_peer(self):
        """Network with the peer tile; before the first reset."""
        self.network = Network([TILE_ID], latency=4, seed=self.seed, log=self.log)
        self.network.attach_model(REMOTE_TILE, self.peer)
        NetworkDriver(self.dut.clk_i, {TILE_ID: LinkPins(self.dut, "")}, self.network).start()


@pyuvm.test()
class MissAnswersUnderRemoteReads(CacheTest):
    """Missing loads whose answers meet a train of remote op completions. Four remote loads hold their RDATA
    in the network while a refill's data is held at the memory port, and a burst of remote stores without
    bytes waits behind them for the remote ops to complete. The RDATAs take two flits each, so NI-out's
    completions of the loads fill every other cycle, and the stores, which NI-out answers at once, fill the
    others. The refill data is released from 12 cycles before to 12 cycles after the RDATAs, so the load's
    answer meets the train at every phase. Every load returns its data, and no miss unit answer is refused
    for more cycles in a row than the specification allows."""

    def build_phase(self):
        self.env = ReturnPathEnv("env", self)

    async def watch_answers(self):
        answers = self.env.dut.u_tile.g_miss.u_miss.u_answers
        refused = 0
        while True:
            await RisingEdge(self.env.dut.clk_i)
            await ReadOnly()
            if int(answers.answer_valid.value) and not int(answers.answer_take.value):
                refused += 1
                self.longest = max(self.longest, refused)
            else:
                if refused:
                    self.met += 1
                refused = 0

    async def wait_until(self, done, what, limit=2000):
        for _ in range(limit):
            if done():
                return
            await RisingEdge(self.env.dut.clk_i)
        raise AssertionError(f"{what} not seen within {limit} cycles")

    async def body(self):
        env = self.env
        env.attach_peer()
        await env.reset()
        await self.open_dram(uncached=False)
        await self.open_remote_window()
        rng = random.Random(env.seed + 44)
        peer_base = window(REMOTE_TILE)
        env.peer.write(peer_base, bytes(rng.randrange(256) for _ in range(PEER_BYTES)))
        self.longest = 0
        self.met = 0
        cocotb.start_soon(self.watch_answers())

        for trial, offset in enumerate(OFFSETS):
            line = cached_line(2 + trial, 1 + trial % 3)
            self.fill_lines([line], rng)
            hold = env.network.hold(lambda header: header.opcode == OP_RDATA, limit=REMOTE_READS)
            env.memory.r.pause = True
            load = self.issue_read(line, 64, ident=0)
            await self.wait_until(lambda: env.memory.r.count() >= 2, f"refill data of {line:#x}", limit=1000)

            block = peer_base + 0x400 * (trial % (PEER_BYTES // 0x400))
            reads = [self.issue_read(block + 0x40 * index, 32, ident=1 + index) for index in range(REMOTE_READS)]
            await self.wait_until(lambda: len(hold.packets) == REMOTE_READS, "RDATAs of the remote loads")
            empty = cocotb.start_soon(env.raw_write(block + 0x100, EMPTY_BEATS - 1, 5, 1,
                                                    [(bytes(32), 0)] * EMPTY_BEATS, ident=5, user_value=DOMAIN))
            await ClockCycles(env.dut.clk_i, 20)

            if offset < 0:
                env.memory.r.pause = False
                await ClockCycles(env.dut.clk_i, -offset)
                env.network.release(hold)
            else:
                env.network.release(hold)
                await ClockCycles(env.dut.clk_i, offset)
                env.memory.r.pause = False
            for event in [load, *reads]:
                await env.wait_for(event, f"load of trial {trial}")
            assert await empty == OKAY, f"stores without bytes of trial {trial} answered an error"

        await env.settle()
        env.log.info("%d miss unit answers met a completion, the longest refused %d cycles in a row", self.met,
                     self.longest)
        assert self.met, "no miss unit answer met a remote op completion"
        assert self.longest <= MISS_WAIT_BOUND, (
            f"a miss unit answer was refused {self.longest} cycles in a row, the bound is {MISS_WAIT_BOUND}")
        assert not env.network.violations, env.network.violations[:3]
        assert not env.peer.errors, env.peer.errors[:3]


@pyuvm.test()
class RemoteStoreStrobes(CacheTest):
    """Remote store beats with chosen strobes: one run of strobes sends a WRITE of exactly those bytes, no
    strobe sends nothing and answers OKAY, and strobes with a hole answer SLVERR and send nothing."""

    patterns = [0xFFFFFFFF, 0x00FFFF00, 0x0000000F, 0x80000000, 0, 0xF0F0F0F0, 0x80000001, 0x00FF00FF, 0x3FFFFFFE]
    check_log = False

    def build_phase(self):
        self.env = ReturnPathEnv("env", self)

    async def body(self):
        env = self.env
        env.attach_peer()
        await env.reset()
        await self.open_remote_window()
        rng = random.Random(env.seed + 45)
        row = window(REMOTE_TILE) + 0x800
        image = bytearray(rng.randrange(256) for _ in range(32))
        env.peer.write(row, bytes(image))
        for index, strobes in enumerate(self.patterns):
            data = bytes(rng.randrange(256) for _ in range(32))
            sent = len(env.peer.received)
            resp = await env.raw_write(row, 0, 5, 1, [(data, strobes)], ident=index % 8, user_value=DOMAIN)
            await ClockCycles(env.dut.clk_i, 40)
            run = strobes >> ((strobes & -strobes).bit_length() - 1) if strobes else 0
            holes = bool(run & (run + 1))
            assert resp == (SLVERR if holes else OKAY), f"strobes {strobes:#010x} answered {resp}"
            packets = [packet for _, packet in env.peer.received[sent:]]
            if holes or not strobes:
                assert not packets, f"strobes {strobes:#010x} sent {[str(packet) for packet in packets]}"
            else:
                assert len(packets) == 1, f"strobes {strobes:#010x}: {len(packets)} packets"
                for lane in range(32):
                    if strobes >> lane & 1:
                        image[lane] = data[lane]
            assert env.peer.read(row, 32) == bytes(image), f"peer row after strobes {strobes:#010x}"
            if holes and self.check_log:
                await self.check_error_log(ERR_LOCAL_ACCESS, addr=row)
            await self.read(row, 32, ident=7)
        await env.settle()
        assert not env.network.violations, env.network.violations[:3]
        assert not env.peer.errors, env.peer.errors[:3]


@pyuvm.test()
class RemoteStrobeHolesLogged(RemoteStoreStrobes):
    """A remote store beat refused for a hole in its strobes breaks a rule of the core port, so it is logged as a
    local access error at the beat's address."""

    patterns = [0xF0F0F0F0, 0x80000001]
    check_log = True

