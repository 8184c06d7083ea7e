"""Random traffic of four tiles at once, drawn from a weighted mix of operation kinds, and the zone model that
predicts every read."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_LOCAL_ACCESS,
    ERR_REMOTE_ACCESS,
    ERR_STALE_REPLY,
    ERR_TIMEOUT,
)
from dv.net.packet import OP_ACK, OP_RDATA, OP_WRITE, window

from .env import ALIAS, KIND_SCRATCHPAD, NUM_TILES, WAY_BYTES, WatchdogExpired, control_word, unpause
from .software import (
    DOMAIN,
    GUARDED_OFFSET,
    OKAY,
    SLVERR,
    ST_COMMAND,
    counter,
    event_line,
    line_state,
    make_state,
    set_incarnation,
    set_table,
    tile_regions,
)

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
}

# Kinds whose paths are built elsewhere; a mix that names them fails until their generators are added here
PENDING_KINDS = ("cached", "dram", "queue")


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

    def renew(self):
        self.free_zones = set(POOL)
        self.lost_zones = set()
        self.free_lines = set(range(EVENT_LINES))
        self.free_slots = set(range(SLOTS)) - self.lost_slots  # lost slots stay lost across a reset
        self.expected = {}
        self.slack = {}
        self.probe_writable = True


def zone_addr(tile, zone):
    return window(tile) + ZONE * zone


def slot_addr(tile, slot):
    return zone_addr(tile, MAILBOX_ZONE) + 8 * slot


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


class SystemTraffic:
    """Workers on every tile draw operations from the mix, and a reset runs beside them.

    A 256-byte zone of a data region belongs to one operation at a time, so the order of the ops on its bytes
    is fixed and the model follows it. Transfers read source zones written only at start-up and after a reset.
    """

    def __init__(self, env, seed, mix=None, operations=40, workers=3, resets=1, reset_gap=(3000, 9000),
                 remote_timeout=2500, busy=0.2):
        self.env = env
        self.rng = random.Random(seed)
        self.seed = seed
        self.mix = dict(DEFAULT_MIX if mix is None else mix)
        for kind in self.mix:
            if kind in PENDING_KINDS and self.mix[kind]:
                raise NotImplementedError(f"traffic kind {kind} has no generator yet")
            if kind not in DEFAULT_MIX and kind not in PENDING_KINDS:
                raise ValueError(f"unknown traffic kind {kind}")
        self.operations = operations
        self.workers = workers
        self.resets = resets
        self.reset_gap = reset_gap  # cycles before each reset, drawn in this range
        self.remote_timeout = remote_timeout
        self.busy = busy
        self.tiles = [TileState(tile) for tile in range(NUM_TILES)]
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

    def take_zones(self, op, tile, count=1):
        free = self.tiles[tile].free_zones
        starts = [zone for zone in sorted(free) if all(zone + step in free for step in range(count))]
        if not starts:
            return None
        first = self.rng.choice(starts)
        zones = list(range(first, first + count))
        for zone in zones:
            free.discard(zone)
            op.zones.append((tile, zone))
        return zones

    def take_line(self, op, tile):
        free = self.tiles[tile].free_lines
        if not free:
            return None
        index = self.rng.choice(sorted(free))
        free.discard(index)
        op.lines.append((tile, index))
        return event_line(tile, index)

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
        kinds = [kind for kind, weight in self.mix.items() if weight]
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

    async def core_ops(self, op, rng, target, base, count, longest, label, room=(0, ZONE), origin=None):
        """Core loads and stores of the origin (or another tile's core) in the bytes room of one zone of
        target, each checked against the model."""
        origin = op.origin if origin is None else origin
        agent, owner = self.agent(origin), self.agent(target)
        for _ in range(count):
            offset, nbytes = _span(rng, *room, limit=longest)
            ident = rng.randrange(8)
            size = rng.choice([None, None, 3, 2, 0]) if nbytes <= 8 and not label else None
            where = f"tile {origin} {label}{{}} {base + offset:#x}+{nbytes}"
            if rng.random() < 0.5:
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                resp = await agent.write(base + offset, data, ident=ident, **_size(size))
                self.check(resp == OKAY, where.format("store") + f" answered {resp}")
                owner.reference.write(base + offset, data)
            else:
                data, resp = await agent.read(base + offset, nbytes, ident=ident, **_size(size))
                self.check(resp == OKAY, where.format("load") + f" answered {resp}")
                expected = owner.reference.read(base + offset, nbytes)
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

    async def transfer(self, op, rng, source, dest, ack, others, place=None):
        """place: (address, most bytes) inside a zone the op already holds, else the op takes zones."""
        if not self.involve(op, source, dest, ack):
            return False
        if place is None:
            size = rng.choice([rng.randrange(1, 65), rng.randrange(1, 257), rng.randrange(1, MAX_TRANSFER + 1)])
            dest_offset = rng.randrange(ZONE)
            zones = self.take_zones(op, dest, -(-(dest_offset + size) // ZONE))
        else:
            size = rng.randrange(1, place[1] + 1)
            zones = [None]
        source_offset = rng.randrange(0, SOURCE_ZONES * ZONE - size + 1)
        command_line = self.take_line(op, op.origin)
        ack_line = self.take_line(op, ack)
        if zones is None or command_line is None or ack_line is None:
            return False
        targets = self.notification_targets(op, rng, others, ack)
        if targets is None:
            return False
        source_addr = window(source) + source_offset
        dest_addr = place[0] if place else zone_addr(dest, zones[0]) + dest_offset
        data = self.agent(source).reference.read(source_addr, size)
        extra = rng.choice([0, 0, rng.randrange(1, 4096)])
        word = rng.randrange(1, 1 << 64)
        ack_agent = self.agent(ack)
        await make_state(self.agent(op.origin), command_line, ST_COMMAND)
        await counter(ack_agent, ack_line, -(size + extra), [address for _, address in targets], word)
        entry = self.ledger.start(dest_addr, size, ack_line)
        order = rng.sample(range(4), 4)
        words = [size, source_addr, dest_addr, ack_line]
        ident = rng.randrange(8)
        try:
            for index in order:
                resp = await self.agent(op.origin).store_word(command_line + 8 * index, words[index], ident=ident)
                self.check(resp == OKAY, f"tile {op.origin} argument {index} store answered {resp}")
            if extra:
                await ClockCycles(self.env.dut.clk_i, rng.randrange(0, 200))
                resp = await ack_agent.store_word(ack_line, extra, ident=rng.randrange(8))
                self.check(resp == OKAY, f"tile {ack} counter add answered {resp}")
            await self.wait_zero(ack_agent, ack_line, f"{op.kind} {source}->{dest} of {size} bytes ack on {ack}")
            await self.all_notified(op, ack, targets, word)
            landed, resp = await self.agent(dest).read(dest_addr, size)
            self.check(resp == OKAY and bytes(landed) == data,
                       f"{op.kind} from tile {op.origin}: {size} bytes {source_addr:#x} -> {dest_addr:#x} differ")
            self.agent(dest).reference.write(dest_addr, data)
            _, meta = await line_state(ack_agent, ack_line)
            self.check(not meta & (1 << 6), f"{op.kind} from tile {op.origin}: counter sticky error set")
        finally:
            self.ledger.finish(entry)
        visible = source != dest
        if visible:
            once = all(count == 1 for count in entry.landed)
            self.check(once, f"{op.kind} {source}->{dest} of {size} bytes: landings per byte "
                       f"{sorted(set(entry.landed))}")
        if visible and (ack != dest or op.kind in ("pull", "third")):
            self.check(entry.acked == size, f"{op.kind} {source}->{dest} of {size} bytes: {entry.acked} bytes acked")
        return True

    async def wait_zero(self, agent, line, what, limit=40000):
        for _ in range(limit // 64):
            value, resp = await agent.load_word(line)
            if resp == OKAY and value == 0:
                return
            await ClockCycles(self.env.dut.clk_i, 64)
        raise WatchdogExpired(f"{what}: counter {line:#x} reads {value:#x} after {limit} cycles")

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
        self.log("final checks: compare of every tile's data region")
        await _gather([self.compare_tile(tile) for tile in range(NUM_TILES)])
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

    async def compare_errors(self, tile):
        agent = self.agent(tile)
        state = self.tiles[tile]
        for cls in (ERR_LOCAL_ACCESS, ERR_REMOTE_ACCESS, ERR_TIMEOUT, ERR_COMMAND_REFUSED):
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
