"""System invariants checked from the packets the network delivers and from core reads."""

from collections import Counter
from dataclasses import dataclass, field

from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, OP_WRITE, tile_of

LINE_MASK = ~0x3F
MASK64 = (1 << 64) - 1


def line_of(addr):
    return addr & LINE_MASK


# SCRATCHPAD CONTENTS


class SpmReference:
    """Plain scratchpad bytes of one tile: zero when locked, then as written."""

    def __init__(self, tile):
        self.tile = tile
        self.reset()

    def reset(self):
        self.bytes = {}
        self.ranges = []

    def lock(self, base, size):
        self.ranges.append((base, base + size))
        for addr in range(base, base + size):
            self.bytes[addr] = 0

    def covers(self, addr, nbytes):
        return any(low <= addr and addr + nbytes <= high for low, high in self.ranges)

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self.bytes[addr + offset] = value

    def read(self, addr, nbytes):
        return bytes(self.bytes.get(addr + offset, 0) for offset in range(nbytes))


# ACKNOWLEDGED BYTES


@dataclass
class Transfer:
    name: str
    dest: int
    size: int
    ack: int = 0
    data: bytes = None
    landed: list = field(default_factory=list)
    mismatches: int = 0

    def __post_init__(self):
        self.landed = [0] * self.size


class AckScoreboard:
    """Every acknowledged byte lands exactly once, and acknowledgment totals match what was written."""

    def __init__(self, log):
        self.log = log
        self.transfers = []
        self.written = Counter()  # counter line -> bytes of delivered WRITEs naming it
        self.acked = Counter()  # counter line -> bytes of delivered ACKs
        self.failed_acks = Counter()
        self.core_requests = Counter()  # (tile, core tag, opcode) of core requests delivered
        self.core_replies = Counter()
        self.poisoned = 0
        self.cuts = {}
        self.excluded = set()  # counter lines named by testbench packets

    def exclude(self, line):
        """ACKs to the counter line answer testbench packets and are not counted, until include()."""
        self.excluded.add(line_of(line))

    def include(self, line):
        self.excluded.discard(line_of(line))

    def expect_transfer(self, name, dest, size, ack=0, data=None):
        transfer = Transfer(name, dest, size, ack, data)
        self.transfers.append(transfer)
        return transfer

    def clear(self):
        """Forget all counts, after a reset that cut transfers and core ops on purpose."""
        self.__init__(self.log)

    def cut(self, tile, cycle):
        """A reset of tile at cycle: its counters and core ops, and packets sent for them before, drop out."""
        self.cuts[tile] = cycle
        # lines that cut ops left excluded are free again once their tile is reset
        self.excluded = {line for line in self.excluded if tile_of(line) != tile}
        for table in (self.written, self.acked, self.failed_acks):
            for line in [line for line in table if tile_of(line) == tile]:
                del table[line]
        for table in (self.core_requests, self.core_replies):
            for key in [key for key in table if key[0] == tile]:
                del table[key]

    def _before_cut(self, packet, header):
        tiles = set()
        if header.opcode == OP_WRITE and header.ack_addr:
            tiles.add(tile_of(header.ack_addr))
        if header.opcode == OP_ACK:
            tiles.add(header.dest_tile)
        if header.core:
            tiles.add(header.source_tile if header.opcode in (OP_WRITE, OP_READ) else header.dest_tile)
        return any(tile in self.cuts and packet.sent_cycles[0] <= self.cuts[tile] for tile in tiles)

    def delivered(self, packet):
        if packet.closed_by_reset or packet.injected or not packet.flits[0].head:
            return
        header = packet.header
        if self._before_cut(packet, header):
            return
        if header.opcode == OP_ACK and not header.core and line_of(header.target) in self.excluded:
            return
        if packet.poisoned:
            self.poisoned += 1
        if header.opcode == OP_WRITE:
            if header.core:
                self.core_requests[(header.source_tile, header.core_tag, OP_WRITE)] += 1
            elif header.ack_addr and not packet.poisoned and tile_of(header.ack_addr) != header.dest_tile:
                # an ACK to the destination tile itself loops back inside it and is not seen here
                self.written[line_of(header.ack_addr)] += header.nbytes
            self._land(header.target, packet)
        elif header.opcode == OP_READ and header.core:
            self.core_requests[(header.source_tile, header.core_tag, OP_READ)] += 1
        elif header.opcode == OP_ACK:
            if header.core:
                self.core_replies[(header.dest_tile, header.core_tag, OP_WRITE)] += 1
            elif header.failure:
                self.failed_acks[line_of(header.target)] += 1
            else:
                self.acked[line_of(header.target)] += header.nbytes
        elif header.opcode == OP_RDATA:
            if header.core:
                self.core_replies[(header.dest_tile, header.core_tag, OP_READ)] += 1
            elif not header.failure:
                self._land(header.target, packet)

    def _land(self, target, packet):
        data, poison = packet.payload()
        for transfer in self.transfers:
            low = max(target, transfer.dest)
            high = min(target + len(data), transfer.dest + transfer.size)
            for addr in range(low, high):
                offset = addr - transfer.dest
                transfer.landed[offset] += 1
                if transfer.data is not None and not poison[addr - target]:
                    if data[addr - target] != transfer.data[offset]:
                        transfer.mismatches += 1

    def problems(self):
        problems = []
        for transfer in self.transfers:
            missing = transfer.landed.count(0)
            repeated = sum(1 for count in transfer.landed if count > 1)
            if missing or repeated:
                problems.append(f"transfer {transfer.name}: {missing} bytes never landed, {repeated} landed more "
                                "than once")
            if transfer.mismatches:
                problems.append(f"transfer {transfer.name}: {transfer.mismatches} bytes differ from the source")
            if transfer.ack and tile_of(transfer.ack) != tile_of(transfer.dest):
                acked = self.acked[line_of(transfer.ack)]
                if acked != transfer.size:
                    problems.append(f"transfer {transfer.name}: {acked} bytes acknowledged of {transfer.size}")
        for line in set(self.written) | set(self.acked):
            if self.written[line] != self.acked[line]:
                problems.append(f"counter {line:#x}: WRITEs carried {self.written[line]} bytes, ACKs "
                                f"{self.acked[line]}")
        for key in set(self.core_requests) | set(self.core_replies):
            if self.core_requests[key] != self.core_replies[key]:
                problems.append(f"core op (tile, tag, op) {key}: {self.core_requests[key]} requests, "
                                f"{self.core_replies[key]} replies")
        if self.failed_acks:
            problems.append(f"failure ACKs: {dict(self.failed_acks)}")
        return problems


# COUNTERS


@dataclass
class CounterState:
    tile: int
    addr: int
    notify: list
    word: int
    value: int = 0
    fires: int = 0
    seen: Counter = field(default_factory=Counter)
    wrong_word: int = 0


class CounterScoreboard:
    """Counters fire once per zero crossing: crossings predicted here against notifications on the network.

    Updates are applied in the order given (core stores by the test, ACKs as the network delivers them),
    so a test mixes signs on one counter only where the order is fixed.
    """

    def __init__(self, log):
        self.log = log
        self.counters = {}
        self.notify_targets = {}

    def declare(self, tile, addr, notify, word, value=0):
        counter = CounterState(tile, line_of(addr), list(notify), word, value & MASK64)
        self.counters[counter.addr] = counter
        for target in notify:
            if target:
                self.notify_targets[(tile, target)] = counter
        return counter

    def set(self, addr, value):
        self.counters[line_of(addr)].value = value & MASK64

    def add(self, addr, amount):
        counter = self.counters[line_of(addr)]
        old = counter.value
        counter.value = (old + amount) & MASK64
        if old != 0 and counter.value == 0:
            counter.fires += 1

    def delivered(self, packet):
        if packet.closed_by_reset or packet.injected:
            return
        header = packet.header
        if header.opcode == OP_ACK and not header.core and not header.failure:
            if line_of(header.target) in self.counters:
                self.add(header.target, header.nbytes)
        elif header.opcode == OP_WRITE and not header.core and not header.ack_addr and header.nbytes == 8:
            counter = self.notify_targets.get((header.source_tile, header.target))
            if counter is not None:
                counter.seen[header.target] += 1
                data, _ = packet.payload()
                if int.from_bytes(data, "little") != counter.word & MASK64:
                    counter.wrong_word += 1

    def problems(self):
        problems = []
        for counter in self.counters.values():
            for target in counter.notify:
                # notifications to the own tile loop back inside it and are not seen here
                if not target or tile_of(target) == counter.tile:
                    continue
                if counter.seen[target] != counter.fires:
                    problems.append(f"counter {counter.addr:#x}: {counter.fires} crossings predicted, "
                                    f"{counter.seen[target]} notifications to {target:#x}")
            if counter.wrong_word:
                problems.append(f"counter {counter.addr:#x}: {counter.wrong_word} notifications with a wrong word")
        return problems


# QUEUES


class QueueScoreboard:
    """Queues match items and reads in FIFO order: deliveries on the network against the matching order."""

    def __init__(self, log):
        self.log = log
        self.queues = {}
        self.expected = Counter()  # (response address, item)
        self.seen = Counter()
        self.watched = set()
        self.forgotten = set()

    def declare(self, addr, entries):
        self.queues[line_of(addr)] = {"items": [], "reads": [], "entries": entries}

    def enqueue(self, addr, item):
        """Returns the (response address, item) of a delivery that crosses the link, else None."""
        queue = self.queues[line_of(addr)]
        if queue["reads"]:
            return self._match(addr, queue["reads"].pop(0), item)
        queue["items"].append(item & MASK64)
        return None

    def dequeue(self, addr, response):
        queue = self.queues[line_of(addr)]
        if queue["items"]:
            return self._match(addr, response, queue["items"].pop(0))
        queue["reads"].append(response)
        return None

    def failure_delivery(self, addr, response, value):
        """The failure value delivered to a dequeue that found the body full of parked reads."""
        return self._match(addr, response, value)

    def watch(self, response):
        """Counts deliveries to a response address from now on, before the test knows what it will get."""
        self.watched.add(response & ~0x7)

    def _match(self, addr, response, item):
        # a delivery to the queue's own tile loops back inside it and is not seen here
        if tile_of(response) == tile_of(addr):
            return None
        key = (response & ~0x7, item & MASK64)
        self.expected[key] += 1
        self.forgotten.discard(key)
        self.watched.add(key[0])
        return key

    def forget(self, keys):
        """Deliveries of an operation cut by a reset of the queue's tile."""
        for key in keys:
            self.expected.pop(key, None)
            self.seen.pop(key, None)
            self.forgotten.add(key)

    def delivered(self, packet):
        if packet.closed_by_reset:
            return
        header = packet.header
        if header.opcode == OP_RDATA and not header.core and header.nbytes == 8 and header.target in self.watched:
            data, _ = packet.payload()
            key = (header.target, int.from_bytes(data, "little"))
            if key not in self.forgotten:
                self.seen[key] += 1

    def problems(self, remote_only=True):
        problems = []
        for key in set(self.expected) | set(self.seen):
            if self.expected[key] != self.seen[key]:
                problems.append(f"queue delivery (address, item) {key}: expected {self.expected[key]}, "
                                f"seen {self.seen[key]}")
        return problems


# LOCKED LINES


class LockedLineScoreboard:
    """Locked lines are never victims: their bytes survive cache traffic and reconfiguration of other ways."""

    def __init__(self, log):
        self.log = log
        self.kept = []  # (agent, address, bytes)
        self.failures = []

    def record(self, agent, addr, data):
        self.kept.append((agent, addr, bytes(data)))

    async def verify(self):
        for agent, addr, data in self.kept:
            got, resp = await agent.read(addr, len(data))
            if resp or bytes(got) != data:
                self.failures.append(f"tile {agent.tile} locked line {addr:#x} changed (resp {resp})")

    def problems(self):
        return list(self.failures)
