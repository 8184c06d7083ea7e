"""Random traffic of four tiles at once, drawn from a weighted mix of operation kinds, and the zone model that
predicts every read."""

import contextlib
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.registers import COMMAND_BUSY as BUSY
from dv.model.registers import COMMAND_DONE as DONE
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    ERR_REMOTE_ACCESS,
    ERR_STALE_REPLY,
    ERR_TIMEOUT,
)
from dv.net.packet import OP_ACK, OP_RDATA, OP_WRITE, tile_of, window

from .env import (
    ALIAS,
    KIND_CACHEABLE,
    KIND_NONCACHEABLE,
    KIND_SCRATCHPAD,
    MEMORY_TILE,
    NUM_TILES,
    WAY_BYTES,
    WatchdogExpired,
    control_word,
    unpause,
)
from .scoreboard import SpmReference
from .software import (
    DOMAIN,
    GUARDED_OFFSET,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_SCRATCHPAD,
    counter,
    event_line,
    line_state,
    make_state,
    set_incarnation,
    set_table,
    tile_regions,
)
from .traffic_packets import PacketErrorTraffic
from .traffic_queues import QueueAndMemoryTraffic
from .traffic_memory import MEMORY_ERROR_KINDS, MemoryErrorTraffic

ZONE = 256
ZONES = WAY_BYTES // ZONE
SOURCE_ZONES = 4
MAILBOX_ZONE = ZONES - 1
POOL = range(SOURCE_ZONES, MAILBOX_ZONE)
EVENT_LINES = 64
SLOTS = ZONE // 8
MAX_TRANSFER = 1024

# Probe region whose local write permission the commit operations flip
PROBE_INDEX = 3
PROBE_WAY = 4
PROBE_OFFSET = GUARDED_OFFSET + 0x800
PROBE_LOG2 = 10

# DRAM space of every tile: cached zones one way's span apart, so that all of them share sets 0 to 3 and
# evict each other, and a non-cacheable area whose first kilobyte is the source of DRAM transfers
CACHED_INDEX = 4
CACHED_LOG2 = 22
CACHED_ZONES = 64
DMA_INDEX = 5
DMA_LOG2 = 14
DMA_SOURCE_BYTES = SOURCE_ZONES * ZONE
DMA_POOL = range(DMA_SOURCE_BYTES // ZONE, (1 << DMA_LOG2) // ZONE)

# Region that reconfiguration walks lock and unlock over the sets of the cached zones
WALK_INDEX = 6
WALK_OFFSET = 3 * WAY_BYTES
WALK_LOG2 = 10
WALK_WAYS = range(5, 16)

# Queue sizes and maintenance commands
QUEUE_CODES = (0, 0, 1)
ST_QUEUE = 7
MAINT_START = 1 << 0
MAINT_CLEAN = 1 << 1
MAINT_INVALIDATE = 1 << 2

# Operation kinds and their default weights
DEFAULT_MIX = {
    "local": 6,
    "counter": 2,
    "remote": 4,
    "shared": 2,
    "copy": 2,
    "push": 3,
    "pull": 2,
    "third": 2,
    "refused": 0.5,
    "fault": 1,
    "remote_fault": 1,
    "timeout": 0.4,
    "commit": 1,
    "cached": 3,
    "dram": 2,
    "queue": 2,
    "walk": 0.7,
    "queue_far": 0,
    "malformed": 0.8,
    "poisoned": 0.8,
    "stale": 0.8,
    "queue_full": 0.6,
    "core_dram": 2,
    "refill_error": 0.4,
    "writeback_error": 0.4,
    "dram_error": 0.4,
    "uncached_error": 0.4,
}

# Kinds that need a memory port, and so run on cache-build tiles only
MEMORY_PORT_KINDS = ("cached", "walk", *MEMORY_ERROR_KINDS)


class Cut(Exception):
    """The operation's tile was reset under it."""


@dataclass
class Op:
    kind: str
    origin: int
    involved: set
    zones: list = field(default_factory=list)  # (tile, zone)
    lines: list = field(default_factory=list)  # (tile, line index)
    slots: list = field(default_factory=list)  # (tile, slot)
    cut: bool = False
    may_log: list = field(default_factory=list)  # (tile, class) an interrupted op may have logged
    subtasks: list = field(default_factory=list)
    areas: list = field(default_factory=list)  # (tile, area, zone) of DRAM space
    queue_keys: list = field(default_factory=list)  # deliveries the queue scoreboard expects from the op


@dataclass
class TileState:
    tile: int
    free_zones: set = field(default_factory=set)
    lost_zones: set = field(default_factory=set)
    free_lines: set = field(default_factory=set)
    free_slots: set = field(default_factory=set)
    lost_slots: set = field(default_factory=set)
    expected: dict = field(default_factory=dict)  # error class -> exact count
    slack: dict = field(default_factory=dict)  # error class -> extra count an interrupted op may add
    incarnation: int = 0
    probe_writable: bool = True
    memory: object = None  # memory side of a cache-build tile, or the memory tile of an spm tile
    spm: bool = False
    free_cached: set = field(default_factory=set)
    free_dma: set = field(default_factory=set)
    cached_written: set = field(default_factory=set)
    dram: SpmReference = None  # cached zones as the core sees them
    dma: SpmReference = None  # non-cacheable area as memory holds it
    walking: bool = False

    def renew(self):
        self.free_zones = set(POOL)
        self.lost_zones = set()
        self.free_lines = set(range(EVENT_LINES))
        self.free_cached = set(range(CACHED_ZONES))
        self.free_dma = set(DMA_POOL)
        self.cached_written = set()
        self.dram = SpmReference(self.tile)
        self.dma = SpmReference(self.tile)
        self.walking = False
        self.free_slots = set(range(SLOTS)) - self.lost_slots  # lost slots stay lost across a reset
        self.expected = {}
        self.slack = {}
        self.probe_writable = True


def zone_addr(tile, zone):
    return window(tile) + ZONE * zone


def slot_addr(tile, slot):
    return zone_addr(tile, MAILBOX_ZONE) + 8 * slot


def cached_base(tile):
    return (0x100 + tile) << CACHED_LOG2


def cached_addr(tile, zone):
    return cached_base(tile) + WAY_BYTES * zone


def dma_base(tile):
    return 0x2000_0000 + (tile << 20)


def dma_addr(tile, zone):
    return dma_base(tile) + ZONE * zone


# LEDGER OF TRANSFERS


@dataclass
class Ledger:
    """Bytes and acknowledgments a transfer received on the network while it was open."""

    dest: int
    size: int
    ack_line: int
    landed: list = None
    acked: int = 0
    poisoned: int = 0

    def __post_init__(self):
        self.landed = [0] * self.size


class TransferLedger:
    """Per transfer, every byte lands exactly once and the acknowledgments total its size."""

    def __init__(self):
        self.open = []

    def start(self, dest, size, ack_line):
        entry = Ledger(dest, size, ack_line)
        self.open.append(entry)
        return entry

    def finish(self, entry):
        self.open.remove(entry)

    def delivered(self, packet):
        if packet.injected or packet.closed_by_reset or not packet.flits[0].head:
            return
        header = packet.header
        if header.core:
            return
        lands = header.opcode == OP_WRITE or (header.opcode == OP_RDATA and not header.failure)
        credits = None
        if header.opcode == OP_ACK and not header.failure:
            credits = header.target
        elif header.opcode == OP_RDATA and header.ack_addr and not header.failure and not packet.poisoned:
            credits = header.ack_addr
        for entry in self.open:
            if lands:
                low = max(header.target, entry.dest)
                high = min(header.target + header.nbytes, entry.dest + entry.size)
                for addr in range(low, high):
                    entry.landed[addr - entry.dest] += 1
                if low < high and packet.poisoned:
                    entry.poisoned += 1
            if credits is not None and credits & ~0x3F == entry.ack_line:
                entry.acked += header.nbytes


# TRAFFIC


class SystemTraffic(PacketErrorTraffic, QueueAndMemoryTraffic, MemoryErrorTraffic):
    """Workers on every tile draw operations from the mix, and a reset runs beside them.

    A 256-byte zone of a data region belongs to one operation at a time, so the order of the ops on its bytes
    is fixed and the model follows it. Transfers read source zones written only at start-up and after a reset.
    """

    def __init__(self, env, seed, mix=None, operations=40, workers=3, resets=1, reset_gap=(3000, 9000),
                 remote_timeout=2500, busy=0.2, memories=None, monitors=None, spm_tiles=()):
        self.env = env
        self.rng = random.Random(seed)
        self.seed = seed
        self.mix = {kind: 0 for kind in DEFAULT_MIX} if mix else {}
        self.mix.update(DEFAULT_MIX if mix is None else mix)
        for kind in self.mix:
            if kind not in DEFAULT_MIX:
                raise ValueError(f"unknown traffic kind {kind}")
        self.operations = operations
        self.workers = workers
        self.resets = resets
        self.reset_gap = reset_gap  # cycles before each reset, drawn in this range
        self.remote_timeout = remote_timeout
        self.busy = busy
        self.tiles = [TileState(tile) for tile in range(NUM_TILES)]
        for tile, memory in (memories or {}).items():
            self.tiles[tile].memory = memory
        for tile in spm_tiles:
            self.tiles[tile].memory = env.memory_tile
            self.tiles[tile].spm = True
        self.monitors = monitors or {}
        self.ledger = TransferLedger()
        self.blocked = set()
        self.involving = [0] * NUM_TILES
        self.active = []
        self.tasks = {tile: [] for tile in range(NUM_TILES)}
        self.remaining = {}
        self.counts = {kind: 0 for kind in self.mix}
        self.failures = []
        self.done = False
        self.notifications_seen = {}  # (counter tile, slot address) -> notifications counted so far
        self.uses = {}  # (counter tile, slot address) -> (cycle, kind, origin, word) of the crossings
        env.network.on_delivered.append(self.ledger.delivered)
        env.network.on_delivered.append(self.cut_packet_delivered)

    def log(self, text, *args):
        self.env.log.info(text, *args)

    def agent(self, tile):
        return self.env.tiles[tile]

    # SET-UP AS SOFTWARE DOES IT

    async def setup_tile(self, tile):
        agent = self.agent(tile)
        state = self.tiles[tile]
        state.renew()
        await tile_regions(agent, guarded=True)
        await agent.scratchpad(PROBE_INDEX, PROBE_OFFSET, PROBE_LOG2, PROBE_WAY, DOMAIN)
        await agent.write_reg(reg.REMOTE_TIMEOUT, self.remote_timeout)
        rng = random.Random(self.rng.random())
        data = bytes(rng.randrange(256) for _ in range(SOURCE_ZONES * ZONE))
        assert await agent.write(window(tile), data) == OKAY
        agent.reference.write(window(tile), data)
        if state.memory is not None:
            await self.setup_dram(tile, rng)

    async def setup_dram(self, tile, rng):
        """Cacheable and non-cacheable DRAM regions, with contents written into memory behind the port; an spm
        tile has the non-cacheable one only, in the memory tile."""
        agent = self.agent(tile)
        state = self.tiles[tile]
        if state.spm:
            await agent.write_reg(reg.MEMORY_TILE, MEMORY_TILE)
            await agent.program(DMA_INDEX, dma_base(tile), control_word(KIND_NONCACHEABLE, DMA_LOG2, 0, DOMAIN))
            await agent.commit(DMA_INDEX)
            data = bytes(rng.randrange(256) for _ in range(1 << DMA_LOG2))
            state.memory.write(dma_base(tile), data)
            state.dma.write(dma_base(tile), data)
            return
        # the tile's isolator drains what was open at its reset, and it may still offer an address it held
        monitor = self.monitors.get(tile)
        quiet = 0
        for _ in range(20000):
            offered = monitor is not None and any(
                int(getattr(monitor.dut, f"m_axi_{channel}valid").value) for channel in ("aw", "w", "ar"))
            if state.memory.idle() and (monitor is None or monitor.idle()) and not offered:
                quiet += 1
                if quiet == 8:
                    break
            else:
                quiet = 0
            await RisingEdge(self.env.dut.clk_i)
        else:
            raise WatchdogExpired(f"memory side of tile {tile} still busy after its reset")
        await agent.program(CACHED_INDEX, cached_base(tile), control_word(KIND_CACHEABLE, CACHED_LOG2, 0, DOMAIN))
        await agent.commit(CACHED_INDEX)
        await agent.program(DMA_INDEX, dma_base(tile), control_word(KIND_NONCACHEABLE, DMA_LOG2, 0, DOMAIN))
        await agent.commit(DMA_INDEX)
        # after a reset the cache holds nothing, so memory may change behind it
        for zone in range(CACHED_ZONES):
            data = bytes(rng.randrange(256) for _ in range(ZONE))
            state.memory.write(cached_addr(tile, zone), data)
            state.dram.write(cached_addr(tile, zone), data)
        data = bytes(rng.randrange(256) for _ in range(1 << DMA_LOG2))
        state.memory.write(dma_base(tile), data)
        state.dma.write(dma_base(tile), data)

    async def publish(self, tile):
        """Tile's own INCARNATION and table, and its entry in every other tile's table."""
        state = self.tiles[tile]
        await set_incarnation(self.agent(tile), state.incarnation)
        for other in range(NUM_TILES):
            if other != tile:
                await set_table(self.agent(tile), other, self.tiles[other].incarnation)
                await set_table(self.agent(other), tile, state.incarnation)

    async def setup(self):
        incarnations = self.rng.sample(range(1, 256), NUM_TILES)
        for state, value in zip(self.tiles, incarnations):
            state.incarnation = value
        await _gather([self.setup_tile(tile) for tile in range(NUM_TILES)])
        for tile in range(NUM_TILES):
            await self.publish(tile)
        for agent in self.env.tiles:
            if self.busy:
                agent.axi.read_if.r_channel.set_pause_generator(_pauses(random.Random(self.rng.random()), self.busy))
                agent.axi.write_if.b_channel.set_pause_generator(_pauses(random.Random(self.rng.random()), self.busy))

    # RESOURCES

    def consecutive(self, free, count):
        """count consecutive numbers taken from the set free, or None."""
        starts = [first for first in sorted(free) if all(first + step in free for step in range(count))]
        if not starts:
            return None
        first = self.rng.choice(starts)
        free.difference_update(range(first, first + count))
        return list(range(first, first + count))

    def take_zones(self, op, tile, count=1):
        zones = self.consecutive(self.tiles[tile].free_zones, count)
        op.zones += [(tile, zone) for zone in zones or []]
        return zones

    def take_line(self, op, tile):
        lines = self.take_lines(op, tile, 1)
        return None if lines is None else lines[0]

    def take_lines(self, op, tile, count):
        """count consecutive event lines of tile."""
        indices = self.consecutive(self.tiles[tile].free_lines, count)
        if indices is None:
            return None
        op.lines += [(tile, index) for index in indices]
        return [event_line(tile, index) for index in indices]

    def take_area(self, op, tile, area, count=1):
        """count consecutive zones of a DRAM area of tile ("cached" or "dma")."""
        zones = self.consecutive(getattr(self.tiles[tile], f"free_{area}"), count)
        op.areas += [(tile, area, zone) for zone in zones or []]
        return zones

    def take_slot(self, op, tile):
        free = self.tiles[tile].free_slots
        if not free:
            return None
        slot = self.rng.choice(sorted(free))
        free.discard(slot)
        op.slots.append((tile, slot))
        return slot_addr(tile, slot)

    def release(self, op):
        if op.cut:
            return
        for tile, zone in op.zones:
            self.tiles[tile].free_zones.add(zone)
        for tile, index in op.lines:
            self.tiles[tile].free_lines.add(index)
        for tile, slot in op.slots:
            self.tiles[tile].free_slots.add(slot)
        for tile, area, zone in op.areas:
            getattr(self.tiles[tile], f"free_{area}").add(zone)

    def expect_error(self, tile, cls, count=1):
        expected = self.tiles[tile].expected
        expected[cls] = expected.get(cls, 0) + count

    # WORKERS

    def start_workers(self, tile):
        for index in range(self.workers):
            key = (tile, index)
            self.remaining.setdefault(key, self.operations)
            rng = random.Random(f"{self.seed}-{tile}-{index}-{self.remaining[key]}")
            self.tasks[tile].append(cocotb.start_soon(self.worker(tile, key, rng)))

    async def worker(self, tile, key, rng):
        kinds = [kind for kind, weight in self.mix.items()
                 if weight and (not self.tiles[tile].spm or kind not in MEMORY_PORT_KINDS)]
        weights = [self.mix[kind] for kind in kinds]
        while self.remaining[key] > 0:
            kind = rng.choices(kinds, weights)[0]
            ran = await self.run_op(kind, tile, rng)
            if ran:
                self.remaining[key] -= 1
            else:
                await ClockCycles(self.env.dut.clk_i, rng.randrange(20, 80))

    async def run_op(self, kind, origin, rng):
        """Returns False when the op could not start (tiles blocked or resources taken)."""
        others = [tile for tile in range(NUM_TILES) if tile != origin and tile not in self.blocked]
        if origin in self.blocked:
            return False
        op = Op(kind, origin, set())
        generator = getattr(self, f"op_{kind}")
        self.active.append(op)
        try:
            ran = await generator(op, rng, others)
        finally:
            if op in self.active:
                self.active.remove(op)
            for tile in op.involved:
                self.involving[tile] -= 1
            self.release(op)
        if ran:
            self.counts[kind] += 1
        return ran

    def pick_target(self, op, rng, others):
        """Another tile for op to send requests to, or None when none can take them now."""
        if not others:
            return None
        target = rng.choice(others)
        return target if self.involve(op, target) else None

    def involve(self, op, *tiles):
        """Marks tiles other than the origin as targets of op; False if one of them is being reset."""
        targets = {tile for tile in tiles if tile != op.origin}
        if targets & self.blocked:
            return False
        for tile in targets - op.involved:
            self.involving[tile] += 1
        op.involved |= targets
        return True

    # LOCAL SCRATCHPAD

    async def op_local(self, op, rng, others):
        if self.take_zones(op, op.origin) is None:
            return False
        base = zone_addr(op.origin, op.zones[0][1])
        await self.core_ops(op, rng, op.origin, base, rng.randrange(3, 9), ZONE, "")
        return True

    async def core_ops(self, op, rng, target, base, count, longest, label, room=(0, ZONE), origin=None,
                       model=None):
        """Core loads and stores of the origin (or another tile's core) in the bytes room of one zone of
        target, each checked against the model (the target's scratchpad unless given)."""
        origin = op.origin if origin is None else origin
        agent = self.agent(origin)
        model = self.agent(target).reference if model is None else model
        for _ in range(count):
            offset, nbytes = _span(rng, *room, limit=longest)
            ident = rng.randrange(8)
            size = rng.choice([None, None, 3, 2, 0]) if nbytes <= 8 and origin == target else None
            where = f"tile {origin} {label}{{}} {base + offset:#x}+{nbytes}"
            if rng.random() < 0.5:
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                resp = await agent.write(base + offset, data, ident=ident, **_size(size))
                self.check(resp == OKAY, where.format("store") + f" answered {resp}")
                model.write(base + offset, data)
            else:
                data, resp = await agent.read(base + offset, nbytes, ident=ident, **_size(size))
                self.check(resp == OKAY, where.format("load") + f" answered {resp}")
                expected = model.read(base + offset, nbytes)
                self.check(bytes(data) == expected,
                           where.format("load") + f": {bytes(data).hex()} expected {expected.hex()}")

    # LOCAL COUNTER

    async def op_counter(self, op, rng, others):
        agent = self.agent(op.origin)
        line = self.take_line(op, op.origin)
        targets = self.notification_targets(op, rng, others, op.origin)
        if line is None or targets is None:
            return False
        adds = [rng.randrange(1, 1 << 20) for _ in range(rng.randrange(1, 5))]
        word = rng.randrange(1, 1 << 64)
        await counter(agent, line, -sum(adds), [address for _, address in targets], word)
        total = -sum(adds)
        for amount in adds:
            resp = await agent.store_word(line, amount, ident=rng.randrange(8))
            self.check(resp == OKAY, f"tile {op.origin} counter add to {line:#x} answered {resp}")
            total += amount
            value, resp = await agent.load_word(line)
            self.check(resp == OKAY and value == total & (2**64 - 1),
                       f"tile {op.origin} counter {line:#x} reads {value:#x}, expected {total & (2**64 - 1):#x}")
        await self.all_notified(op, op.origin, targets, word)
        return True

    def notification_targets(self, op, rng, others, counter_tile):
        """One to four (tile, address) notification targets; a tile of None marks an address that fails the
        counter tile's own check, which is skipped and logged as a refused command. None if out of slots."""
        targets = []
        for index in range(rng.randrange(1, 5)):
            # at least one address is good: the drain has read them all once its notification lands, so the
            # line can be reused after that without a late fire reading the next owner's addresses
            if index and rng.random() < 0.15:
                targets.append((None, window(counter_tile) + 0x4000_0000 + 8 * rng.randrange(512)))
                op.may_log.append((counter_tile, ERR_COMMAND_REFUSED))
                continue
            mailbox = rng.choice(others + [op.origin])
            if not self.involve(op, mailbox):
                return None
            slot = self.take_slot(op, mailbox)
            if slot is None:
                return None
            targets.append((mailbox, slot))
        return targets

    async def all_notified(self, op, counter_tile, targets, word):
        for mailbox, address in targets:
            if mailbox is None:
                self.expect_error(counter_tile, ERR_COMMAND_REFUSED)
                op.may_log.remove((counter_tile, ERR_COMMAND_REFUSED))
            else:
                await self.notified(op, counter_tile, mailbox, address, word)

    async def notified(self, op, counter_tile, mailbox, slot, word, limit=20000):
        """Waits for the one notification of a crossing; counts it on the network when it leaves the tile."""
        agent = self.agent(mailbox)
        for _ in range(limit // 64):
            value, resp = await agent.load_word(slot)
            if resp == OKAY and value == word:
                break
            await ClockCycles(self.env.dut.clk_i, 64)
        else:
            self.fail(f"no notification from tile {counter_tile} reached {slot:#x} in {limit} cycles")
            return
        agent.reference.write(slot, word.to_bytes(8, "little"))
        if mailbox != counter_tile:
            await ClockCycles(self.env.dut.clk_i, 100)
            sent = [packet for packet in self.env.network.packets
                    if packet.source == counter_tile and not packet.injected and packet.flits[0].head
                    and packet.header.opcode == OP_WRITE and packet.header.target == slot
                    and not packet.header.core]
            key = (counter_tile, slot)
            expected = self.notifications_seen.get(key, 0) + 1
            self.uses.setdefault(key, []).append((self.env.cycle, op.kind, op.origin, word))
            if len(sent) != expected:
                words = [(packet.sent_cycles[0], int.from_bytes(packet.payload()[0], "little")) for packet in sent]
                self.fail(f"{len(sent)} notifications from tile {counter_tile} to {slot:#x} for {expected} "
                          f"crossings: sent (cycle, word) {[(cycle, hex(value)) for cycle, value in words]}, "
                          f"uses (cycle, kind, origin, word) "
                          f"{[(cycle, kind, origin, hex(value)) for cycle, kind, origin, value in self.uses[key]]}")
            self.notifications_seen[key] = len(sent)

    # REMOTE CORE OPS

    async def op_remote(self, op, rng, others):
        target = self.pick_target(op, rng, others)
        if target is None:
            return False
        if self.take_zones(op, target) is None:
            return False
        base = zone_addr(target, op.zones[0][1])
        await self.core_ops(op, rng, target, base, rng.randrange(2, 6), 64, "remote ")
        return True

    async def op_shared(self, op, rng, others):
        """Remote ops of the origin and core ops of the target's own core on the two sides of a random split
        of one zone at once, so both write the same rows."""
        target = self.pick_target(op, rng, others)
        if target is None or self.take_zones(op, target) is None:
            return False
        base = zone_addr(target, op.zones[0][1])
        split = rng.randrange(1, ZONE)
        local = self.core_ops(op, random.Random(rng.random()), target, base, rng.randrange(2, 8), ZONE, "shared ",
                              room=(0, split), origin=target)
        if rng.random() < 0.5:
            far = self.core_ops(op, random.Random(rng.random()), target, base, rng.randrange(2, 6), 64, "remote ",
                                room=(split, ZONE))
        else:
            # a push of the origin lands there instead
            far = self.transfer(op, random.Random(rng.random()), op.origin, target, op.origin, others,
                                place=(base + split, ZONE - split))
        halves = [local, far]
        op.subtasks = [cocotb.start_soon(half) for half in halves]
        for task in op.subtasks:
            await task
        return True

    # TRANSFERS

    async def op_copy(self, op, rng, others):
        return await self.transfer(op, rng, op.origin, op.origin, op.origin, others)

    async def op_push(self, op, rng, others):
        if not others:
            return False
        dest = rng.choice(others)
        ack = dest if rng.random() < 0.25 else op.origin
        return await self.transfer(op, rng, op.origin, dest, ack, others)

    async def op_pull(self, op, rng, others):
        if not others:
            return False
        return await self.transfer(op, rng, rng.choice(others), op.origin, op.origin, others)

    async def op_third(self, op, rng, others):
        if len(others) < 2:
            return False
        source, dest = rng.sample(others, 2)
        return await self.transfer(op, rng, source, dest, dest, others)

    async def transfer(self, op, rng, source, dest, ack, others, place=None, dram=None, source_room=None):
        """place: (address, most bytes) inside a zone the op already holds, else the op takes zones. dram:
        "source" reads the origin's DRAM source area, or the bytes source_room (address, length) of DRAM that
        the op holds, "dest" writes zones of the origin's DRAM area (or place in it)."""
        if not self.involve(op, source, dest, ack):
            return False
        if place is None:
            size = rng.choice([rng.randrange(1, 65), rng.randrange(1, 257), rng.randrange(1, MAX_TRANSFER + 1)])
            dest_offset = rng.randrange(ZONE)
            count = -(-(dest_offset + size) // ZONE)
            zones = self.take_area(op, dest, "dma", count) if dram == "dest" else self.take_zones(op, dest, count)
        else:
            size = rng.randrange(1, place[1] + 1)
            zones = [None]
        room = SOURCE_ZONES * ZONE if source_room is None else source_room[1]
        size = min(size, room)
        source_offset = rng.randrange(0, room - size + 1)
        command_line = self.take_line(op, op.origin)
        ack_line = self.take_line(op, ack)
        if zones is None or command_line is None or ack_line is None:
            return False
        targets = self.notification_targets(op, rng, others, ack)
        if targets is None:
            return False
        origin_state = self.tiles[op.origin]
        if dram == "source":
            source_addr = (dma_base(source) if source_room is None else source_room[0]) + source_offset
            data = origin_state.dma.read(source_addr, size)
        else:
            source_addr = window(source) + source_offset
            data = self.agent(source).reference.read(source_addr, size)
        if place:
            dest_addr = place[0]
        elif dram == "dest":
            dest_addr = dma_addr(dest, zones[0]) + dest_offset
        else:
            dest_addr = zone_addr(dest, zones[0]) + dest_offset
        extra = rng.choice([0, 0, rng.randrange(1, 4096)])
        word = rng.randrange(1, 1 << 64)
        ack_agent = self.agent(ack)
        await make_state(self.agent(op.origin), command_line, ST_COMMAND)
        await counter(ack_agent, ack_line, -(size + extra), [address for _, address in targets], word)
        entry = self.ledger.start(dest_addr, size, ack_line)
        order = rng.sample(range(4), 4)
        words = [size, source_addr, dest_addr, ack_line]
        ident = rng.randrange(8)
        what = f"{op.kind} from tile {op.origin}: {size} bytes {source_addr:#x} -> {dest_addr:#x}"
        try:
            for index in order:
                resp = await self.agent(op.origin).store_word(command_line + 8 * index, words[index], ident=ident)
                self.check(resp == OKAY, f"tile {op.origin} argument {index} store answered {resp}")
            if extra:
                await ClockCycles(self.env.dut.clk_i, rng.randrange(0, 200))
                resp = await ack_agent.store_word(ack_line, extra, ident=rng.randrange(8))
                self.check(resp == OKAY, f"tile {ack} counter add answered {resp}")
            await self.wait_zero(ack_agent, ack_line, f"{what}, ack on {ack}")
            await self.all_notified(op, ack, targets, word)
            landed, resp = await self.agent(dest).read(dest_addr, size)
            self.check(resp == OKAY and bytes(landed) == data, f"{what} differ")
            if dram == "dest":
                self.landed_in_memory(op, dest, zones, dest_addr, data, what)
            else:
                self.agent(dest).reference.write(dest_addr, data)
            _, meta = await line_state(ack_agent, ack_line)
            self.check(not meta & (1 << 6), f"{what}: counter sticky error set")
        finally:
            self.ledger.finish(entry)
        # bytes that stay in the own tile or go to its memory port never cross the link
        if dram and origin_state.spm:
            sender, dest_tile, pulled = MEMORY_TILE, MEMORY_TILE if dram == "dest" else dest, True
        else:
            sender = op.origin if dram == "source" else source
            dest_tile = op.origin if dram == "dest" else dest
            pulled = dram is None and source != op.origin
        if sender != dest_tile:
            once = all(count == 1 for count in entry.landed)
            self.check(once, f"{what}: landings per byte {sorted(set(entry.landed))}")
            if ack != dest_tile or pulled:
                self.check(entry.acked == size, f"{what}: {entry.acked} bytes acked")
        return True

    def landed_in_memory(self, op, tile, zones, dest_addr, data, what):
        """Memory holds the transfer's bytes at the destination, and the rest of its zones unchanged."""
        state = self.tiles[tile]
        state.dma.write(dest_addr, data)
        if zones[0] is not None:
            low, high = dma_addr(tile, zones[0]), dma_addr(tile, zones[-1] + 1)
        else:
            # a place in a zone whose other bytes the op's core changes meanwhile
            low, high = dest_addr, dest_addr + len(data)
        held = bytes(state.memory.read(low, high - low))
        expected = state.dma.read(low, high - low)
        if held != expected:
            first = next(index for index in range(high - low) if held[index] != expected[index])
            self.fail(f"{what}: memory differs from byte {low + first:#x} on")

    async def wait_zero(self, agent, line, what, limit=40000):
        for _ in range(limit // 64):
            value, resp = await agent.load_word(line)
            if resp == OKAY and value == 0:
                return
            await ClockCycles(self.env.dut.clk_i, 64)
        raise WatchdogExpired(f"{what}: counter {line:#x} reads {value:#x} after {limit} cycles")

    # CACHED TRAFFIC

    async def op_cached(self, op, rng, others):
        """Core loads and stores on one to four cached zones of the own DRAM space, which share their sets
        with every other cached zone; then maybe a clean of their lines, after which memory holds them."""
        state = self.tiles[op.origin]
        zones = []
        for _ in range(rng.randrange(1, 5)):
            taken = self.take_area(op, op.origin, "cached")
            if taken is None:
                break
            zones += taken
        if not zones:
            return False
        for zone in zones:
            base = cached_addr(op.origin, zone)
            state.cached_written.add(zone)
            await self.core_ops(op, rng, op.origin, base, rng.randrange(2, 7), ZONE, "cached ", model=state.dram)
        if rng.random() < 0.3:
            for zone in zones:
                for line in range(ZONE // 64):
                    await self.maintain(op.origin, cached_addr(op.origin, zone) + 64 * line, rng.random() < 0.5)
        return True

    async def maintain(self, tile, line, invalidate, limit=4000):
        """Clean (and maybe invalidate) by address; memory then holds the line as the model has it."""
        agent = self.agent(tile)
        state = self.tiles[tile]
        async with agent.sequence_lock:
            await agent.write_reg(reg.MAINT_ADDR_LO, line & 0xFFFF_FFFF)
            await agent.write_reg(reg.MAINT_ADDR_HI, line >> 32)
            await agent.write_reg(reg.MAINT_CONTROL, MAINT_START | MAINT_CLEAN | (MAINT_INVALIDATE * invalidate))
            for _ in range(limit // 8):
                status = await agent.read_reg(reg.MAINT_STATUS)
                if not status & BUSY:
                    break
            self.check(status == DONE, f"tile {tile} clean of {line:#x} ended with MAINT_STATUS {status:#x}")
        # a line evicted just before the clean may still have its write-back in flight
        expected = state.dram.read(line, 64)
        for _ in range(limit // 16):
            if bytes(state.memory.read(line, 64)) == expected:
                return
            await ClockCycles(self.env.dut.clk_i, 16)
        self.fail(f"tile {tile} cleaned line {line:#x}: memory holds {bytes(state.memory.read(line, 64)).hex()}, "
                  f"expected {expected.hex()}")

    # DRAM TRANSFERS

    async def op_dram(self, op, rng, others):
        """A transfer from the own DRAM source area into a zone of the own or another tile, or from the own
        scratchpad into the own DRAM area with the ack on the own tile."""
        if self.tiles[op.origin].memory is None:
            return False
        if rng.random() < 0.5:
            dest = rng.choice(others + [op.origin])
            # data read from the memory tile credits the ack counter where it lands
            ack = dest if self.tiles[op.origin].spm else rng.choice([dest, op.origin])
            return await self.transfer(op, rng, op.origin, dest, ack, others, dram="source")
        return await self.transfer(op, rng, op.origin, op.origin, op.origin, others, dram="dest")

    # QUEUES

    async def op_queue_far(self, op, rng, others):
        return await self.op_queue(op, rng, others)

    async def op_queue(self, op, rng, others):
        """A queue on the origin with a stream of enqueues and a stream of dequeues running at once.

        Each stream issues its next op only once the last one has taken effect, and neither has more ops
        than the body has entries, so the queue never fills and the k-th dequeue gets the k-th item. Enqueues
        come from the own core, from another tile's core and as packets from another tile's command; dequeues
        from the own core and as packets, whose deliveries go back to their sender (in queue_far also to the
        queue's or a third tile).
        """
        origin = op.origin
        code = rng.choice(QUEUE_CODES)
        entries = 8 << code
        lines = self.take_lines(op, origin, 1 + entries * 8 // 64)
        if lines is None:
            return False
        senders = [tile for tile in others if rng.random() < 0.6 and self.involve(op, tile)]
        count = rng.randrange(1, min(entries, 8) + 1)
        items = [rng.randrange(1, 1 << 64) for _ in range(count)]
        enqueues = [rng.choice(["local"] + [(tile, way) for tile in senders for way in ("core", "packet")])
                    for _ in range(count)]
        dequeues = [rng.choice(["local"] + senders) for _ in range(count)]
        # one command line and source slot per sender and stream, reused op after op
        streams = {}
        for key in {(how, "enqueue") for how in enqueues if how != "local"} | {
                (how, "dequeue") for how in dequeues if how != "local"}:
            sender = key[0][0] if key[1] == "enqueue" else key[0]
            resources = (self.take_slot(op, sender), self.take_line(op, sender),
                         self.take_line(op, sender) if key[1] == "enqueue" else 0)
            if None in resources:
                return False
            streams[key] = resources
        responses = []
        for how in dequeues:
            # queue_far: a packet dequeue may name the queue's tile or a third tile for its delivery
            home = origin if how == "local" else rng.choice(senders + [origin]) if op.kind == "queue_far" else how
            slot = self.take_slot(op, home)
            if slot is None:
                return False
            responses.append((home, slot))
        agent = self.agent(origin)
        descriptor = lines[0]
        failure = rng.randrange(1 << 64)
        for body in lines[1:]:
            await make_state(agent, body, ST_SCRATCHPAD)
        await make_state(agent, descriptor, ST_QUEUE | code << 3)
        assert await agent.store_word(descriptor + 16, failure) == OKAY
        self.env.queues.declare(descriptor, entries)
        what = f"queue {descriptor:#x} of {entries} entries"
        self.log("%s: enqueues %s, dequeues %s to %s", what, enqueues, dequeues,
                 [hex(slot) for _, slot in responses])
        for (sender, _), (slot, command_line, _) in streams.items():
            await make_state(self.agent(sender if isinstance(sender, int) else sender[0]), command_line, ST_COMMAND)

        async def enqueue_stream():
            for item, how in zip(items, enqueues):
                key = self.env.queues.enqueue(descriptor, item)
                if key:
                    op.queue_keys.append(key)
                if how == "local":
                    resp = await agent.store_word(descriptor, item, ident=rng.randrange(8))
                    self.check(resp == OKAY, f"{what}: local enqueue answered {resp}")
                elif how[1] == "core":
                    async with self.toward(origin):
                        resp = await self.agent(how[0]).store_word(descriptor, item, ident=rng.randrange(8))
                    self.check(resp == OKAY, f"{what}: remote enqueue from tile {how[0]} answered {resp}")
                else:
                    await self.queue_packet(how[0], streams[(how, "enqueue")], descriptor, item, what)

        async def dequeue_stream():
            for (home, slot), how in zip(responses, dequeues):
                key = self.env.queues.dequeue(descriptor, slot)
                if key:
                    op.queue_keys.append(key)
                if how == "local":
                    resp = await agent.store_word(descriptor + 8, slot, ident=rng.randrange(8))
                    self.check(resp == OKAY, f"{what}: local dequeue answered {resp}")
                else:
                    await self.queue_packet(how, streams[(how, "dequeue")], descriptor + 8, slot, what)

        op.subtasks = [cocotb.start_soon(enqueue_stream()), cocotb.start_soon(dequeue_stream())]
        for task in op.subtasks:
            await task
        for item, (home, slot) in zip(items, responses):
            await self.delivered_to(home, slot, item, f"{what}: delivery")
        state, meta = await line_state(agent, descriptor)
        self.check(state == ST_QUEUE and meta == (count % entries) | code << 20,
                   f"{what}: descriptor state {state} metadata {meta:#x} after {count} matches, expected head "
                   f"{count % entries} and count 0")
        return True

    @contextlib.asynccontextmanager
    async def toward(self, tile):
        """Requests in flight to tile, which a reset of it waits for; none starts while it is blocked."""
        while tile in self.blocked:
            await ClockCycles(self.env.dut.clk_i, 64)
        self.involving[tile] += 1
        try:
            yield
        finally:
            self.involving[tile] -= 1

    async def queue_packet(self, sender, resources, word_addr, value, what, may_be_full=False):
        """An 8-byte WRITE from a command of sender to a queue word, carrying value; waits until the queue
        has taken it (its ACK when it has an ack counter, else its delivery to the queue's tile and then
        time to pass its bank). Returns False when a queue that may be full refused the enqueue."""
        slot, command_line, ack_line = resources
        agent = self.agent(sender)
        data = value.to_bytes(8, "little")
        assert await agent.write(slot, data, size=3) == OKAY
        agent.reference.write(slot, data)
        if ack_line:
            await counter(agent, ack_line, -8)
        network = self.env.network
        before = len(network.packets)
        async with self.toward(tile_of(word_addr)):
            for index in self.rng.sample(range(4), 4):
                resp = await agent.store_word(command_line + 8 * index, [8, slot, word_addr, ack_line][index])
                self.check(resp == OKAY, f"{what}: argument {index} on tile {sender} answered {resp}")
            if ack_line:
                if may_be_full:
                    return await self.enqueue_answer(agent, ack_line, f"{what}: enqueue packet from tile {sender}")
                await self.wait_zero(agent, ack_line, f"{what}: enqueue packet from tile {sender}")
                return True
            for _ in range(20000 // 16):
                if any(packet.source == sender and packet.delivered and packet.flits[0].head
                       and packet.header.opcode == OP_WRITE and packet.header.target == word_addr
                       for packet in network.packets[before:]):
                    break
                await ClockCycles(self.env.dut.clk_i, 16)
            else:
                self.fail(f"{what}: dequeue packet from tile {sender} not delivered")
            await ClockCycles(self.env.dut.clk_i, 200)

    async def delivered_to(self, home, slot, item, what, limit=6000):
        agent = self.agent(home)
        for _ in range(limit // 64):
            value, resp = await agent.load_word(slot)
            if resp == OKAY and value == item:
                agent.reference.write(slot, item.to_bytes(8, "little"))
                return
            await ClockCycles(self.env.dut.clk_i, 64)
        stale = await agent.read_reg(reg.err_count(ERR_STALE_REPLY))
        self.fail(f"{what} of {item:#x} to {slot:#x} on tile {home} not seen in {limit} cycles (reads {value:#x}, "
                  f"{stale} stale replies logged there so far)")

    # RECONFIGURATION WALKS

    async def op_walk(self, op, rng, others):
        """Locks a way over the sets of the cached zones while they carry traffic, fills and checks the new
        scratchpad lines, then unlocks them again."""
        state = self.tiles[op.origin]
        if state.walking:
            return False
        state.walking = True
        try:
            await self.walk(op, rng)
        finally:
            state.walking = False
        return True

    async def walk(self, op, rng):
        agent = self.agent(op.origin)
        way = rng.choice(WALK_WAYS)
        base = window(op.origin) + WALK_OFFSET
        size = 1 << WALK_LOG2
        what = f"tile {op.origin} walk of way {way}"
        control = control_word(KIND_SCRATCHPAD, WALK_LOG2, way, DOMAIN)
        if not await self.reconfigure(agent, WALK_INDEX, control, base, unlock=False, what=what):
            return
        data, resp = await agent.read(base, size)
        self.check(resp == OKAY and bytes(data) == bytes(size), f"{what}: locked lines do not read zero")
        data = bytes(rng.randrange(256) for _ in range(size))
        resp = await agent.write(base, data)
        self.check(resp == OKAY, f"{what}: store to the locked lines answered {resp}")
        await ClockCycles(self.env.dut.clk_i, rng.randrange(200, 2000))
        # locked lines are never victims of the cached traffic in their sets
        got, resp = await agent.read(base, size)
        self.check(resp == OKAY and bytes(got) == data, f"{what}: locked lines changed under cached traffic")
        await self.reconfigure(agent, WALK_INDEX, control, base, unlock=True, what=what)
        resp = await agent.write(base, bytes(8), size=3)
        self.check(resp == SLVERR, f"{what}: store after the unlock answered {resp}")
        self.expect_error(op.origin, ERR_LOCAL_ACCESS)

    async def reconfigure(self, agent, index, control, base, unlock, what, limit=40000):
        async with agent.sequence_lock:
            if not unlock:
                await agent.program(index, base, control)
            await agent.write_reg(reg.RECONF_CONTROL, index << 8 | int(unlock) << 1 | 1)
            for _ in range(limit // 8):
                status = await agent.read_reg(reg.RECONF_STATUS)
                if not status & BUSY:
                    break
        self.check(status == DONE, f"{what}: {'unlock' if unlock else 'lock'} ended with RECONF_STATUS {status:#x}")
        return status == DONE

    # ERRORS

    async def op_refused(self, op, rng, others):
        """A command that breaks a transfer rule: nothing is sent, its counter keeps its value."""
        dest = self.pick_target(op, rng, others)
        if dest is None:
            return False
        zones = self.take_zones(op, dest)
        command_line = self.take_line(op, op.origin)
        ack_line = self.take_line(op, op.origin)
        if zones is None or command_line is None or ack_line is None:
            return False
        agent = self.agent(op.origin)
        words = [64, window(op.origin) + rng.randrange(SOURCE_ZONES * ZONE - 64),
                 zone_addr(dest, zones[0]) + rng.randrange(64), ack_line]
        case = rng.randrange(5)
        if case == 0:
            words[0] = 0
        elif case == 1:
            words[0] |= 1 << rng.randrange(32, 64)
        elif case == 2:
            words[2] |= 1 << rng.randrange(40, 64)
        elif case == 3:
            words[3] = 0x1000 + 64 * rng.randrange(64)
        else:
            # a source on another tile, with the destination there and the ack here
            words[1] = window(dest) + rng.randrange(SOURCE_ZONES * ZONE - 64)
        await make_state(agent, command_line, ST_COMMAND)
        await counter(agent, ack_line, -100)
        op.may_log.append((op.origin, ERR_COMMAND_REFUSED))
        for index in rng.sample(range(4), 4):
            resp = await agent.store_word(command_line + 8 * index, words[index], ident=rng.randrange(8))
            self.check(resp == OKAY, f"tile {op.origin} argument {index} of a refused command answered {resp}")
        await ClockCycles(self.env.dut.clk_i, 300)
        value, resp = await agent.load_word(ack_line)
        self.check(resp == OKAY and value == (-100) & (2**64 - 1),
                   f"tile {op.origin} refused command case {case}: its counter reads {value:#x}")
        op.may_log.clear()
        self.expect_error(op.origin, ERR_COMMAND_REFUSED)
        return True

    async def op_fault(self, op, rng, others):
        agent = self.agent(op.origin)
        choice = rng.randrange(3)
        if choice == 0:
            addr = window(op.origin) + 0x4000_0000 + 32 * rng.randrange(1024)
            resp = await agent.write(addr, bytes(32))
        elif choice == 1:
            # wrong domain, unprivileged, on the read-only source zones
            addr = window(op.origin) + 8 * rng.randrange(SOURCE_ZONES * ZONE // 8)
            resp = await agent.write(addr, bytes(8), domain=(DOMAIN + 1) % 16, size=3)
        else:
            addr = window(op.origin) + 64 * rng.randrange(SOURCE_ZONES * 4) | ALIAS
            _, resp = await agent.read(addr, 32)
        self.expect_error(op.origin, ERR_LOCAL_ACCESS)
        self.check(resp == SLVERR, f"tile {op.origin} protection fault at {addr:#x} answered {resp}")
        return True

    async def op_remote_fault(self, op, rng, others):
        target = self.pick_target(op, rng, others)
        if target is None:
            return False
        addr = window(target) + GUARDED_OFFSET + 32 * rng.randrange(32)
        op.may_log.append((target, ERR_REMOTE_ACCESS))
        if rng.random() < 0.5:
            resp = await self.agent(op.origin).write(addr, bytes(rng.randrange(256) for _ in range(32)))
        else:
            _, resp = await self.agent(op.origin).read(addr, 32)
        op.may_log.clear()
        self.expect_error(target, ERR_REMOTE_ACCESS)
        self.check(resp == SLVERR, f"tile {op.origin} remote op to closed {addr:#x} answered {resp}")
        return True

    async def op_timeout(self, op, rng, others):
        target = self.pick_target(op, rng, others)
        if target is None:
            return False
        if self.take_zones(op, target) is None:
            return False
        addr = zone_addr(target, op.zones[0][1]) + 32 * rng.randrange(8)
        network = self.env.network
        hold = network.hold(lambda header: header.opcode == OP_RDATA and header.core
                            and header.dest_tile == op.origin and header.target == addr, limit=1)
        try:
            _, resp = await self.agent(op.origin).read(addr, 32)
            self.check(resp == SLVERR, f"tile {op.origin} remote load held past the timeout answered {resp}")
            self.check(len(hold.packets) == 1, "the held RDATA of a timed-out load is missing")
        finally:
            network.release(hold)
        self.expect_error(op.origin, ERR_TIMEOUT)
        self.expect_error(op.origin, ERR_STALE_REPLY)
        await ClockCycles(self.env.dut.clk_i, 200)
        return True

    # REGISTER CHANGES UNDER TRAFFIC

    async def op_commit(self, op, rng, others):
        agent = self.agent(op.origin)
        state = self.tiles[op.origin]
        probe = window(op.origin) + PROBE_OFFSET
        async with agent.sequence_lock:
            if rng.random() < 0.5:
                writable = not state.probe_writable
                control = control_word(KIND_SCRATCHPAD, PROBE_LOG2, PROBE_WAY, DOMAIN, local=(1, int(writable)))
                await agent.program(PROBE_INDEX, probe, control)
                await agent.commit(PROBE_INDEX)
                state.probe_writable = writable
            else:
                # the data region's own entry again, unchanged, while its zones carry traffic
                control = control_word(KIND_SCRATCHPAD, WAY_BYTES.bit_length() - 1, 1, DOMAIN)
                await agent.program(0, window(op.origin), control)
                await agent.commit(0)
            offset = 8 * rng.randrange(128)
            data = bytes(rng.randrange(256) for _ in range(8))
            resp = await agent.write(probe + offset, data, size=3)
            if state.probe_writable:
                self.check(resp == OKAY, f"tile {op.origin} store to the writable probe region answered {resp}")
                agent.reference.write(probe + offset, data)
            else:
                self.check(resp == SLVERR, f"tile {op.origin} store to the read-only probe region answered {resp}")
                self.expect_error(op.origin, ERR_LOCAL_ACCESS)
            got, resp = await agent.read(probe + offset, 8, size=3)
            self.check(resp == OKAY and bytes(got) == agent.reference.read(probe + offset, 8),
                       f"tile {op.origin} probe region read {bytes(got).hex()}")
        return True

    # RESET OF ONE TILE IN MID-TRAFFIC

    async def reset_tile(self, victim, rng):
        env = self.env
        self.blocked.add(victim)
        self.log("reset of tile %d: waiting for the requests sent to it", victim)
        for _ in range(200000):
            if self.involving[victim] == 0:
                break
            await RisingEdge(env.dut.clk_i)
        else:
            raise WatchdogExpired(f"requests to tile {victim} did not drain before its reset")
        await ClockCycles(env.dut.clk_i, rng.randrange(0, 40))
        for op in [op for op in self.active if op.origin == victim]:
            op.cut = True
            for tile, zone in op.zones:
                if tile != victim:
                    self.tiles[tile].lost_zones.add(zone)
            # the op's counter may still cross and notify later, also on the reset tile itself
            for tile, slot in op.slots:
                self.tiles[tile].lost_slots.add(slot)
            for tile, cls in op.may_log:
                slack = self.tiles[tile].slack
                slack[cls] = slack.get(cls, 0) + 1
            self.env.queues.forget(op.queue_keys)
            for tile in op.involved:
                self.involving[tile] -= 1
            op.involved = set()
        for op in [op for op in self.active if op.origin == victim]:
            for task in op.subtasks:
                task.cancel()
        for task in self.tasks[victim]:
            task.cancel()
        self.tasks[victim] = []
        env.acks.cut(victim, env.network.cycle)
        agent = self.agent(victim)
        agent.pin("rst_ni").value = 0
        await ClockCycles(env.dut.clk_i, rng.randrange(1, 8))
        agent.pin("rst_ni").value = 1
        agent.reference.reset()
        await env.wait_open([victim])
        state = self.tiles[victim]
        state.incarnation = state.incarnation % 255 + 1
        await self.setup_tile(victim)
        # a late notification of a cut op's counter may meet the tile before its regions are back
        state.slack[ERR_REMOTE_ACCESS] = len(state.lost_slots)
        await self.publish(victim)
        self.blocked.discard(victim)
        self.log("reset of tile %d done, incarnation %d", victim, state.incarnation)
        self.start_workers(victim)

    async def resetter(self):
        rng = random.Random(self.rng.random())
        for _ in range(self.resets):
            await ClockCycles(self.env.dut.clk_i, rng.randrange(*self.reset_gap))
            if self.done:
                return
            await self.reset_tile(rng.randrange(NUM_TILES), rng)

    # RUN AND FINAL CHECKS

    async def run(self):
        await self.setup()
        for tile in range(NUM_TILES):
            self.start_workers(tile)
        resetter = cocotb.start_soon(self.resetter())
        while True:
            await ClockCycles(self.env.dut.clk_i, 200)
            if all(value <= 0 for value in self.remaining.values()) and not self.blocked:
                break
        self.done = True
        resetter.cancel()
        for tasks in self.tasks.values():
            for task in tasks:
                await task
        for agent in self.env.tiles:
            unpause(agent.axi.read_if.r_channel)
            unpause(agent.axi.write_if.b_channel)
        self.log("operations run: %s", self.counts)

    async def final_checks(self):
        env = self.env
        self.log("final checks: waiting for a quiet network")
        await env.quiet()
        await ClockCycles(env.dut.clk_i, 300)
        sent = env.network.flits_sent()
        await ClockCycles(env.dut.clk_i, 300)
        self.check(env.network.flits_sent() == sent, "flits left a quiet system")
        for problem in env.network.leftovers():
            self.fail(f"quiescence: {problem}")
        await _gather([self.quiescence(tile) for tile in range(NUM_TILES)])
        self.log("final checks: compare of every tile's data region and DRAM space")
        await _gather([self.compare_tile(tile) for tile in range(NUM_TILES)])
        await _gather([self.compare_dram(tile) for tile in range(NUM_TILES) if self.tiles[tile].memory])
        for tile, monitor in self.monitors.items():
            for cycle, text in monitor.violations[:4]:
                self.fail(f"tile {tile} memory port, cycle {cycle}: {text}")
        self.log("final checks: error counts")
        for tile in range(NUM_TILES):
            await self.compare_errors(tile)
        assert not self.failures, f"{len(self.failures)} failures:\n" + "\n".join(self.failures[:20])

    async def compare_tile(self, tile):
        agent = self.agent(tile)
        state = self.tiles[tile]
        base = window(tile)
        data = bytearray()
        for offset in range(0, WAY_BYTES, ZONE):
            chunk, resp = await agent.read(base + offset, ZONE, ident=tile)
            self.check(resp == OKAY, f"tile {tile}: read of zone {offset // ZONE} answered {resp}")
            data += bytes(chunk)
        self.log("tile %d data region read", tile)
        data = bytes(data)
        for zone in range(ZONES):
            if zone in state.lost_zones:
                continue
            low, high = ZONE * zone, ZONE * (zone + 1)
            if zone == MAILBOX_ZONE:
                for slot in range(SLOTS):
                    if slot in state.lost_slots:
                        continue
                    got = data[low + 8 * slot : low + 8 * slot + 8]
                    expected = agent.reference.read(base + low + 8 * slot, 8)
                    self.check(got == expected, f"tile {tile} mailbox slot {slot}: {got.hex()} != {expected.hex()}")
                continue
            expected = agent.reference.read(base + low, ZONE)
            if data[low:high] != expected:
                first = next(index for index in range(ZONE) if data[low + index] != expected[index])
                self.fail(f"tile {tile} zone {zone} differs from the model from byte {first}")
        probe = base + PROBE_OFFSET
        got, resp = await agent.read(probe, 1024)
        self.check(resp == OKAY and bytes(got) == agent.reference.read(probe, 1024), f"tile {tile} probe region")

    async def quiescence(self, tile):
        """Nothing left on the memory port, and no walk or maintenance running."""
        agent = self.agent(tile)
        state = self.tiles[tile]
        if state.memory is None or state.spm:
            return
        monitor = self.monitors.get(tile)
        self.check(state.memory.idle(), f"quiescence: tile {tile} has memory transactions open")
        self.check(monitor is None or monitor.idle(), f"quiescence: tile {tile} memory port not idle")
        status = await agent.read_reg(reg.RECONF_STATUS)
        self.check(not status & BUSY, f"quiescence: tile {tile} RECONF_STATUS {status:#x}")
        status = await agent.read_reg(reg.MAINT_STATUS)
        self.check(not status & BUSY, f"quiescence: tile {tile} MAINT_STATUS {status:#x}")

    async def compare_dram(self, tile):
        """Cached zones that carried traffic read through the core, then cleaned, so memory holds all of them;
        the non-cacheable area in memory."""
        agent = self.agent(tile)
        state = self.tiles[tile]
        for zone in sorted(state.cached_written):
            addr = cached_addr(tile, zone)
            got, resp = await agent.read(addr, ZONE, ident=tile)
            expected = state.dram.read(addr, ZONE)
            if resp != OKAY or bytes(got) != expected:
                self.fail(f"tile {tile} cached zone {zone} at {addr:#x} reads {bytes(got)[:16].hex()}... (resp "
                          f"{resp}), expected {expected[:16].hex()}...")
        for zone in sorted(state.cached_written):
            for line in range(ZONE // 64):
                await self.maintain(tile, cached_addr(tile, zone) + 64 * line, invalidate=True)
        for zone in range(0 if state.spm else CACHED_ZONES):
            addr = cached_addr(tile, zone)
            self.check(bytes(state.memory.read(addr, ZONE)) == state.dram.read(addr, ZONE),
                       f"tile {tile} cached zone {zone}: memory differs after the final clean")
        size = 1 << DMA_LOG2
        held = bytes(state.memory.read(dma_base(tile), size))
        expected = state.dma.read(dma_base(tile), size)
        if held != expected:
            first = next(index for index in range(size) if held[index] != expected[index])
            self.fail(f"tile {tile} DRAM area differs from the model from {dma_base(tile) + first:#x} on")
        self.log("tile %d DRAM space compared, %d cached zones cleaned", tile, len(state.cached_written))

    async def compare_errors(self, tile):
        agent = self.agent(tile)
        state = self.tiles[tile]
        for cls in (ERR_LOCAL_ACCESS, ERR_REMOTE_ACCESS, ERR_TIMEOUT, ERR_COMMAND_REFUSED, *self.PACKET_CLASSES):
            count = await agent.read_reg(reg.err_count(cls))
            low = state.expected.get(cls, 0)
            high = low + state.slack.get(cls, 0)
            if not low <= count <= high:
                first = (await agent.read_reg(reg.err_addr_hi(cls))) << 32 | await agent.read_reg(reg.err_addr_lo(cls))
                source = await agent.read_reg(reg.err_source(cls))
                self.fail(f"tile {tile} logged {count} errors of class {cls}, expected {low}"
                          + (f" to {high}" if high != low else "") + f"; first at {first:#x} from {source:#x}")
        count = await agent.read_reg(reg.err_count(ERR_STALE_REPLY))
        self.check(count >= state.expected.get(ERR_STALE_REPLY, 0),
                   f"tile {tile} logged {count} stale replies, fewer than its {state.expected.get(ERR_STALE_REPLY, 0)}"
                   " late replies")

    # FAILURES

    def check(self, condition, text):
        if not condition:
            self.fail(text)

    def fail(self, text):
        self.env.log.error("cycle %d: %s", self.env.cycle, text)
        self.failures.append(f"cycle {self.env.cycle}: {text}")


def _span(rng, low, high, limit=None):
    """Random offset and length inside [low, high) of a zone, with every alignment."""
    room = high - low
    longest = min(room, limit or room)
    nbytes = rng.choice([1, 2, 4, 8, rng.randrange(1, 33), rng.randrange(1, longest + 1), longest])
    nbytes = min(nbytes, longest)
    offset = low + rng.randrange(0, room - nbytes + 1)
    return offset, nbytes


def _size(size):
    return {} if size is None else {"size": size}


def _pauses(rng, busy):
    while True:
        yield rng.random() < busy


async def _gather(coroutines):
    tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]
    for task in tasks:
        await task
