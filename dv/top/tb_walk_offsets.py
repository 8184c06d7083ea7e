import random
from collections import Counter

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.common.ram_inject import RamInjector
from dv.model import registers as reg
from dv.model.params import (
    ERR_LOCAL_ACCESS,
    KIND_NONCACHEABLE,
    LINE_BYTES,
    NUM_ERR_CLASSES,
    OKAY,
    SLVERR,
    ST_CLEAN,
    ST_DIRTY,
    ST_SCRATCHPAD,
)
from dv.model.tile import Region, region_for
from dv.net.packet import OP_RDATA, Header
from dv.net.packet import window as tile_window

from .env import SETS, TILE_ID, send_held, window
from .tb_busy_slots import NOTIFY_TARGET, NOTIFY_WORD, PEER, PEER_INDEX, RDATA_BYTES
from .tb_cache_memory import CacheTest, cached_line
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2
from .tb_queue_top import QueueTest
from .tb_slot_drops import HELD_FIRES, BusyDropTest, SlotDrops, lines_of

# Offsets in the own window, far above the way spans that other tests use
KIB_LOG2 = 10
KIB_OFFSET = 0x7A31_5400  # 1 KiB over sets 80 to 95
OTHER_KIB_OFFSET = 0x3D0F_9400  # the same sets, another address
HALF_LOG2 = WAY_LOG2 - 1
HALF_LOW_OFFSET = 0x5C3E_6000  # half a way, sets 0 to 63
HALF_HIGH_OFFSET = 0x5C3E_7000  # half a way, sets 64 to 127
TOP_OFFSET = 0x7FFF_E000  # the last way span below the control alias

OTHER_OWNER = DOMAIN + 1
ITEMS = (0x17E0_0000_0000_0A01, 0x17E0_0000_0000_0A02)
DELIVERY_SLOTS = (tile_window(PEER) + 0x2A8, tile_window(PEER) + 0x5F0)
WALK_INDEX = 8


def same_line(region, addr):
    """The line of region in the set of addr; the region must cover that set."""
    return region.base + ((addr - region.base) & (WAY_BYTES - 1) & ~(LINE_BYTES - 1))


async def read_region(test, region, domain=DOMAIN):
    """The whole region, in reads that stay inside 4 KiB pages."""
    size = 1 << region.size_log2
    for offset in range(0, size, min(size, 0x1000)):
        await test.read(region.base + offset, min(size, 0x1000), domain=domain)


async def check_log(env):
    """ERR_STATUS and the count of every class against the model."""
    await env.regs.read(reg.ERR_STATUS)
    for cls in range(NUM_ERR_CLASSES):
        await env.regs.read(reg.err_count(cls))


class OffsetWalkTest(BusyDropTest, QueueTest):
    """Regions placed away from way spans, counters that notify a peer, and queues."""

    async def open_region(self, index, offset, size_log2, way, owner=DOMAIN, remote_write=0):
        region = region_for(window() + offset, size_log2, way, owner, 1, 1, 0, remote_write)
        await self.lock(index, region)
        return region

    async def open_peer(self):
        peer = Region(1, KIND_NONCACHEABLE, 32, tile_window(PEER), 0, DOMAIN, 1, 1)
        await self.env.regs.program(PEER_INDEX, peer)
        await self.env.regs.commit(PEER_INDEX)

    async def faults(self, addr, domain=DOMAIN):
        answer = await self.read(addr, 32, domain=domain)
        assert answer.resp == SLVERR, f"{addr:#x} still answered {answer.resp}"
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=addr)

    async def removed(self, index, region, domain=DOMAIN):
        """An unlock held by the model: the entry reads invalid and the region faults at once."""
        await ClockCycles(self.env.dut.clk_i, 20)
        await self.env.regs.write(reg.ART_INDEX, index)
        await self.env.regs.read(reg.ART_ACTIVE_CTL)
        await self.faults(region.base, domain)

    async def walk_done(self):
        env = self.env
        env.registers.hold_walks = False
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await env.regs.read(reg.ART_ACTIVE_CTL)


# COUNTERS WITH PENDING FIRES


class UnlockFires(OffsetWalkTest):
    """Interface specification, Reconfiguration and maintenance: an unlock over two COUNTER lines whose
    notifications cannot leave. One holds twelve fires from core stores. The other is crossed by a peer's
    RDATA that was looked up before the removal and held by the network after its head and two data flits,
    so that crossing fires after the entry is gone. The walk stays BUSY while the output is held. Once it
    flows, every fire drains under the removed entry, with its owner and its way, and notifies the peer as the
    model has it, and the walk ends DONE. The way locked again reads zero and the line takes a slot."""

    offset = KIB_OFFSET
    size_log2 = KIB_LOG2

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_peer()
        region = await self.open_region(1, self.offset, self.size_log2, 8, remote_write=1)
        held = region.base + 0x0C0
        crossed = region.limit - LINE_BYTES
        await self.make_counter(held)
        await self.make_counter(crossed)
        await self.store_word(crossed + 8, -RDATA_BYTES)
        await self.write(region.base, bytes(range(64)))

        self.hold_output()
        await self.fire(held, HELD_FIRES)
        header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_RDATA, length=RDATA_BYTES - 1,
                        domain=DOMAIN, target=region.base + 0x100, ack_addr=crossed)
        pause = await send_held(env.dut.clk_i, env.network, env.send, header, bytes(range(RDATA_BYTES)))

        env.registers.hold_walks = True
        await self.reconfigure(1, unlock=True)
        await self.removed(1, region)
        await self.hold_busy(1000)
        env.network.resume(pause)
        await self.hold_busy(600)
        assert not env.received(), "a notification left while the output was held"

        self.release_output()
        await self.walk_done()
        await self.check_drains()

        await self.lock(1, region)
        await read_region(self, region)
        await self.make_counter(held)
        await self.read(held | ALIAS, 8, size=3)
        await self.read(crossed | ALIAS, 8, size=3)
        await check_log(env)
        await env.settle()


@pyuvm.test()
class UnlockFiresKiB(UnlockFires):
    """The unlocked region is 1 KiB over sets 80 to 95, far up the window."""


@pyuvm.test()
class UnlockFiresTopWay(UnlockFires):
    """The unlocked region is a whole way, the last way span below the control alias."""

    offset = TOP_OFFSET
    size_log2 = WAY_LOG2


# QUEUES


class ParkedQueueWalk(OffsetWalkTest):
    """A half-way region over sets 64 to 127 of way 9 holds a queue whose descriptor is in set 95, the last set
    of a 1 KiB region over the same way at another address, and whose body is in set 96 outside it."""

    way = 9

    async def park_two(self, queue_region, kib):
        """The queue made with eight entries and two reads parked on it."""
        descriptor = same_line(queue_region, kib.limit - LINE_BYTES)
        await self.make_queue(descriptor, 0)
        for slot in DELIVERY_SLOTS:
            assert (await self.store_word(descriptor + 8, slot)).resp == OKAY
        await self.read(descriptor | ALIAS, 8, size=3)
        return descriptor

    async def serve_while_held(self, descriptor):
        """The walk stays BUSY until the second enqueue has matched the last parked read. The descriptor is
        not read after that, because the walk's op may take the line at once."""
        env = self.env
        await self.hold_busy(800)
        for item in ITEMS:
            assert (await self.store_word(descriptor, item)).resp == OKAY
            await env.check_sent()
            if item != ITEMS[-1]:
                await self.read(descriptor | ALIAS, 8, size=3)
                await self.hold_busy(500)


@pyuvm.test()
class ParkedQueueLock(ParkedQueueWalk):
    """Interface specification, Control alias and Reconfiguration and maintenance: a lock of the 1 KiB region
    for another owner meets the QUEUE line with parked reads and is refused until enqueues through the
    half-way region have served both reads. The walk then ends DONE, every line of the 1 KiB region is a
    zeroed SCRATCHPAD line, the descriptor included, and the body line outside it keeps its parked entries."""

    async def body(self):
        env = self.env
        await env.reset()
        queue_region = await self.open_region(1, HALF_HIGH_OFFSET, HALF_LOG2, self.way)
        kib = region_for(window() + KIB_OFFSET, KIB_LOG2, self.way, OTHER_OWNER)
        descriptor = await self.park_two(queue_region, kib)

        env.registers.hold_walks = True
        await env.regs.program(2, kib)
        await self.reconfigure(2)
        await self.faults(kib.base, OTHER_OWNER)
        await self.serve_while_held(descriptor)
        await self.walk_done()

        await self.read(kib.base, 1 << KIB_LOG2, domain=OTHER_OWNER)
        await self.read(descriptor | ALIAS, 8, size=3)
        await self.read(queue_region.base + 0x400, 0x500)
        await check_log(env)
        await env.settle()


@pyuvm.test()
class ParkedQueueUnlock(ParkedQueueWalk):
    """Interface specification, Control alias and Reconfiguration and maintenance: the 1 KiB region is locked
    over the half-way region's lines and then unlocked while the QUEUE line has parked reads. The entry is
    removed at once and the walk is refused at the descriptor until enqueues through the half-way region
    have served both reads. The walk then ends DONE: the half-way region's lines in those sets fault, its
    body line keeps its parked entries, and a new lock of the 1 KiB region finds zeroed lines."""

    async def body(self):
        env = self.env
        await env.reset()
        queue_region = await self.open_region(1, HALF_HIGH_OFFSET, HALF_LOG2, self.way)
        kib = await self.open_region(2, KIB_OFFSET, KIB_LOG2, self.way, owner=OTHER_OWNER)
        await self.write(kib.base, bytes(range(64)), domain=OTHER_OWNER)
        descriptor = await self.park_two(queue_region, kib)

        env.registers.hold_walks = True
        await self.reconfigure(2, unlock=True)
        await self.removed(2, kib, OTHER_OWNER)
        await self.serve_while_held(descriptor)
        await self.walk_done()

        await self.faults(descriptor)
        await self.faults(same_line(queue_region, kib.base))
        await self.read(descriptor + LINE_BYTES, 64)
        await self.lock(2, kib)
        await self.read(kib.base, 1 << KIB_LOG2, domain=OTHER_OWNER)
        await self.read(descriptor | ALIAS, 8, size=3)
        await check_log(env)
        await env.settle()


@pyuvm.test()
class DeliveriesHoldLock(ParkedQueueWalk):
    """Interface specification, Control alias: with the tile's output held, seven dequeues through the half-way
    region take items from the queue. Six deliveries fill the output and the seventh waits in the network
    input with its row read still to be done (an eighth dequeue would not be answered until the output
    flows). No read is parked, yet the lock of the 1 KiB region is refused at the descriptor while
    that work is still to be done. Once the output flows every item is delivered as the model has it, and the
    walk ends DONE with the descriptor a zeroed SCRATCHPAD line."""

    async def body(self):
        env = self.env
        await env.reset()
        queue_region = await self.open_region(1, HALF_HIGH_OFFSET, HALF_LOG2, self.way)
        kib = region_for(window() + KIB_OFFSET, KIB_LOG2, self.way, OTHER_OWNER)
        descriptor = same_line(queue_region, kib.limit - LINE_BYTES)
        await self.make_queue(descriptor, 1)
        for index in range(12):
            await self.store_word(descriptor, ITEMS[0] + 0x100 * index)

        self.hold_output()
        for index in range(7):
            answer = await self.store_word(descriptor + 8, tile_window(PEER) + 0x3000 + 8 * index)
            assert answer.resp == OKAY
        await self.read(descriptor | ALIAS, 8, size=3)
        env.registers.hold_walks = True
        await env.regs.program(2, kib)
        await self.reconfigure(2)
        await self.hold_busy(600)
        self.release_output()
        await env.check_sent()
        await self.walk_done()

        await self.read(kib.base, 1 << KIB_LOG2, domain=OTHER_OWNER)
        await self.read(descriptor | ALIAS, 8, size=3)
        await self.read(descriptor + LINE_BYTES, 128)
        await check_log(env)
        await env.settle()


# TWO REGIONS IN ONE WAY


@pyuvm.test()
class CycleBesideCounters(OffsetWalkTest):
    """Interface specification, Reconfiguration and maintenance and Counter: way 12 holds a half-way region over
    sets 0 to 63 with three COUNTER lines and plain data, and a 1 KiB region over sets 80 to 95. The 1 KiB
    region is unlocked, a second 1 KiB region of another owner is locked over the same sets, unlocked in turn,
    and the first locked again. After each walk the counters of the half-way region keep their values, slots
    and data. Then the 61 other lines of the half-way region take every slot left, a claim in the 1 KiB region is
    refused, and a store that takes one kept counter to zero notifies the peer."""

    watchdog_cycles = 300000

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_peer()
        way = 12
        kept = await self.open_region(1, HALF_LOW_OFFSET, HALF_LOG2, way)
        cycled = await self.open_region(2, KIB_OFFSET, KIB_LOG2, way)
        other = region_for(window() + OTHER_KIB_OFFSET, KIB_LOG2, way, OTHER_OWNER)
        counters = [kept.base, kept.base + 0x540, kept.limit - LINE_BYTES]
        for index, line in enumerate(counters):
            await self.counter(line, 0x1000 + index)
        notifying = counters[1]
        await self.store_word(notifying + 16, NOTIFY_WORD)
        await self.store_word(notifying + 32, NOTIFY_TARGET)
        await self.write(kept.base + 0x800, random.Random(env.seed + 61).randbytes(256))
        await self.counter(cycled.base + 0x140, 77)
        slots = [await self.slot_of(line) for line in counters]

        async def kept_intact(step):
            for line in counters:
                await self.read(line, 64)
            await self.read(kept.base + 0x800, 256)
            seen = [await self.slot_of(line) for line in counters]
            assert seen == slots, f"after {step} the kept counters hold slots {seen}, before {slots}"

        await self.start_walk(2, unlock=True)
        await self.faults(cycled.base + 0x140)
        await kept_intact("the unlock")

        await self.lock(4, other)
        await self.read(other.base, 1 << KIB_LOG2, domain=OTHER_OWNER)
        await self.counter(other.base + 0x380, 5, domain=OTHER_OWNER)
        await kept_intact("the other region's lock")

        await self.start_walk(4, unlock=True)
        await self.faults(other.base, OTHER_OWNER)
        await kept_intact("the other region's unlock")

        await self.lock(2, cycled)
        await self.read(cycled.base, 1 << KIB_LOG2)
        await self.read(cycled.base + 0x140 | ALIAS, 8, size=3)
        await kept_intact("the second lock")

        await self.claim_all(lines_of(kept, skip=counters) + lines_of(cycled), held=len(counters))
        await self.store_word(notifying, -0x1001)
        await env.check_sent()
        await kept_intact("the claims and the crossing")
        await check_log(env)
        await env.settle()


# DIRTY LINES IN THE LOCKED WAY


class LockOverDirty(SlotDrops, CacheTest):
    """Interface specification, Reconfiguration and maintenance and Where requests meet: lines of ways 0 to 7
    are filled in way order, so the eighth line of each set lands in way 7, the lowest INVALID way. Some sets
    are made DIRTY and left alone, some are DIRTY and take streaming stores while the lock walk of way 7 runs,
    and some are only read, so they are CLEAN. The walk writes each DIRTY line of way 7 in its sets back once,
    and no other line, and then locks every line of the region as zeroed SCRATCHPAD. Lines of way 7 outside
    the region stay DIRTY. Every line reads back as the model has it, and after a flush memory holds every
    line."""

    watchdog_cycles = 300000
    way = 7
    offset = TOP_OFFSET
    size_log2 = WAY_LOG2
    quiet_sets = (2, 45, 80, 127)
    busy_sets = (9, 100)
    clean_sets = (64,)
    outside_sets = ()

    def column(self, set_index):
        return [cached_line(set_index, tag) for tag in range(self.way + 1)]

    def expect_entries(self, sets, state):
        found = {set_index: self.entry_of(self.column(set_index)[-1], self.way) for set_index in sets}
        wrong = {set_index: seen for set_index, seen in found.items() if seen != ("clean", state)}
        assert not wrong, f"way {self.way} entries by set, state {state} expected: {wrong}"

    async def stream(self, rng):
        """Stores to the last two lines of each busy set, one issued per cycle."""
        events = []
        for repeat in range(6):
            for set_index in self.busy_sets:
                for line in self.column(set_index)[-2:]:
                    data = rng.randrange(1 << 64).to_bytes(8, "little")
                    events.append(self.issue_write(line + 8 * rng.randrange(8), data, ident=repeat % 8, size=3))
                    await RisingEdge(self.env.dut.clk_i)
        return events

    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()
        self.ram = RamInjector(env.dut, SETS)
        await self.open_dram(uncached=False)
        rng = random.Random(env.seed + 97)
        region = region_for(window() + self.offset, self.size_log2, self.way, DOMAIN)
        dirty_sets = self.quiet_sets + self.busy_sets + self.outside_sets
        all_sets = dirty_sets + self.clean_sets
        for set_index in all_sets:
            lines = self.column(set_index)
            self.fill_lines(lines, rng)
            for line in lines:
                if set_index in self.clean_sets:
                    await self.read(line, 64)
                else:
                    await self.write(line, rng.randbytes(64))
        await self.memory_quiet()
        self.expect_entries(dirty_sets, ST_DIRTY)
        self.expect_entries(self.clean_sets, ST_CLEAN)

        start = env.port.cycle
        await regs.program(WALK_INDEX, region)
        await regs.write(reg.RECONF_CONTROL, WALK_INDEX << 8 | 1)
        events = await self.stream(rng)
        for _ in range(5000):
            if not await regs.read(reg.RECONF_STATUS, check=False) & reg.COMMAND_BUSY:
                break
        await regs.read(reg.RECONF_STATUS)
        await regs.read(reg.ART_ACTIVE_CTL)
        for event in events:
            await env.wait_for(event, "store during the walk")
        await self.memory_quiet()

        written = Counter(line for item in env.port.history
                          if item.channel == "aw" and item.cycle >= start for line in item.lines())
        expected = Counter(self.column(set_index)[-1] for set_index in self.quiet_sets + self.busy_sets)
        assert written == expected, (
            f"lines written during the walk {sorted(hex(line) for line in written.elements())}, expected each of "
            f"{sorted(hex(line) for line in expected)} once")
        stale = [hex(line) for line in (self.column(set_index)[-1] for set_index in self.quiet_sets)
                 if env.memory.read(line, LINE_BYTES) != env.model.dram_bytes(line, LINE_BYTES)]
        assert not stale, f"memory lacks the dirty data of {stale} after the walk"
        self.expect_entries(self.quiet_sets + self.busy_sets + self.clean_sets, ST_SCRATCHPAD)
        self.expect_entries(self.outside_sets, ST_DIRTY)

        await read_region(self, region)
        await self.write(region.limit - 96, rng.randbytes(96))
        await self.read(region.limit - 128, 128)
        for set_index in all_sets:
            for line in self.column(set_index):
                await self.read(line, 64)
        await env.settle()
        await self.flush_sets(all_sets)
        self.check_memory_image()
        await check_log(env)


@pyuvm.test()
class LockOverDirtyTopWay(LockOverDirty):
    """The locked region is a whole way, the last way span below the control alias."""


@pyuvm.test()
class LockOverDirtyKiB(LockOverDirty):
    """The locked region is 1 KiB over sets 80 to 95, and sets 79 and 96 are DIRTY in way 7 beside it."""

    offset = KIB_OFFSET
    size_log2 = KIB_LOG2
    quiet_sets = (80, 87)
    busy_sets = (95,)
    clean_sets = (90,)
    outside_sets = (79, 96)
