import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.model.link_tile import queue_meta
from dv.model.params import ST_QUEUE
from dv.net.packet import OP_ACK, OP_RDATA, tile_of

from .env import WatchdogExpired
from .software import (
    COUNTER_STICKY,
    DOMAIN,
    MASK64,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_SCRATCHPAD,
    line_state,
    make_state,
)
from .tb_queue_system import QUEUE_WAY, QueueReference

# Size codes of the queues driven to their limits: mostly 8 entries, so a run reaches both limits quickly
FULL_CODES = (0, 0, 0, 1)
TURN_BACK = 0.2  # chance that a step of the walk goes away from its limit


class QueueAndMemoryTraffic:
    """Operation kinds of the random system run on queues at their limits and on the core's DRAM space."""

    # FULL AND EMPTY QUEUES

    async def op_queue_full(self, op, rng, others):
        """A queue on the origin walked one op at a time to full, then to full of parked reads (or the other
        way round), and back to empty, with ops beyond each limit and one enqueue and one dequeue issued at
        once at a limit. Each op comes from the own core, another tile's core or a command of another tile,
        and the queue model predicts every answer, delivery and descriptor state."""
        walk = QueueWalk(self, op, rng, others)
        if not await walk.prepare():
            return False
        self.env.network.on_delivered.append(walk.seen)
        try:
            await walk.run()
        finally:
            self.env.network.on_delivered.remove(walk.seen)
        return True

    async def enqueue_answer(self, agent, ack_line, what, limit=20000):
        """True when an enqueue packet's ACK took its counter to zero. False for a full queue's failure ACK,
        which adds nothing and sets the sticky error; the counter then leaves COUNTER, which clears the error
        for the next enqueue, and that ACK leaves the acknowledgment scoreboard with its WRITE's bytes."""
        for _ in range(limit // 32):
            _, meta = await line_state(agent, ack_line)
            value, resp = await agent.load_word(ack_line)
            if meta & COUNTER_STICKY:
                self.check(resp == OKAY and value == -8 & MASK64,
                           f"{what}: counter {ack_line:#x} reads {value:#x} after a failure ACK")
                acks = self.env.acks
                if acks.failed_acks.get(ack_line):
                    acks.failed_acks[ack_line] -= 1
                    if not acks.failed_acks[ack_line]:
                        del acks.failed_acks[ack_line]
                    acks.written[ack_line] -= 8
                else:
                    self.fail(f"{what}: sticky error of {ack_line:#x} set with no failure ACK on the network")
                await make_state(agent, ack_line, ST_SCRATCHPAD)
                return False
            if resp == OKAY and value == 0:
                return True
            await ClockCycles(self.env.dut.clk_i, 32)
        raise WatchdogExpired(f"{what}: counter {ack_line:#x} neither reached zero nor marked an error")

    # CORE ACCESS TO DRAM SPACE

    async def op_core_dram(self, op, rng, others):
        """Core loads and stores of random size and alignment in zones of the own DRAM area: non-cacheable
        beats on the memory port of a cache tile, remote ops to the memory tile from an spm tile. Alone, then
        read by a DRAM-source transfer, after a transfer into those zones, or beside a transfer into the
        other bytes of the same zone."""
        # the traffic module imports this one for its base class
        from . import traffic

        state = self.tiles[op.origin]
        if state.memory is None:
            return False
        case = rng.randrange(4)
        self.log("tile %d core DRAM access %s", op.origin,
                 ["alone", "read by a transfer", "after a transfer", "beside a transfer"][case])
        if case == 0:
            zones = self.take_area(op, op.origin, "dma", rng.randrange(1, 3))
            if zones is None:
                return False
            await self.dram_core_ops(op, rng, zones, rng.randrange(3, 9))
        elif case == 1:
            zones = self.take_area(op, op.origin, "dma", rng.randrange(1, 5))
            if zones is None:
                return False
            await self.dram_core_ops(op, rng, zones, rng.randrange(2, 7), stores=True)
            dest = rng.choice(others + [op.origin])
            # data read from the memory tile credits the ack counter where it lands
            ack = dest if state.spm else rng.choice([dest, op.origin])
            room = (traffic.dma_addr(op.origin, zones[0]), traffic.ZONE * len(zones))
            await self.transfer(op, rng, op.origin, dest, ack, others, dram="source", source_room=room)
        elif case == 2:
            if not await self.transfer(op, rng, op.origin, op.origin, op.origin, others, dram="dest"):
                return False
            zones = [zone for tile, area, zone in op.areas if area == "dma"]
            await self.dram_core_ops(op, rng, zones, rng.randrange(3, 9))
        else:
            zones = self.take_area(op, op.origin, "dma")
            if zones is None:
                return False
            base = traffic.dma_addr(op.origin, zones[0])
            split = rng.randrange(1, traffic.ZONE)
            if rng.random() < 0.5:
                room, place = (0, split), (base + split, traffic.ZONE - split)
            else:
                room, place = (split, traffic.ZONE), (base, split)
            halves = [self.dram_core_ops(op, random.Random(rng.random()), zones, rng.randrange(2, 7), room=room),
                      self.transfer(op, random.Random(rng.random()), op.origin, op.origin, op.origin, others,
                                    place=place, dram="dest")]
            op.subtasks = [cocotb.start_soon(half) for half in halves]
            for task in op.subtasks:
                await task
        return True

    async def dram_core_ops(self, op, rng, zones, count, room=None, stores=False):
        """Core loads and stores in consecutive zones of the origin's DRAM area (or the bytes room of the
        first), checked against what memory holds; stores only, to give a transfer new bytes to read."""
        from . import traffic

        state = self.tiles[op.origin]
        base = traffic.dma_addr(op.origin, zones[0])
        room = room or (0, traffic.ZONE * len(zones))
        if not stores:
            await self.core_ops(op, rng, op.origin, base, count, room[1] - room[0], "DRAM ", room=room,
                                model=state.dma)
            return
        for _ in range(count):
            offset, nbytes = traffic._span(rng, *room)
            data = bytes(rng.randrange(256) for _ in range(nbytes))
            resp = await self.agent(op.origin).write(base + offset, data, ident=rng.randrange(8))
            self.check(resp == OKAY, f"tile {op.origin} DRAM store {base + offset:#x}+{nbytes} answered {resp}")
            state.dma.write(base + offset, data)


class QueueWalk:
    """One queue_full operation: the queue, its paths and response slots, and the model kept in step."""

    def __init__(self, system, op, rng, others):
        self.system = system
        self.op = op
        self.rng = rng
        self.others = others
        self.origin = op.origin
        self.agent = system.agent(op.origin)
        self.streams = {}  # (sender, word) -> (source slot, command line, ack line)
        self.slots = {}  # home tile -> response slots
        self.pending = {}  # response slot -> value still to land there, or None while a read is parked
        self.observed = []  # deliveries and failure ACKs of the queue on the network
        self.refused_packets = 0

    @property
    def env(self):
        return self.system.env

    async def prepare(self):
        run, op, rng = self.system, self.op, self.rng
        self.senders = [tile for tile in self.others if rng.random() < 0.7 and run.involve(op, tile)]
        self.code = rng.choice(FULL_CODES) if self.senders else 0
        self.entries = 8 << self.code
        lines = run.take_lines(op, self.origin, 1 + self.entries // 8)
        if lines is None:
            return False
        for sender in self.senders:
            for word in (0, 1):
                resources = (run.take_slot(op, sender), run.take_line(op, sender),
                             run.take_line(op, sender) if word == 0 else 0)
                if None in resources:
                    return False
                self.streams[(sender, word)] = resources
        # one response slot more than the body can park, and one for a dequeue that finds it full of reads
        homes = [self.origin] + self.senders
        for index in range(self.entries + 2):
            home = homes[index % len(homes)]
            slot = run.take_slot(op, home)
            if slot is None:
                return False
            self.slots.setdefault(home, []).append(slot)
        self.responses = {slot for slots in self.slots.values() for slot in slots}
        self.paths = ["local"] + [(sender, way) for sender in self.senders for way in ("core", "packet")]
        self.descriptor = lines[0]
        self.what = f"full queue {self.descriptor:#x} of {self.entries} entries"

        # queue and commands as software sets them up
        for body in lines[1:]:
            await make_state(self.agent, body, ST_SCRATCHPAD)
        await make_state(self.agent, self.descriptor, ST_QUEUE | self.code << 3)
        self.failure = rng.randrange(1 << 64)
        assert await self.agent.store_word(self.descriptor + 16, self.failure) == OKAY
        for (sender, word), (_, command_line, ack_line) in self.streams.items():
            await make_state(run.agent(sender), command_line, ST_COMMAND)
            if ack_line:
                # a counter left with its sticky error would read as a refusal
                await make_state(run.agent(sender), ack_line, ST_SCRATCHPAD)
        self.env.queues.declare(self.descriptor, self.entries)
        self.reference = QueueReference(self.origin, self.code, self.failure)
        return True

    # NETWORK

    def seen(self, packet):
        if packet.closed_by_reset or packet.injected or not packet.flits[0].head:
            return
        header = packet.header
        if header.core or header.source_tile != self.origin:
            return
        if header.opcode == OP_RDATA and header.nbytes == 8 and header.target in self.responses:
            data, _ = packet.payload()
            self.observed.append(("delivery", header.target, int.from_bytes(data, "little"), header.domain,
                                  header.incarnation, header.failure, header.error, header.ack_addr))
        elif header.opcode == OP_ACK and header.failure:
            acks = {ack for (_, word), (_, _, ack) in self.streams.items() if word == 0}
            if header.target in acks:
                self.observed.append(("failure ACK", header.target, header.error))

    # WALK

    async def run(self):
        rng = self.rng
        entries = self.entries
        self.system.log("%s: senders %s", self.what, self.senders)
        plan = rng.choice([(entries, -entries, 0), (-entries, entries, 0)])
        for target in plan:
            while self.count() != target:
                step = 1 if target > self.count() else -1
                if rng.random() < TURN_BACK and abs(self.count() - step) <= entries:
                    step = -step
                await (self.enqueue() if step > 0 else self.dequeue())
            if target:
                for _ in range(rng.randrange(1, 3)):
                    await (self.enqueue() if target > 0 else self.dequeue())
                if rng.random() < 0.5:
                    await self.race(target)
        for slot, value in list(self.pending.items()):
            if value is None:
                self.system.fail(f"{self.what}: the model keeps a read to {slot:#x} parked at count 0")
            else:
                await self.landed(slot)
        await self.settled(strict=True)
        self.compare_network()

    def count(self):
        return self.reference.state()[1]

    def home(self, path):
        return self.origin if path == "local" else path[0]

    async def response(self, path):
        """A slot of the path's home with no read parked, once whatever was delivered there has landed."""
        slot = self.rng.choice([slot for slot in self.slots[self.home(path)] if slot not in self.pending
                                or self.pending[slot] is not None])
        if slot in self.pending:
            await self.landed(slot)
        return slot

    def dequeue_paths(self):
        return [path for path in self.paths
                if any(self.pending.get(slot, 0) is not None for slot in self.slots[self.home(path)])]

    async def new_failure_value(self):
        """Word 2 written again before a dequeue that may find the body full of reads, so each failure
        delivery carries a value of its own."""
        self.failure = self.rng.randrange(1 << 64)
        resp = await self.agent.store_word(self.descriptor + 16, self.failure)
        self.system.check(resp == OKAY, f"{self.what}: store of the failure value answered {resp}")
        self.reference.line(self.reference.addr, QUEUE_WAY).data[16:24] = self.failure.to_bytes(8, "little")

    # MODEL STEPS

    def model_enqueue(self, item, scoreboard=True):
        """The model's outcome, and the queue scoreboard's unless the caller tells it on its own."""
        before = len(self.reference.deliveries)
        taken = self.reference.enqueue(item)
        if taken and scoreboard:
            self.scoreboard_enqueue(item)
        self.note(before)
        return taken

    def model_dequeue(self, slot, home, scoreboard=True):
        before = len(self.reference.deliveries)
        count = self.count()
        self.reference.dequeue_read(self.reference.addr, QUEUE_WAY, slot, DOMAIN, self.system.tiles[home].incarnation)
        if scoreboard:
            self.scoreboard_dequeue(slot, count == -self.entries)
        if -self.entries < count <= 0:
            self.pending[slot] = None
        self.note(before)

    def scoreboard_enqueue(self, item):
        self.keep(self.env.queues.enqueue(self.descriptor, item))

    def scoreboard_dequeue(self, slot, failure):
        if failure:
            self.keep(self.env.queues.failure_delivery(self.descriptor, slot, self.failure))
        else:
            self.keep(self.env.queues.dequeue(self.descriptor, slot))

    def keep(self, key):
        if key:
            self.op.queue_keys.append(key)

    def note(self, before):
        for response, value, _, _, _ in self.reference.deliveries[before:]:
            self.pending[response] = value

    # OPS

    async def issue(self, path, word, value, may_be_full=False):
        """The store or packet of one op; OKAY or SLVERR (a packet enqueue's ACK or failure ACK)."""
        run = self.system
        address = self.descriptor + 8 * word
        if path == "local":
            return await self.agent.store_word(address, value, ident=self.rng.randrange(8))
        sender, way = path
        if way == "core":
            async with run.toward(self.origin):
                return await run.agent(sender).store_word(address, value, ident=self.rng.randrange(8))
        taken = await run.queue_packet(sender, self.streams[(sender, word)], address, value, self.what,
                                       may_be_full=may_be_full)
        if taken is False:
            self.refused_packets += 1
        return SLVERR if taken is False else OKAY

    async def enqueue(self, path=None):
        path = path or self.rng.choice(self.paths)
        item = self.rng.randrange(1, 1 << 64)
        count = self.count()
        taken = self.model_enqueue(item)
        resp = await self.issue(path, 0, item, may_be_full=True)
        self.system.check(resp == (OKAY if taken else SLVERR),
                        f"{self.what}: enqueue of {item:#x} by {path} at count {count} answered {resp}")
        await self.settled(strict=True)

    async def dequeue(self):
        path = self.rng.choice(self.dequeue_paths())
        slot = await self.response(path)
        count = self.count()
        if count == -self.entries:
            await self.new_failure_value()
        self.model_dequeue(slot, self.home(path))
        resp = await self.issue(path, 1, slot)
        self.system.check(resp == OKAY, f"{self.what}: dequeue to {slot:#x} by {path} at count {count} answered {resp}")
        if count == -self.entries:
            # nothing changes, so only the failure delivery shows that the op has passed
            await self.landed(slot)
        await self.settled(strict=path == "local" or path[1] == "core")

    async def race(self, limit):
        """An enqueue and a dequeue issued at once at a limit. Either order is allowed, and the one that
        comes second succeeds where it would have failed alone; the order is read from the enqueue's answer
        at N and from the count at -N."""
        run, rng = self.system, self.rng
        enqueue_path = rng.choice(self.paths)
        dequeue_path = rng.choice(self.dequeue_paths())
        slot = await self.response(dequeue_path)
        if limit < 0:
            await self.new_failure_value()
        item = rng.randrange(1, 1 << 64)
        # the queue scoreboard counts deliveries as they arrive, so it hears first of the match that both
        # orders make: at N the dequeue takes the head item, at -N the enqueue meets the head read
        if limit > 0:
            self.scoreboard_dequeue(slot, False)
        else:
            self.scoreboard_enqueue(item)
            self.env.queues.watch(slot)
        both = [self.issue(enqueue_path, 0, item, may_be_full=True), self.issue(dequeue_path, 1, slot)]
        self.op.subtasks = [cocotb.start_soon(task) for task in both]
        answers = [await task for task in self.op.subtasks]
        self.op.subtasks = []
        run.check(answers[1] == OKAY, f"{self.what}: dequeue by {dequeue_path} in a race answered {answers[1]}")
        if limit > 0:
            enqueue_first = answers[0] == SLVERR
        else:
            _, meta = await line_state(self.agent, self.descriptor)
            enqueue_first = (meta >> 9) & 0x7FF == -self.entries & 0x7FF
        run.log("%s: race at count %d of an enqueue by %s and a dequeue by %s, %s first", self.what, limit,
                enqueue_path, dequeue_path, "enqueue" if enqueue_first else "dequeue")
        if enqueue_first:
            taken = self.model_enqueue(item, scoreboard=False)
            self.model_dequeue(slot, self.home(dequeue_path), scoreboard=False)
        else:
            self.model_dequeue(slot, self.home(dequeue_path), scoreboard=False)
            taken = self.model_enqueue(item, scoreboard=False)
        if limit > 0 and taken:
            self.scoreboard_enqueue(item)
        elif limit < 0:
            self.scoreboard_dequeue(slot, not enqueue_first)
        run.check(answers[0] == (OKAY if taken else SLVERR),
                  f"{self.what}: enqueue by {enqueue_path} in a race at count {limit} answered {answers[0]}")
        await self.settled(strict=False)

    # CHECKS

    async def settled(self, strict, limit=4000):
        """The descriptor holds the model's head, count and size code; an op whose answer is not its effect
        (a dequeue packet) gets time to pass the bank."""
        head, count, code = self.reference.state()
        expected = queue_meta(head, count, code)
        for _ in range(1 if strict else limit // 16):
            state, meta = await line_state(self.agent, self.descriptor)
            if state == ST_QUEUE and meta == expected:
                return
            await ClockCycles(self.env.dut.clk_i, 16)
        self.system.fail(f"{self.what}: descriptor state {state} metadata {meta:#x}, the model has head {head} count "
                       f"{count}")

    async def landed(self, slot):
        value = self.pending.pop(slot)
        await self.system.delivered_to(tile_of(slot), slot, value, f"{self.what}: delivery")

    def compare_network(self):
        """Deliveries to other tiles, with the stamp and domain of their dequeue, the failure flag alone on a
        failure value, and one failure ACK with no error flag per refused enqueue packet."""
        wanted = sorted((response, value, domain, incarnation, failure, 0, 0)
                        for response, value, domain, incarnation, failure in self.reference.deliveries
                        if tile_of(response) != self.origin)
        seen = sorted(entry[1:] for entry in self.observed if entry[0] == "delivery")
        if seen != wanted:
            missing = [entry for entry in wanted if entry not in seen]
            extra = [entry for entry in seen if entry not in wanted]
            self.system.fail(f"{self.what}: deliveries on the network differ from the model: missing "
                           f"{[tuple(hex(field) for field in entry) for entry in missing[:3]]}, unexpected "
                           f"{[tuple(hex(field) for field in entry) for entry in extra[:3]]}")
        failures = [entry for entry in self.observed if entry[0] == "failure ACK"]
        self.system.check(len(failures) == self.refused_packets and not any(error for _, _, error in failures),
                        f"{self.what}: {self.refused_packets} enqueue packets refused, failure ACKs seen "
                        f"(ack line, error flag) {[(hex(line), error) for _, line, error in failures]}")
