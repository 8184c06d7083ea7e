import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, gather

from dv.model.link_tile import QueueOrder, QueueTileModel, queue_fields, queue_meta
from dv.model import registers as reg
from dv.model.params import ERR_REPLY_DROPPED, ERR_STALE_REPLY, ERR_TIMEOUT, REQ_CORE, ST_COMMAND, ST_QUEUE
from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, OP_WRITE, Header, make_packet, tile_of, window

from .env import ALIAS, SETS, SPM_TILES, WAY_BYTES, WAY_LOG2, FourTileTest, WatchdogExpired
from .software import (
    COUNTER_STICKY,
    DOMAIN,
    MASK64,
    OKAY,
    SLVERR,
    agent_tag_bits,
    command,
    counter,
    counter_value,
    error_count,
    error_log,
    event_line,
    fill,
    line_state,
    make_state,
    publish_incarnations,
    read_back,
    reset_tile,
    set_incarnation,
    set_table,
    source_word,
    tile_regions,
)
from .tb_mixed import INCARNATIONS, mixed_setup
from .tb_network_paths import random_bytes, settle, system_setup

QUEUE_INDEX = 2
QUEUE_WAY = 3
QUEUE_OFFSET = 2 * WAY_BYTES  # a region of its own, so a 4 KiB body fits behind the descriptor
RESPONSES = 0x0000  # response slots of a data region, 512 of them
STAGING = 0x1000  # sources of 8-byte queue transfers
STAGING_SLOTS = 0x1E0
FAILURE_VALUE = 0xFA11_0000_0000_0000


def queue_address(tile):
    return window(tile) + QUEUE_OFFSET


def response_slot(tile, index):
    return window(tile) + RESPONSES + 8 * (index % 512)


class QueueReference(QueueTileModel):
    """The model's queue rules on one descriptor line, with its deliveries kept in order."""

    def __init__(self, tile, code, failure=0):
        super().__init__(tile_id=tile, sets=SETS, spm=tile in SPM_TILES)
        self.addr = queue_address(tile)
        self.deliveries = []
        line = self.line(self.addr, QUEUE_WAY)
        line.state = ST_QUEUE
        line.meta = queue_meta(0, 0, code)
        line.data[16:24] = (failure & MASK64).to_bytes(8, "little")

    def deliver(self, response, value, domain, incarnation, failure_flag=False):
        self.deliveries.append((response & ~0x7, value & MASK64, domain, incarnation, int(failure_flag)))

    def enqueue(self, item):
        return self.enqueue_item(self.addr, QUEUE_WAY, item)

    def dequeue(self, response):
        # every tile table holds every incarnation, so each rule for the stamp gives this one
        self.dequeue_read(self.addr, QUEUE_WAY, response, DOMAIN, INCARNATIONS[tile_of(response)])

    def state(self):
        return queue_fields(self.line(self.addr, QUEUE_WAY).meta)


class QueueAgents:
    """Enqueues and dequeues on one queue from the local core, from remote cores and by 8-byte transfers."""

    def __init__(self, env, tile):
        self.env = env
        self.tile = tile
        self.queue = queue_address(tile)
        self.staging = {other: 0 for other in range(len(env.tiles))}
        self.acked = {}
        self.failed = {}
        self.command_lines = {}
        self.ack_lines = {}
        self.seen = []  # queue deliveries on the network, in delivery order
        self.seen_from = 0
        self.failure_acks = {}
        env.network.on_delivered.append(self.delivered)

    def delivered(self, packet):
        header = packet.header
        if packet.dropped:
            return
        if header.opcode == OP_RDATA and not header.core and header.source_tile == self.tile and header.nbytes == 8:
            data, _ = packet.payload()
            self.seen.append((header.target, int.from_bytes(data, "little"), header.domain, header.incarnation,
                              header.failure, header.error, header.ack_addr))
        elif header.opcode == OP_ACK and header.failure and not header.core:
            self.failure_acks[header.target] = self.failure_acks.get(header.target, 0) + 1

    async def setup(self, code, failure=FAILURE_VALUE):
        agent = self.env.tiles[self.tile]
        await agent.scratchpad(QUEUE_INDEX, QUEUE_OFFSET, WAY_LOG2, QUEUE_WAY, DOMAIN)
        await make_state(agent, self.queue, ST_QUEUE | code << 3)
        assert await agent.store_word(self.queue + 16, failure) == OKAY
        for other in range(len(self.env.tiles)):
            if other == self.tile:
                continue
            # a command line per queue word, so a tile can enqueue and dequeue at once
            lines = [event_line(other, 0), event_line(other, 2)]
            ack = event_line(other, 1)
            for line in lines:
                await make_state(self.env.tiles[other], line, ST_COMMAND)
            await counter(self.env.tiles[other], ack, 0)
            self.command_lines[other] = lines
            self.ack_lines[other] = ack
            self.acked[other] = 0
            self.failed[other] = 0

    async def again(self, code):
        """The descriptor set up again with another size code: empty, its failure value kept."""
        await make_state(self.env.tiles[self.tile], self.queue, ST_QUEUE | code << 3)
        self.seen_from = len(self.seen)

    # CORE OPS

    async def core(self, word, value, ident=0):
        return await self.env.tiles[self.tile].store_word(self.queue + 8 * word, value, ident=ident)

    async def remote_core(self, tile, word, value):
        return await self.env.tiles[tile].store_word(self.queue + 8 * word, value)

    # TRANSFER OPS

    async def transfer(self, tile, word, value):
        """An 8-byte push of value from tile into the queue word, acknowledged to the tile's counter for an
        enqueue and without an ack address for a dequeue."""
        agent = self.env.tiles[tile]
        source = window(tile) + STAGING + 8 * (self.staging[tile] % STAGING_SLOTS)
        self.staging[tile] += 1
        await fill(agent, source, (value & MASK64).to_bytes(8, "little"))
        ack = self.ack_lines[tile] if word == 0 else 0
        answers = await command(agent, self.command_lines[tile][word], 8, source, self.queue + 8 * word, ack)
        assert answers == [OKAY] * 4, f"tile {tile} queue transfer arguments answered {answers}"

    async def transfer_enqueue(self, tile, item, limit=20000):
        """Returns True when a full queue answered with a failure ACK, which adds nothing to the counter."""
        await self.transfer(tile, 0, item)
        agent = self.env.tiles[tile]
        for _ in range(limit // 16):
            if await counter_value(agent, self.ack_lines[tile]) == self.acked[tile] + 8:
                self.acked[tile] += 8
                return False
            if self.failure_acks.get(self.ack_lines[tile], 0) > self.failed[tile]:
                self.failed[tile] += 1
                return True
            await ClockCycles(self.env.dut.clk_i, 16)
        raise WatchdogExpired(f"tile {tile} enqueue of {item:#x} by transfer not acknowledged")

    async def transfer_dequeue(self, tile, response):
        await self.transfer(tile, 1, response)

    # WHAT CAN BE SEEN

    async def meta(self):
        word, resp = await self.env.tiles[self.tile].load_word(self.queue | ALIAS)
        assert resp == OKAY
        return queue_fields(word & ((1 << agent_tag_bits()) - 1))

    async def until_state(self, expected, limit=20000):
        """Polls the descriptor until head and count are the model's."""
        state = None
        for _ in range(limit // 8):
            state = await self.meta()
            if state == expected:
                return
            await ClockCycles(self.env.dut.clk_i, 8)
        raise WatchdogExpired(f"queue {self.queue:#x} at {state}, the model has {expected}")

    def deliveries(self):
        """Queue deliveries on the network since the last set-up: (response, item, domain, incarnation,
        failure, error, ack address)."""
        return self.seen[self.seen_from :]

    async def wait_delivery(self, response, limit=20000):
        checked = self.seen_from
        for _ in range(limit):
            if any(seen[0] == response for seen in self.seen[checked:]):
                return
            await RisingEdge(self.env.dut.clk_i)
        raise WatchdogExpired(f"no queue delivery reached {response:#x} in {limit} cycles")

    async def slots(self, tile, slots):
        """Words at response slots, read by the tile's own core."""
        values = {}
        for slot in slots:
            value, resp = await self.env.tiles[tile].load_word(slot)
            assert resp == OKAY, f"tile {tile} load of {slot:#x} answered {resp}"
            values[slot] = value
        return values

    async def check(self, reference):
        """Deliveries on the network and at the queue tile's own slots against the model's."""
        problems = []
        wanted = [item for item in reference.deliveries if tile_of(item[0]) != self.tile]
        seen = [entry[:5] for entry in self.deliveries()]
        if sorted(seen) != sorted(wanted):
            missing = [item for item in wanted if item not in seen]
            extra = [item for item in seen if item not in wanted]
            problems.append(f"deliveries to other tiles: {len(missing)} missing, first {shown(missing[:3])}; "
                            f"{len(extra)} unexpected, first {shown(extra[:3])}")
        flagged = [entry for entry in self.deliveries() if entry[5] or entry[6]]
        if flagged:
            problems.append(f"deliveries with the error flag or an ack address: {shown(flagged[:3])}")
        # a slot used twice holds the later delivery
        local = {item[0]: item[1] for item in reference.deliveries if tile_of(item[0]) == self.tile}
        values = await self.slots(self.tile, local)
        for slot, value in local.items():
            if values[slot] != value:
                problems.append(f"own slot {slot:#x} holds {values[slot]:#x}, the model has {value:#x}")
        return problems


    async def landed(self, reference):
        """Every delivery of the model read back at its response slot by that tile's core."""
        problems = []
        for response, value, _, _, _ in reference.deliveries:
            got = await self.slots(tile_of(response), [response])
            if got[response] != value:
                problems.append(f"slot {response:#x} holds {got[response]:#x}, the model has {value:#x}")
        return problems


def shown(items):
    return [tuple(hex(value) if isinstance(value, int) else value for value in item) for item in items]


class KnownOrder:
    """Queue ops one after another, each once the one before has taken effect, with the model in step."""

    def __init__(self, agents, reference):
        self.agents = agents
        self.reference = reference
        self.pending = []

    async def flush(self):
        # the queue tile's core stores go back to back on one ID, and same-line order keeps them in order
        for task, word, value in self.pending:
            resp = await task
            assert resp == OKAY, f"queue tile core {'dequeue' if word else 'enqueue'} {value:#x} answered {resp}"
        self.pending = []

    async def local(self, word, value):
        self.pending.append((cocotb.start_soon(self.agents.core(word, value, ident=1)), word, value))
        self.apply(word, value)

    async def remote(self, tile, word, value, expect=OKAY):
        await self.flush()
        resp = await self.agents.remote_core(tile, word, value)
        assert resp == expect, f"tile {tile} remote {'dequeue' if word else 'enqueue'} {value:#x} answered {resp}"
        self.apply(word, value)

    async def by_transfer(self, tile, word, value):
        await self.flush()
        if word == 0:
            full = await self.agents.transfer_enqueue(tile, value)
            taken = self.apply(0, value)
            assert full == (not taken), f"tile {tile} enqueue of {value:#x} by transfer: full {full}, model {taken}"
            return
        before = self.reference.state()
        self.apply(1, value)
        await self.agents.transfer_dequeue(tile, value)
        if self.reference.state() != before:
            await self.agents.until_state(self.reference.state())
        else:
            # a queue full of parked reads changes nothing, so only the failure delivery shows the op
            assert tile_of(value) != self.agents.tile, "a failure delivery to the queue tile is not seen"
            await self.agents.wait_delivery(value)

    async def op(self, path, tile, word, value):
        if path == "local":
            await self.local(word, value)
        elif path == "remote":
            await self.remote(tile, word, value)
        else:
            await self.by_transfer(tile, word, value)

    def apply(self, word, value):
        if word == 0:
            return self.reference.enqueue(value)
        self.reference.dequeue(value)
        return True


async def quiet_logs(env):
    for agent in env.tiles:
        status, logged = await error_log(agent)
        assert status == 0, f"tile {agent.tile} logged {status:#x}: {logged}"


class QueueSystemTest(FourTileTest):
    jitter = 12  # the network reorders each class
    queue_tile = 2

    async def queue_setup(self, code):
        """Regions of every tile, the queue, and the model's copy of it with its ops kept in order."""
        await mixed_setup(self.env)
        agents = QueueAgents(self.env, self.queue_tile)
        await agents.setup(code)
        reference = QueueReference(self.queue_tile, code, FAILURE_VALUE)
        return agents, reference, KnownOrder(agents, reference)


# FIFO ORDER WITH AGENTS IN A FREE ORDER


class QueueOrderAcrossTiles(QueueSystemTest):
    """Local and remote producers and consumers on one queue at once; the matches fit FIFO order on both
    sides under some order of the agents, and every item and read is matched once."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 7 + self.queue_tile)
        await mixed_setup(env)
        agents = QueueAgents(env, self.queue_tile)
        await agents.setup(3)
        order = QueueOrder()
        others = [tile for tile in range(4) if tile != self.queue_tile]
        local_slots = [response_slot(self.queue_tile, index) for index in range(10)]

        async def local_core():
            ops = [(0, 0xC0_0000 + index) for index in range(12)] + [(1, slot) for slot in local_slots]
            rng.shuffle(ops)
            for word, value in ops:
                (order.dequeue if word else order.enqueue)("core", value)
                assert await agents.core(word, value) == OKAY
                await ClockCycles(env.dut.clk_i, rng.randrange(0, 20))

        async def remote_producer(tile):
            for index in range(10):
                item = 0x10_0000 * (tile + 1) + index
                order.enqueue(f"core {tile}", item)
                assert await agents.remote_core(tile, 0, item) == OKAY
                await ClockCycles(env.dut.clk_i, rng.randrange(0, 20))

        async def transfer_producer(tile):
            for index in range(8):
                item = 0x20_0000 * (tile + 1) + index
                order.enqueue(f"transfer {tile}", item)
                assert not await agents.transfer_enqueue(tile, item), "a 64-entry queue refused an enqueue"

        async def transfer_consumer(tile):
            # the next read is sent once the last one was answered, so the tile's reads keep their order
            for index in range(10):
                response = response_slot(tile, 64 + index)
                order.dequeue(f"transfer {tile}", response)
                await agents.transfer_dequeue(tile, response)
                await agents.wait_delivery(response)

        await gather(
            local_core(),
            *[remote_producer(tile) for tile in others[:2]],
            transfer_producer(others[2]),
            *[transfer_consumer(tile) for tile in others],
        )
        await settle(env)
        for slot, value in (await agents.slots(self.queue_tile, local_slots)).items():
            if value:
                order.delivered(slot, value)
        problems = []
        for target, value, domain, incarnation, failure, error, ack in agents.deliveries():
            order.delivered(target, value)
            expected = (DOMAIN, INCARNATIONS[tile_of(target)], 0, 0, 0)
            if (domain, incarnation, failure, error, ack) != expected:
                problems.append(f"delivery to {target:#x}: (domain, incarnation, failure, error, ack) "
                                f"{(domain, incarnation, failure, error, ack)}, expected {expected}")
        problems += order.check()
        items, reads = order.unmatched()
        if items or reads:
            problems.append(f"{len(items)} items and {len(reads)} reads never matched")
        assert not problems, "\n".join(problems[:8])
        env.log.info("queue order: %d matches fit FIFO order", len(order.matches))
        assert await agents.meta() == (len(order.matches) % 64, 0, 3)
        await quiet_logs(env)


@pyuvm.test()
class QueueOrderOnSpmTile(QueueOrderAcrossTiles):
    queue_tile = 2


@pyuvm.test()
class QueueOrderOnCacheTile(QueueOrderAcrossTiles):
    queue_tile = 1


# FULL QUEUES


@pyuvm.test()
class QueueFullAcrossTiles(QueueSystemTest):
    """An 8-entry queue on an spm tile filled from its core, remote cores and transfers; one more enqueue
    refused on each path; drained to all four tiles; eight reads parked, one more from the core and one by
    transfer answered with the failure value; then matched in order; nothing logged."""

    queue_tile = 3

    async def body(self):
        env = self.env
        agents, reference, run = await self.queue_setup(0)
        slots = iter(range(512))

        # fill
        fill_paths = [("local", 3), ("remote", 0), ("transfer", 2), ("local", 3), ("remote", 1), ("transfer", 1),
                      ("local", 3), ("remote", 2)]
        for index, (path, tile) in enumerate(fill_paths):
            await run.op(path, tile, 0, 0xF0_0000 + index)
        await run.flush()
        assert await agents.meta() == reference.state() == (0, 8, 0)

        # one more on each path
        assert await agents.core(0, 0xBAD0) == SLVERR, "an enqueue to a full queue from its own core"
        assert not reference.enqueue(0xBAD0)
        await run.remote(0, 0, 0xBAD1, expect=SLVERR)
        await run.by_transfer(2, 0, 0xBAD2)
        assert await agents.meta() == (0, 8, 0)
        _, meta = await line_state(env.tiles[2], agents.ack_lines[2])
        assert meta & COUNTER_STICKY, "a full queue's failure ACK left the counter's sticky error clear"

        # drain to the queue's tile and to the dequeuing tiles
        for path, tile, response_tile in [("local", 3, 3), ("transfer", 0, 0), ("transfer", 1, 1),
                                          ("local", 3, 3), ("transfer", 2, 2), ("transfer", 0, 0),
                                          ("local", 3, 3), ("transfer", 1, 1)]:
            await run.op(path, tile, 1, response_slot(response_tile, next(slots)))
        await run.flush()

        # park eight reads, then one more from the core and one by transfer
        for path, tile, response_tile in [("transfer", 0, 0), ("local", 3, 3), ("transfer", 1, 1),
                                          ("transfer", 2, 2), ("local", 3, 3), ("transfer", 0, 0),
                                          ("local", 3, 3), ("transfer", 2, 2)]:
            await run.op(path, tile, 1, response_slot(response_tile, next(slots)))
        await run.flush()
        assert await agents.meta() == reference.state() == (0, -8, 0)
        await run.op("local", 3, 1, response_slot(3, next(slots)))
        await run.op("transfer", 1, 1, response_slot(1, next(slots)))
        await run.flush()

        # eight items meet the parked reads in order
        fill_paths = [("remote", 1), ("local", 3), ("transfer", 0), ("remote", 2), ("transfer", 2), ("local", 3),
                      ("remote", 0), ("local", 3)]
        for index, (path, tile) in enumerate(fill_paths):
            await run.op(path, tile, 0, 0xF1_0000 + index)
        await run.flush()
        await settle(env)
        assert await agents.meta() == reference.state()
        problems = await agents.check(reference)
        assert not problems, "\n".join(problems[:8])
        await quiet_logs(env)
        # the refused transfer's WRITE was answered by the failure ACK checked above
        line = agents.ack_lines[2]
        assert env.acks.failed_acks.pop(line) == 1
        env.acks.written[line] -= 8


# WRAPPING BODIES


class QueueWrapAcrossTiles(QueueSystemTest):
    """At each size code, reads park before any write while the body wraps, from the queue tile's core and by
    transfers from the other tiles, with items from its core and from remote cores; deliveries to own slots
    and to the other tiles against the model."""

    queue_tile = 2
    watchdog_cycles = 600000
    codes = range(7)

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 13 + 1)
        await mixed_setup(env)
        agents = QueueAgents(env, self.queue_tile)
        await agents.setup(self.codes[0])
        others = [tile for tile in range(4) if tile != self.queue_tile]
        item = 0
        for code in self.codes:
            entries = 8 << code
            if code != self.codes[0]:
                await agents.again(code)
            reference = QueueReference(self.queue_tile, code, FAILURE_VALUE)
            run = KnownOrder(agents, reference)
            slot = 0
            # two rounds of parked reads then items pass the end of the body; a third has the items first
            for _ in range(2):
                count = entries * 3 // 4 + 1
                for _ in range(count):
                    if rng.random() < 0.9:
                        await run.local(1, response_slot(self.queue_tile, slot))
                    else:
                        tile = rng.choice(others)
                        await run.by_transfer(tile, 1, response_slot(tile, slot))
                    slot += 1
                await run.flush()
                for _ in range(count):
                    item += 1
                    if rng.random() < 0.9:
                        await run.local(0, item | code << 40)
                    else:
                        await run.remote(rng.choice(others), 0, item | code << 40)
                await run.flush()
            for _ in range(entries // 2):
                item += 1
                await run.local(0, item | code << 40)
            for _ in range(entries // 2):
                await run.local(1, response_slot(self.queue_tile, slot))
                slot += 1
            await run.flush()
            await settle(env, cycles=50)
            assert await agents.meta() == reference.state(), f"size code {code}"
            problems = await agents.check(reference)
            assert not problems, f"size code {code}:\n" + "\n".join(problems[:8])
            env.log.info("size code %d: %d deliveries, head and count %s", code, len(reference.deliveries),
                         reference.state())
        await quiet_logs(env)


@pyuvm.test()
class QueueWrapSmallAcrossTiles(QueueWrapAcrossTiles):
    codes = range(4)


@pyuvm.test()
class QueueWrapLargeAcrossTiles(QueueWrapAcrossTiles):
    codes = range(4, 7)


# DEQUEUES ANSWERED ON ANOTHER TILE


@pyuvm.test()
class QueueTransferDequeueToThirdTile(QueueSystemTest):
    """A dequeue carried by a transfer from tile 1, answering to tile 0 and to tile 3, both parked and met
    at once; the deliveries carry the response tiles' incarnations and land there."""

    queue_tile = 2

    async def body(self):
        env = self.env
        agents, reference, run = await self.queue_setup(1)
        await run.op("transfer", 1, 1, response_slot(0, 20))
        await run.op("local", 2, 0, 0xD0_0001)
        await run.op("local", 2, 0, 0xD0_0002)
        await run.flush()
        await run.op("transfer", 1, 1, response_slot(3, 21))
        await settle(env)
        problems = await agents.check(reference) + await agents.landed(reference)
        assert not problems, "\n".join(problems[:8])
        await quiet_logs(env)


@pyuvm.test()
class QueueDequeuesAnsweringElsewhere(QueueSystemTest):
    """Local core dequeues whose response address lies on another tile, and remote core dequeues answering to
    their own tile and to a third one, parked and met by items, against the model's stamps and order."""

    queue_tile = 2

    async def body(self):
        env = self.env
        agents, reference, run = await self.queue_setup(1)

        # reads park first: a local one to tile 0, remote ones to their own tile and to a third tile
        reads = [("local", 2, response_slot(0, 1)), ("remote", 1, response_slot(1, 2)),
                 ("remote", 3, response_slot(0, 3)), ("local", 2, response_slot(3, 4)),
                 ("remote", 0, response_slot(0, 5))]
        for path, tile, response in reads:
            await run.op(path, tile, 1, response)
            await run.flush()
        assert await agents.meta() == reference.state() == (0, -len(reads), 1)
        for index in range(len(reads)):
            await run.op("local" if index % 2 else "remote", 0 if index % 2 == 0 else 2, 0, 0xE0_0000 + index)
        await run.flush()

        # items first, then a remote and a local read answered at once
        await run.op("remote", 3, 0, 0xE1_0000)
        await run.op("local", 2, 0, 0xE1_0001)
        await run.flush()
        await run.op("remote", 1, 1, response_slot(3, 6))
        await run.op("local", 2, 1, response_slot(1, 7))
        await run.flush()

        # a remote core dequeue answering outside the tile windows changes nothing
        resp = await agents.remote_core(0, 1, 0x0000_1000)
        assert resp == SLVERR, f"a remote dequeue answering to DRAM space answered {resp}"
        await settle(env)
        assert await agents.meta() == reference.state()
        problems = await agents.check(reference) + await agents.landed(reference)
        assert not problems, "\n".join(problems[:8])


@pyuvm.test()
class QueueStampAtDequeue(QueueSystemTest):
    """Local core dequeues answering to tile 0 while tile 2's reply output gets no credit, so their records
    wait behind a stuck delivery. Tile 0 is then reset with a new incarnation and tile 2's table entry for it
    refreshed. Every dequeue issued before the refresh keeps the old stamp, so each of its deliveries that
    reaches tile 0 is dropped there as stale; a dequeue issued after the refresh lands."""

    queue_tile = 2

    async def body(self):
        env = self.env
        agents, reference, run = await self.queue_setup(2)
        clock = env.dut.clk_i
        receiver = env.tiles[0]
        items = [0xA5_0000 + index for index in range(24)]
        for item in items:
            await run.op("local", 2, 0, item)
        await run.flush()

        # Dequeues one at a time until one is held, so the engine and the bank's follow-on FIFO are full
        env.network.links[self.queue_tile].blocked = True
        stale = []
        held = None
        for index in range(len(items) - 1):
            response = response_slot(0, 100 + index)
            task = cocotb.start_soon(agents.core(1, response, ident=1))
            reference.dequeue(response)
            stale.append(response)
            for _ in range(300):
                if task.done():
                    break
                await RisingEdge(clock)
            if not task.done():
                held = task
                break
            assert task.result() == OKAY
        assert held is not None, "the reply output never held a dequeue"

        # Tile 0 comes back at a new incarnation, and tile 2 learns it before its deliveries leave
        await reset_tile(env, 0)
        await tile_regions(receiver)
        fresh = (INCARNATIONS[0] + 0x40) & 0xFF
        await set_incarnation(receiver, fresh)
        marker = 0x5EED_0000_0000_0000
        for response in stale + [response_slot(0, 200)]:
            assert await receiver.store_word(response, marker) == OKAY
        await set_table(env.tiles[self.queue_tile], 0, fresh)
        late = cocotb.start_soon(agents.core(1, response_slot(0, 200), ident=1))
        await ClockCycles(clock, 50)
        env.network.links[self.queue_tile].blocked = False
        assert await held == OKAY
        assert await late == OKAY
        await settle(env)

        # The model's deliveries in order. Those the network had taken before tile 0's reset were dropped with
        # it; the held ones reach tile 0 with the old stamp and land nowhere, and the last one lands.
        reference.dequeue(response_slot(0, 200))
        wanted = reference.deliveries[-len(stale) - 1 :]
        assert [entry[0] for entry in wanted] == stale + [response_slot(0, 200)]
        seen = {entry[0]: entry[3] for entry in agents.deliveries()}
        arrived = [response for response in stale if response in seen]
        assert len(arrived) >= 2, f"only {len(arrived)} held deliveries reached tile 0 after its reset"
        for response in arrived:
            assert seen[response] == INCARNATIONS[0], f"delivery to {response:#x} stamped {seen[response]:#x}"
        assert seen.get(response_slot(0, 200)) == fresh
        values = await agents.slots(0, stale + [response_slot(0, 200)])
        landed = [response for response in stale if values[response] != marker]
        assert not landed, f"deliveries stamped before the refresh landed at {[hex(slot) for slot in landed]}"
        assert values[response_slot(0, 200)] == wanted[-1][1]
        assert await error_count(receiver, ERR_STALE_REPLY) == len(arrived)


# REPLIES AIMED AT EVENT WORDS


@pyuvm.test()
class QueueRepliesMisdirected(QueueSystemTest):
    """A queue delivery aimed at another tile's queue word and a pull's RDATA aimed at a command word are
    dropped, logged and credit nothing; a delivery to a tile that took a new incarnation while its read was
    parked lands nowhere."""

    queue_tile = 2

    async def body(self):
        env = self.env
        agents, reference, run = await self.queue_setup(2)

        # a second queue on tile 0, whose enqueue word a delivery from tile 2 must not reach
        other_queue = event_line(0, 8)
        await make_state(env.tiles[0], other_queue, ST_QUEUE)
        await run.op("transfer", 0, 1, other_queue)
        await run.op("local", 2, 0, 0xAB_0001)
        await run.flush()

        # tile 1 takes a new incarnation while its read is parked, so the delivery is stale when it comes
        stale_slot = response_slot(1, 9)
        await run.op("transfer", 1, 1, stale_slot)
        await set_incarnation(env.tiles[1], 0x21)
        await run.op("local", 2, 0, 0xAB_0002)
        await run.flush()

        # a pull by tile 3 from tile 0 into one of its own command words, its ack on a counter there
        command_line, pull_line, ack_line = event_line(3, 8), event_line(3, 9), event_line(3, 10)
        await make_state(env.tiles[3], command_line, ST_COMMAND)
        await make_state(env.tiles[3], pull_line, ST_COMMAND)
        await counter(env.tiles[3], ack_line, -8)
        answers = await command(env.tiles[3], pull_line, 8, window(0) + 0x100, command_line + 8, ack_line)
        assert answers == [OKAY] * 4
        await settle(env)

        state, meta = await line_state(env.tiles[0], other_queue)
        assert (state, queue_fields(meta)) == (ST_QUEUE, (0, 0, 0)), f"tile 0 queue {state} {queue_fields(meta)}"
        assert await agents.slots(1, [stale_slot]) == {stale_slot: 0}, "a stale delivery landed"
        assert await counter_value(env.tiles[3], ack_line) == -8, "a dropped RDATA credited its counter"
        _, meta = await line_state(env.tiles[3], ack_line)
        assert meta & COUNTER_STICKY, "an RDATA that credited nothing left its counter's sticky error clear"
        state, _ = await line_state(env.tiles[3], command_line)
        assert state == ST_COMMAND
        row, _ = await env.tiles[3].read(command_line, 32)
        assert bytes(row) == bytes(32), f"the command line's arguments changed: {bytes(row).hex()}"
        status, logged = await error_log(env.tiles[0])
        assert status == 1 << ERR_REPLY_DROPPED and logged[ERR_REPLY_DROPPED].count == 1, f"tile 0 log {logged}"
        status, logged = await error_log(env.tiles[1])
        assert status == 1 << ERR_STALE_REPLY and logged[ERR_STALE_REPLY].count == 1, f"tile 1 log {logged}"
        assert logged[ERR_STALE_REPLY].addr == stale_slot, f"tile 1 logged {logged[ERR_STALE_REPLY].addr:#x}"
        status, logged = await error_log(env.tiles[3])
        assert status == 1 << ERR_REPLY_DROPPED and logged[ERR_REPLY_DROPPED].count == 1, f"tile 3 log {logged}"
        assert await agents.meta() == reference.state()


# REMOTE CORE DEQUEUE LOST TO A RESET OF THE QUEUE'S TILE


@pyuvm.test()
class QueueDequeueLostToReset(QueueSystemTest):
    """The message model's counterexample: tile 2's core dequeues from tile 1's queue, and tile 1 is reset while
    the dequeue waits in its request input behind a READ that cannot get its reply out. The reset discards
    the dequeue, so no ACK comes, and the core's store completes with SLVERR through REMOTE_TIMEOUT, which is
    logged. Tile 1 then comes back at a new incarnation, and the same dequeue parks and is answered."""

    queue_tile = 1
    jitter = 0
    timeout = 2000

    def inputs_held(self):
        """Request-class flits the network has delivered to the queue tile that it has not taken yet."""
        return 8 - self.env.network.links[self.queue_tile].dest_credits[0]

    async def body(self):
        env = self.env
        clock = env.dut.clk_i
        rng = random.Random(env.seed + 95)
        queue_tile, requester, reader = self.queue_tile, 2, 3
        await system_setup(env)
        await publish_incarnations(env, INCARNATIONS)
        await env.tiles[requester].write_reg(reg.REMOTE_TIMEOUT, self.timeout)
        agents = QueueAgents(env, queue_tile)
        await agents.setup(1)
        queue = agents.queue

        # The queue tile's replies cannot leave, so READs of 256 bytes fill its reply space until one waits at
        # the head of its request input
        link = env.network.links[queue_tile]
        link.blocked = True
        waiting = False
        for index in range(32):
            header = Header(dest_tile=queue_tile, source_tile=reader, opcode=OP_READ, length=255, domain=DOMAIN,
                            target=window(queue_tile) + 0x100 * (index % 16),
                            return_addr=window(reader) + 0x1000 + 0x100 * (index % 16),
                            incarnation=INCARNATIONS[reader])
            packet = env.network.inject(make_packet(header))
            for _ in range(200):
                if packet.delivered:
                    break
                await RisingEdge(clock)
            assert packet.delivered, "an injected READ never reached the queue tile"
            await ClockCycles(clock, 100)
            if self.inputs_held():
                waiting = True
                break
        assert waiting, "the queue tile took every READ though its replies could not leave"

        # The remote core dequeue reaches the input and waits there
        first = response_slot(requester, 1)
        start = env.cycle
        dequeue = cocotb.start_soon(agents.remote_core(requester, 1, first))

        def sent():
            return [packet for packet in env.network.packets if packet.source == requester and packet.dest == queue_tile
                    and packet.header.opcode == OP_WRITE and packet.header.core]

        for _ in range(500):
            if sent() and sent()[0].delivered:
                break
            await RisingEdge(clock)
        assert sent() and sent()[0].delivered, "the dequeue did not reach the queue tile"
        await ClockCycles(clock, 200)
        held = self.inputs_held()
        assert not dequeue.done() and held >= 3, (
            f"the dequeue did not wait in the input: {held} request flits held, store done {dequeue.done()}")

        # Reset of the queue tile; the network takes its output again once the reset has begun
        agent = env.tiles[queue_tile]
        agent.pin("rst_ni").value = 0
        await ClockCycles(clock, 5)
        link.blocked = False
        agent.pin("rst_ni").value = 1
        agent.reference.reset()
        await env.wait_open([queue_tile])

        resp = await dequeue
        waited = env.cycle - start
        env.log.info("dequeue held behind READ %d, answered %d after %d cycles", index + 1, resp, waited)
        assert resp == SLVERR, f"the lost dequeue answered {resp}, not SLVERR"
        assert self.timeout <= waited <= self.timeout + 300, (
            f"the lost dequeue completed after {waited} cycles, REMOTE_TIMEOUT {self.timeout}")
        status, logged = await error_log(env.tiles[requester])
        assert status == 1 << ERR_TIMEOUT, f"tile {requester} ERR_STATUS {status:#x}"
        entry = logged[ERR_TIMEOUT]
        assert entry.count == 1 and entry.addr == queue + 8, f"timeout logged {entry.count} times at {entry.addr:#x}"
        # the specification leaves the requester field of a timeout open
        assert entry.source & 0x7FF == source_word(REQ_CORE, requester, DOMAIN), f"timeout source {entry.source:#x}"
        # the lost dequeue's request has no reply on purpose
        env.acks.clear()

        # Software brings the queue tile back at a new incarnation and sets the queue up again
        incarnations = dict(INCARNATIONS)
        incarnations[queue_tile] = 0x31
        await tile_regions(agent)
        await publish_incarnations(env, incarnations, tiles=[queue_tile])
        await agents.setup(1)
        reference = QueueReference(queue_tile, 1, FAILURE_VALUE)
        run = KnownOrder(agents, reference)
        await run.op("remote", requester, 1, response_slot(requester, 2))
        await run.op("local", queue_tile, 0, 0xD0_0001)
        await run.op("remote", requester, 1, first)
        await run.op("remote", requester, 0, 0xD0_0002)
        await run.flush()
        await settle(env)
        assert await agents.meta() == reference.state()
        problems = await agents.check(reference) + await agents.landed(reference)
        assert not problems, "\n".join(problems[:8])

        # plain remote ops to the queue tile work again
        data = random_bytes(rng, 32)
        addr = window(queue_tile) + 0x40
        assert await env.tiles[requester].write(addr, data) == OKAY
        assert await read_back(env.tiles[requester], addr, 32) == data
        agent.reference.write(addr, data)
