import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_FIRE_OVERFLOW,
    ERR_LOCAL_ACCESS,
    KIND_NONCACHEABLE,
    OKAY,
    SLVERR,
    ST_COUNTER,
)
from dv.model.tile import Region, region_for
from dv.net.packet import OP_RDATA, Header
from dv.net.packet import window as tile_window

from .env import SETS, TILE_ID, send_held, window
from .link_env import LinkTest
from .tb_cache_top import ALIAS, DOMAIN, CoreTest

WAY_BYTES = SETS * 64
WAY_LOG2 = WAY_BYTES.bit_length() - 1
PEER = 9
PEER_INDEX = 3
NOTIFY_TARGET = tile_window(PEER) + 0x100
NOTIFY_WORD = 0x5EED_0000_0000_C0DE
PENDING_MAX = 63
RDATA_BYTES = 128


class BusySlotTest(LinkTest, CoreTest):
    """A counter whose notifications the network does not take, so its slot stays busy."""

    async def open_regions(self, way, index=1, offset=0, remote_write=0):
        env = self.env
        region = region_for(window() + offset, WAY_LOG2, way, DOMAIN, 1, 1, 0, remote_write)
        await env.make_scratchpad(index, region)
        env.require_locked(region)
        await env.regs.program(PEER_INDEX, Region(1, KIND_NONCACHEABLE, 32, tile_window(PEER), 0, DOMAIN, 1, 1))
        await env.regs.commit(PEER_INDEX)
        return region

    async def make_counter(self, line):
        await self.store_word(line | ALIAS, ST_COUNTER)
        await self.store_word(line + 16, NOTIFY_WORD)
        await self.store_word(line + 32, NOTIFY_TARGET)

    def hold_output(self):
        """The network stops taking the tile's flits, so no credit comes back; the model keeps fires pending."""
        self.env.network.links[TILE_ID].blocked = True
        self.env.model.notifications_held = True

    def release_output(self):
        self.env.network.links[TILE_ID].blocked = False
        self.env.model.release_notifications()

    async def fire(self, line, times):
        """Zero crossings by core stores: the set word to 1, then an add of -1."""
        for _ in range(times):
            assert (await self.store_word(line + 8, 1)).resp == OKAY
            assert (await self.store_word(line, -1)).resp == OKAY

    async def busy_counter(self, way, offset, fires=10):
        """Region A over way with a counter line whose slot holds fires the network does not take. The default
        is more fires than the network's buffer takes, so the slot stays busy."""
        region = await self.open_regions(way=way)
        line = region.base + offset
        await self.make_counter(line)
        self.hold_output()
        await self.fire(line, fires)
        return region, line

    async def held_lock(self, way, cycles):
        """Region B, another address range over the same way and sets, its lock held at the counter line."""
        other = region_for(window() + 4 * WAY_BYTES, WAY_LOG2, way, DOMAIN + 1, 1, 1)
        self.env.registers.hold_walks = True
        await self.env.regs.program(2, other)
        await self.reconfigure(2)
        await self.hold_busy(cycles)
        return other

    def take_notifications(self):
        """Notifications that reached the peers, each as the model sends it; both lists are then cleared."""
        env = self.env
        expected = {sent.key() for sent in env.model.sent}
        assert len(expected) == 1
        received = env.received()
        keys = {(packet.header.pack(), packet.payload()[0]) for packet in received}
        assert keys <= expected, f"notifications differ from the model: {[str(packet) for packet in received[:3]]}"
        env.model.sent.clear()
        for peer in env.peers.values():
            peer.received.clear()
        return len(received)

    async def check_drains(self, limit=20000):
        """Every fire has sent its notification as the model has it, and no refused command is logged."""
        env = self.env
        expected = len(env.model.sent)
        for _ in range(limit):
            await RisingEdge(env.dut.clk_i)
            if len(env.received()) >= expected and env.network.idle():
                break
        seen = len(env.received())
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        refused = await env.regs.read(reg.err_count(ERR_COMMAND_REFUSED), check=False)
        env.log.info("%d notifications of %d, ERR_STATUS %#x, %d refused commands", seen, expected, status, refused)
        assert (seen, refused) == (expected, 0), f"{seen} notifications of {expected}, {refused} refused commands"
        await env.check_sent()
        await env.regs.read(reg.ERR_STATUS)
        await env.regs.read(reg.err_count(ERR_COMMAND_REFUSED))

    async def unlock_with_fires(self, way, offset, fires):
        """A counter line of region A with fires held at the output, then an unlock of A held busy by them."""
        env = self.env
        region = await self.open_regions(way=way)
        line = region.base + offset
        await self.make_counter(line)
        await self.write(region.base, bytes(range(64)))
        self.hold_output()
        await self.fire(line, fires)
        env.registers.hold_walks = True
        await self.reconfigure(1, unlock=True)
        await ClockCycles(env.dut.clk_i, 20)
        await env.regs.read(reg.ART_ACTIVE_CTL)
        answer = await self.read(region.base, 32)
        assert answer.resp == SLVERR, "a region being unlocked still answered"
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=region.base)
        return region, line

    async def lock_again(self, region, line):
        """The way is cache again: a new lock over it reads zero, and a counter line takes a slot."""
        await self.env.make_scratchpad(1, region)
        await self.read(region.base, 64)
        await self.read(line, 64)
        await self.store_word(line | ALIAS, ST_COUNTER)
        await self.read(line | ALIAS, 8, size=3)

    async def clear_class(self, cls):
        await self.env.regs.write(reg.err_count(cls), 0)
        await self.env.regs.write(reg.ERR_STATUS, 0xFFF)

    async def reconfigure(self, index, unlock=False, abort=False):
        control = index << 8 | int(unlock) << 1 | (reg.RECONF_ABORT if abort else 1)
        await self.env.regs.write(reg.RECONF_CONTROL, control)

    async def wait_walk(self, limit=5000, check=True):
        regs = self.env.regs
        for _ in range(limit):
            if not await regs.read(reg.RECONF_STATUS, check=False) & reg.COMMAND_BUSY:
                break
        return await regs.read(reg.RECONF_STATUS, check=check)

    async def hold_busy(self, cycles):
        """RECONF_STATUS and STATUS show the walk busy through cycles."""
        regs = self.env.regs
        for _ in range(cycles // 100):
            await ClockCycles(self.env.dut.clk_i, 100)
            assert await regs.read(reg.RECONF_STATUS) & reg.COMMAND_BUSY
        await regs.read(reg.STATUS)


@pyuvm.test()
class AbortStuckLock(BusySlotTest):
    """RC-8 at the top: a lock walk meets a COUNTER line whose slot is busy with fires the output cannot send.
    BUSY stays high, a second start is refused, an abort ends the walk with nothing committed, and once the
    fires drain the same lock runs to DONE."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        # an abort with no walk running does nothing
        await self.reconfigure(2, abort=True)
        await regs.read(reg.RECONF_STATUS)
        region, line = await self.busy_counter(7, 0x1C0)
        other = await self.held_lock(7, 2000)
        answer = await self.read(other.base, 32, domain=DOMAIN + 1)
        assert answer.resp == SLVERR, "region of a lock that has not committed answered"
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=other.base)
        # a start while BUSY is refused and the walk goes on
        await self.reconfigure(2)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_BUSY | reg.COMMAND_REFUSED
        await self.hold_busy(300)
        await self.reconfigure(2, abort=True)
        assert await self.wait_walk() == reg.COMMAND_ABORTED | reg.COMMAND_REFUSED
        await regs.read(reg.ART_ACTIVE_CTL)
        await regs.read(reg.STATUS)
        answer = await self.read(other.base + 0x1C0, 32, domain=DOMAIN + 1)
        assert answer.resp == SLVERR
        # the counter line kept its state, slot and value; the other lines of A are zero either way
        await self.read(line | ALIAS, 8, size=3)
        await self.read(line, 64)
        await self.read(region.base, 1024)
        # the fires drain, then the same lock runs to its end
        env.registers.hold_walks = False
        self.release_output()
        await env.check_sent()
        await self.reconfigure(2)
        assert await self.wait_walk() == reg.COMMAND_DONE
        await regs.read(reg.ART_ACTIVE_CTL)
        await self.write(other.base + 0x1C0, bytes(range(32)), domain=DOMAIN + 1)
        await self.read(other.base + 0x1C0, 64, domain=DOMAIN + 1)
        await self.read(line | ALIAS, 8, size=3)
        # an abort after the walk ended does nothing
        await self.reconfigure(2, abort=True)
        await regs.read(reg.RECONF_STATUS)
        await env.settle()


@pyuvm.test()
class ShadowRewrittenByLock(BusySlotTest):
    """A shadow write to the index of a lock that is still walking does not reach its commit. The walk writes
    the entry it checked at its start back into the shadow and commits it, so the shadow reads back that entry."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        await self.busy_counter(10, 0x140)
        checked = await self.held_lock(10, 300)
        await regs.program(2, region_for(checked.base, WAY_LOG2, 10, DOMAIN + 2, 1, 0))
        await regs.read(reg.ART_CONTROL)
        await self.hold_busy(300)
        env.registers.hold_walks = False
        self.release_output()
        env.registers.finish_walk()
        await env.check_sent()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await regs.read(reg.ART_ACTIVE_CTL)
        await self.write(checked.base + 0x140, bytes(range(32)), domain=DOMAIN + 1)
        await self.read(checked.base + 0x140, 64, domain=DOMAIN + 1)
        await regs.read(reg.ART_CONTROL)
        await env.settle()


@pyuvm.test()
class UnlockWaitsForFires(BusySlotTest):
    """RC-2 and RC-17 at the top: an unlock over a COUNTER line with pending fires removes its entry at once and
    then waits while the output is held. Once it flows, every fire drains under the removed entry and sends its
    notification, none is refused, and the walk ends."""

    async def body(self):
        env = self.env
        await env.reset()
        region, line = await self.unlock_with_fires(8, 0x2C0, 12)
        await self.hold_busy(2000)
        env.registers.hold_walks = False
        self.release_output()
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await self.check_drains()
        await env.regs.read(reg.STATUS)
        await self.lock_again(region, line)
        await env.settle()


@pyuvm.test()
class UnlockCrossingInWait(BusySlotTest):
    """RC-17: a peer's RDATA crediting a counter line of region A is held by the network after its head and
    two data flits, so its counter add was looked up before the unlock's removal. The walk waits for it, and
    once the rest arrives its add crosses zero during the wait. The walk ends DONE, and the fire drains under
    the removed entry and sends its notification, with no refused command."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_regions(way=6, remote_write=1)
        line = region.base + 0x240
        await self.make_counter(line)
        await self.store_word(line + 8, -RDATA_BYTES)
        header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_RDATA, length=RDATA_BYTES - 1,
                        domain=DOMAIN, target=region.base, ack_addr=line)
        pause = await send_held(env.dut.clk_i, env.network, env.send, header, bytes(range(RDATA_BYTES)))
        assert len(env.model.sent) == 1, "the model sends one notification for the RDATA's crossing"
        env.registers.hold_walks = True
        await self.reconfigure(1, unlock=True)
        await ClockCycles(env.dut.clk_i, 20)
        await env.regs.read(reg.ART_ACTIVE_CTL)
        await self.hold_busy(1000)
        assert not env.received(), "a notification left before the RDATA's add"
        env.network.resume(pause)
        env.registers.hold_walks = False
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await self.check_drains()
        await self.lock_again(region, line)
        await env.settle()


@pyuvm.test()
class UnlockAbortedWithFires(BusySlotTest):
    """RC-17: the unlock of UnlockWaitsForFires is aborted while its fires wait at the held output. The walk
    ends ABORTED with the entry removed; once the output flows, every fire still drains under the removed
    entry and notifies. Software commits the entry again and unlocks it to DONE."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        region, line = await self.unlock_with_fires(8, 0x2C0, 12)
        await self.hold_busy(500)
        await self.reconfigure(1, abort=True)
        assert await self.wait_walk() == reg.COMMAND_ABORTED
        await regs.read(reg.ART_ACTIVE_CTL)
        env.registers.hold_walks = False
        self.release_output()
        await self.check_drains()
        # recovery: the entry committed again, then unlocked
        await regs.program(1, region)
        await regs.commit(1)
        await self.reconfigure(1, unlock=True)
        assert await self.wait_walk() == reg.COMMAND_DONE
        await regs.read(reg.ART_ACTIVE_CTL)
        await self.lock_again(region, line)
        await env.settle()


@pyuvm.test()
class RefusedStartStaysSet(BusySlotTest):
    """RC-18: starts written while a lock is held BUSY by a busy COUNTER slot read BUSY and REFUSED and leave
    the walk alone. REFUSED stays beside ABORTED after an abort and beside DONE when the walk ends, until the
    next start: a refused one clears ABORTED, an accepted one clears DONE and REFUSED."""

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        await self.busy_counter(7, 0x1C0)
        await self.held_lock(7, 300)
        await self.reconfigure(2)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_BUSY | reg.COMMAND_REFUSED
        await self.hold_busy(300)
        await self.reconfigure(2, abort=True)
        assert await self.wait_walk() == reg.COMMAND_ABORTED | reg.COMMAND_REFUSED
        await regs.read(reg.STATUS)
        # a start refused for its entry, with no walk running
        await self.reconfigure(9)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_REFUSED
        # the same lock held again, and an unlock of A refused while it runs
        await self.reconfigure(2)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_BUSY
        await self.reconfigure(1, unlock=True)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_BUSY | reg.COMMAND_REFUSED
        await self.hold_busy(300)
        await regs.write(reg.ART_INDEX, 1)
        await regs.read(reg.ART_ACTIVE_CTL)
        env.registers.hold_walks = False
        self.release_output()
        env.registers.finish_walk()
        await env.check_sent()
        assert await self.wait_walk() == reg.COMMAND_DONE | reg.COMMAND_REFUSED
        await regs.read(reg.RECONF_STATUS)
        await regs.read(reg.STATUS)
        # the next accepted start clears both
        env.registers.hold_walks = True
        await self.reconfigure(2, unlock=True)
        assert await regs.read(reg.RECONF_STATUS) == reg.COMMAND_BUSY
        env.registers.hold_walks = False
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await regs.read(reg.ART_ACTIVE_CTL)
        await env.settle()


@pyuvm.test()
class FireOverflow(BusySlotTest):
    """A slot's pending fires saturate at 63 while the output is held: every later fire is lost and logged as
    FIRE_OVERFLOW at the counter line, and each fire not lost sends exactly one notification."""

    fires = 100

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        _, line = await self.busy_counter(9, 0x340, self.fires)
        await ClockCycles(env.dut.clk_i, 50)
        status = await regs.read(reg.ERR_STATUS)
        assert status >> ERR_FIRE_OVERFLOW & 1
        low = await regs.read(reg.err_addr_lo(ERR_FIRE_OVERFLOW))
        high = await regs.read(reg.err_addr_hi(ERR_FIRE_OVERFLOW))
        assert (high << 32 | low) == line
        # The output takes some notifications before the count saturates (four fit the network's buffer),
        # and the specification does not bound them, so the lost count is taken from the notifications seen
        lost = await regs.read(reg.err_count(ERR_FIRE_OVERFLOW), check=False)
        self.release_output()
        await env.wait_packets(self.fires - lost)
        await ClockCycles(env.dut.clk_i, 200)
        seen = self.take_notifications()
        env.log.info("fires %d, notifications %d, FIRE_OVERFLOW count %d", self.fires, seen, lost)
        assert seen + lost == self.fires, f"{seen} notifications and {lost} lost fires for {self.fires} fires"
        assert PENDING_MAX <= seen < self.fires, f"{seen} notifications: the pending count did not saturate at 63"
        await self.clear_class(ERR_FIRE_OVERFLOW)
        await regs.read(reg.ERR_FIRST_CLASS)
        # the slot drains and the counter goes on firing once per crossing
        await self.fire(line, 2)
        await env.check_sent()
        await self.read(line | ALIAS, 8, size=3)
        await env.settle()
