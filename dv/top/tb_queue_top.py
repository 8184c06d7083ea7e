import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.link_tile import QueueOrder, queue_meta
from dv.model.params import (
    ERR_LOCAL_ACCESS,
    ERR_REMOTE_ACCESS,
    ERR_REPLY_DROPPED,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.tile import region_for
from dv.net.packet import OP_ACK, OP_RDATA, OP_WRITE, Header
from dv.net.packet import window as tile_window

from .env import SETS, TILE_ID, WatchdogExpired, window
from .link_env import LinkTest
from .tb_cache_top import ALIAS, DOMAIN, CoreTest

WAY_BYTES = SETS * 64
WAY_LOG2 = WAY_BYTES.bit_length() - 1
QUEUE_BASE = window() + 0x0000  # queue region, way 5
SLOT_BASE = window() + WAY_BYTES  # local response slots and event lines, way 6
EVENT_BASE = SLOT_BASE + WAY_BYTES // 2
INCARNATION = 0x11
PEER_STAMPS = {9: 0x29, 10: 0x2A, 11: 0x2B}  # this tile's table entries for the peers
PEER_OWN = {9: 0x39, 10: 0x3A, 11: 0x3B}  # what a peer stamps for replies to itself
STAMP_QUEUE_OPS = 400
STAMP_WRITES = 400
STAMP_ACKS = 800
STAMP_SKEW = 24  # enqueues sent ahead of answered dequeues, and the reverse


def word(value):
    return (value & (2**64 - 1)).to_bytes(8, "little")


class QueueTest(LinkTest, CoreTest):
    """Queue regions, stamps and queue ops from the core and from peer tiles."""

    async def open_queue_regions(self):
        env = self.env
        regions = [
            region_for(QUEUE_BASE, WAY_LOG2, 5, DOMAIN, 1, 1, 1, 1),
            region_for(SLOT_BASE, WAY_LOG2, 6, DOMAIN, 1, 1, 1, 1),
        ]
        for index, region in enumerate(regions, start=1):
            await env.make_scratchpad(index, region)
            env.require_locked(region)
        await env.regs.write(reg.INCARNATION, INCARNATION)
        for tile, stamp in PEER_STAMPS.items():
            await env.regs.write(reg.INC_TABLE_INDEX, tile)
            await env.regs.write(reg.INC_TABLE_DATA, stamp)

    async def make_queue(self, line, code, expect=OKAY):
        answer = await self.store_word(line | ALIAS, ST_QUEUE | code << 3)
        assert answer.resp == expect, f"QUEUE with size code {code} at {line:#x}: {answer.resp}"

    def network_op(self, peer, queue, kind, value, ack=0, incarnation=None, core=0):
        """Header of an enqueue (kind 0) or dequeue (kind 1) WRITE from a peer, or from its core (core flag,
        stamped for the core's ACK with the peer's own incarnation)."""
        if incarnation is None:
            incarnation = PEER_OWN[peer]
        header = Header(dest_tile=TILE_ID, source_tile=peer, opcode=OP_WRITE, length=7, domain=DOMAIN,
                        target=queue + 8 * kind, ack_addr=ack, incarnation=incarnation, core=core,
                        core_tag=(0x20 | kind) if core else 0)
        return header, word(value)

    async def run_ops(self, queue, ops, rng):
        """Queue ops in one known order: core stores back to back, a network op only once the ones before it
        took effect, and the next op only once it took effect (the descriptor shows it)."""
        env = self.env
        pending = []
        for op in ops:
            if op[0] == "core":
                _, kind, value = op
                pending.append(self.issue_write(queue + 8 * kind, word(value), ident=rng.randrange(8), size=3))
                continue
            for event in pending:
                await env.wait_for(event, "queue store")
            pending = []
            _, peer, kind, value, ack, incarnation, core = op
            env.send(*self.network_op(peer, queue, kind, value, ack, incarnation, core))
            await env.poll_until_model(queue | ALIAS, 8, size=3)
        for event in pending:
            await env.wait_for(event, "queue store")

    def reader(self, rng, slots, core_share=0.7):
        """A dequeue op with a fresh response address. The core's go to local slots or to a peer; a peer's go
        to a local slot or to itself, and a peer's core remote dequeue also to another peer."""
        if rng.random() < core_share:
            if slots and rng.random() < 0.8:
                return ("core", 1, slots.pop(0))
            return ("core", 1, tile_window(rng.choice((9, 10, 11))) + 0x2000 + 8 * rng.randrange(1 << 10))
        peer = rng.choice((10, 11))
        core = int(rng.random() < 0.4)
        if slots and rng.random() < 0.5:
            # the delivery loops back into this tile, so it carries this tile's incarnation
            return ("net", peer, 1, slots.pop(0), 0, PEER_OWN[peer] if core else INCARNATION, core)
        if core and rng.random() < 0.5:
            # a third tile: this tile stamps the delivery from its own table
            other = 21 - peer
            return ("net", peer, 1, tile_window(other) + 0x3000 + 8 * rng.randrange(1 << 9), 0, PEER_OWN[peer], 1)
        return ("net", peer, 1, tile_window(peer) + 0x1000 + 8 * rng.randrange(1 << 12), 0, PEER_OWN[peer], core)

    def writer(self, rng, item, core_share=0.8):
        if rng.random() < core_share:
            return ("core", 0, item)
        peer = rng.choice((9, 10))
        if rng.random() < 0.3:
            return ("net", peer, 0, item, 0, PEER_OWN[peer], 1)
        ack = rng.choice((0, tile_window(peer) + 0x40))
        return ("net", peer, 0, item, ack, PEER_OWN[peer], 0)


@pyuvm.test()
class QueueWrap(QueueTest):
    """TOP-QUEUE-WRAP: at every size code, reads arrive before any write while the body wraps; local and network
    readers and writers in one known order, deliveries to local slots and to peers against the model."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        rng = random.Random(env.seed * 31 + 7)
        item = 0x1000
        queue = QUEUE_BASE
        for code in range(7):
            entries = 8 << code
            # the line is set up again at each size code
            await self.make_queue(queue, code)
            # reads first, then as many items; the rounds add up past the body, so its entries wrap
            counts = [rng.randint(entries // 2 + 1, entries) for _ in range(3 if code < 5 else 2)]
            counts.append(rng.randint(1, entries))
            for round_index, count in enumerate(counts):
                items_first = round_index == len(counts) - 1
                slots = [SLOT_BASE + 8 * index for index in range(512)]
                env.scoreboard.unsettle(SLOT_BASE, 8 * 512)
                reads = [self.reader(rng, slots) for _ in range(count)]
                writes = []
                for _ in range(count):
                    item += 1
                    writes.append(self.writer(rng, item | code << 40))
                ops = writes + reads if items_first else reads + writes
                await self.run_ops(queue, ops, rng)
                await self.read(queue | ALIAS, 8, size=3)
                await env.check_sent()
                env.scoreboard.settle(SLOT_BASE)
                used = 512 - len(slots)
                if used:
                    await env.poll_until_model(SLOT_BASE, 8 * used)
            env.log.info("size code %d: %d rounds, head and count %s", code, len(counts),
                         env.model.queue_state(queue, 5))
        await env.regs.read(reg.ERR_STATUS)
        await env.settle()


@pyuvm.test()
class QueueFull(QueueTest):
    """TOP-QUEUE-FULL, review row R6: a 512-entry queue filled, one more enqueue refused on both sides, drained
    in order; 512 reads parked, one more dequeue answered with the failure value, then matched in order."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        rng = random.Random(env.seed * 17 + 3)
        queue = QUEUE_BASE
        entries = 512
        await self.make_queue(queue, 6)
        failure_value = 0xFA11_0000_DEAD_BEEF
        await self.store_word(queue + 16, failure_value)
        await self.read(queue, 64)

        # fill: 512 items, count 512 and not -512
        items = [0x5100_0000 + index for index in range(entries)]
        await self.run_ops(queue, [self.writer(rng, value, 0.9) for value in items], rng)
        await self.read(queue | ALIAS, 8, size=3)
        await env.check_sent()
        answer = await self.store_word(queue, 0xBAD)
        assert answer.resp == SLVERR, f"enqueue to a full queue answered {answer.resp}"
        env.send(*self.network_op(9, queue, 0, 0xBAD2, ack=tile_window(9) + 0x40))
        await env.check_sent()
        await self.read(queue | ALIAS, 8, size=3)

        # drain in order, to peers and to local slots
        slots = [SLOT_BASE + 8 * index for index in range(512)]
        env.scoreboard.unsettle(SLOT_BASE, 8 * 512)
        await self.run_ops(queue, [self.reader(rng, slots) for _ in range(entries)], rng)
        await self.read(queue | ALIAS, 8, size=3)
        await env.check_sent()
        env.scoreboard.settle(SLOT_BASE)
        await env.poll_until_model(SLOT_BASE, 8 * (512 - len(slots)))

        # park 512 reads, then one more from the core and one from a peer: the failure value, nothing changes
        slots = [SLOT_BASE + 8 * index for index in range(511)]
        failed_slot = SLOT_BASE + 8 * 511
        env.scoreboard.unsettle(SLOT_BASE, 8 * 512)
        await self.run_ops(queue, [self.reader(rng, slots) for _ in range(entries)], rng)
        await self.read(queue | ALIAS, 8, size=3)
        await self.store_word(queue + 8, failed_slot)
        env.send(*self.network_op(11, queue, 1, tile_window(11) + 0x3000))
        await env.check_sent()
        await self.read(queue | ALIAS, 8, size=3)
        env.scoreboard.settle(SLOT_BASE)
        await env.poll_until_model(failed_slot, 8, size=3)
        env.scoreboard.unsettle(SLOT_BASE, 8 * 512)

        # 512 items meet the parked reads in order
        items = [0x5200_0000 + index for index in range(entries)]
        await self.run_ops(queue, [self.writer(rng, value, 0.9) for value in items], rng)
        await self.read(queue | ALIAS, 8, size=3)
        await env.check_sent()
        env.scoreboard.settle(SLOT_BASE)
        await env.poll_until_model(SLOT_BASE, 8 * 512)

        # a full queue is not an error
        assert await env.regs.read(reg.ERR_STATUS) == 0
        await env.settle()


@pyuvm.test()
class QueueAtRegionEnd(QueueTest):
    """Review row R6: entering QUEUE is accepted when the body ends exactly at its region's end and refused one
    line later, at every size code; size code 7 is refused; a refused store changes nothing."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        small = region_for(window() + 2 * WAY_BYTES, 10, 7, DOMAIN, 1, 1, 1, 1)
        await env.make_scratchpad(3, small)
        env.require_locked(small)
        for base, size_log2 in ((QUEUE_BASE, WAY_LOG2), (small.base, 10)):
            end = base + (1 << size_log2)
            for code in range(7):
                body = 8 << (code + 3)
                fits = end - 64 - body
                if fits >= base:
                    await self.make_queue(fits, code)
                    await self.read(fits | ALIAS, 8, size=3)
                    await self.store_word(fits | ALIAS, ST_SCRATCHPAD)
                late = fits + 64
                if late >= base:
                    await self.make_queue(late, code, expect=SLVERR)
                    await self.read(late | ALIAS, 8, size=3)
                    await self.check_error_log(ERR_LOCAL_ACCESS, addr=late | ALIAS)
        await self.make_queue(QUEUE_BASE, 7, expect=SLVERR)
        await self.read(QUEUE_BASE | ALIAS, 8, size=3)
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=QUEUE_BASE | ALIAS)
        await env.settle()


@pyuvm.test()
class QueueWordRules(QueueTest):
    """Writes to a descriptor: exactly one whole enqueue or dequeue word, else refused from the core and failed
    from a peer; the other words are plain data; a dequeue with an ack address or a response address outside
    the tile windows fails; bits 2:0 of a response address are ignored."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        queue = QUEUE_BASE + 0x400
        await self.make_queue(queue, 1)
        await self.write(queue + 16, bytes(range(16)), size=4)
        await self.write(queue + 32, bytes(range(100, 132)))
        await self.read(queue, 64)
        refused = [
            (queue, bytes(16), 4),  # both words
            (queue, bytes(4), 2),  # part of the enqueue word
            (queue + 8, bytes(8) + bytes(range(8)), 5),  # dequeue word and the failure word, one beat
            (queue, bytes(32), 5),  # the whole row
        ]
        for addr, data, size in refused:
            answer = await self.write(addr, data, size=size)
            assert answer.resp == SLVERR, f"{len(data)} bytes at {addr:#x}: {answer.resp}"
            await self.check_error_log(ERR_LOCAL_ACCESS, addr=addr)
        # a privileged access of another domain is logged with its own domain, at its unaligned beat address
        answer = await self.write(queue + 4, bytes(8), size=4, domain=DOMAIN ^ 5, privileged=True)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=queue + 4)
        await self.read(queue | ALIAS, 8, size=3)

        # from a peer: a WRITE over both words fails, a dequeue with an ack address is malformed
        header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_WRITE, length=15, domain=DOMAIN,
                        target=queue, ack_addr=tile_window(9) + 0x40, incarnation=PEER_OWN[9])
        env.send(header, bytes(range(16)))
        await env.check_sent()
        await self.check_error_log(ERR_REMOTE_ACCESS, addr=queue)
        # a dequeue packet with an ack address breaks the line rule: failure ACK, nothing parked
        header, payload = self.network_op(9, queue, 1, tile_window(9) + 0x100, ack=tile_window(9) + 0x40)
        env.send(header, payload)
        await env.check_sent()
        await self.check_error_log(ERR_REMOTE_ACCESS, addr=queue + 8)
        # response addresses outside the tile windows are refused from both sides
        env.send(*self.network_op(10, queue, 1, 0x1000))
        await ClockCycles(env.dut.clk_i, 60)
        await self.check_error_log(ERR_REMOTE_ACCESS, addr=queue + 8)
        answer = await self.store_word(queue + 8, 0x2000)
        assert answer.resp == SLVERR
        await self.check_error_log(ERR_LOCAL_ACCESS, addr=queue + 8)
        # a core dequeue from a peer: a response outside the tile windows fails, one with an ack address too
        env.send(*self.network_op(9, queue, 1, 0x3000, core=1))
        await env.check_sent()
        await self.check_error_log(ERR_REMOTE_ACCESS, addr=queue + 8)
        env.send(*self.network_op(9, queue, 1, tile_window(9) + 0x100, ack=tile_window(9) + 0x40, core=1))
        await env.check_sent()
        await self.check_error_log(ERR_REMOTE_ACCESS, addr=queue + 8)
        # a local core dequeue may answer to another tile, stamped from this tile's table
        answer = await self.store_word(queue + 8, tile_window(9) + 0x100)
        assert answer.resp == OKAY
        await self.store_word(queue, 0x4242)
        await env.check_sent()
        await env.regs.write(reg.ERR_STATUS, 0xFFF)
        await env.regs.write(reg.err_count(ERR_LOCAL_ACCESS), 0)
        await self.read(queue | ALIAS, 8, size=3)
        # bits 2:0 of a response address are ignored
        slot = SLOT_BASE + 0x300
        await self.store_word(queue + 8, slot + 5)
        env.scoreboard.unsettle(slot, 8)
        await self.store_word(queue, 0x1234_5678)
        await env.poll_until_model(slot, 8, size=3)
        # a plain WRITE of the status word lands
        header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_WRITE, length=7, domain=DOMAIN,
                        target=queue + 24, ack_addr=tile_window(9) + 0x40, incarnation=PEER_OWN[9])
        env.send(header, word(0x5747))
        await env.check_sent()
        await self.read(queue, 64)
        await self.read(queue | ALIAS, 8, size=3)
        await env.settle()


@pyuvm.test()
class QueueLeave(QueueTest):
    """Leaving QUEUE is refused while reads are parked and changes nothing; setting the queue up again forgets
    them; with items waiting the line leaves QUEUE and the items stay in the body as plain data."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        queue = QUEUE_BASE + 0x800
        await self.make_queue(queue, 0)
        slots = [SLOT_BASE + 0x400 + 8 * index for index in range(4)]
        await self.store_word(queue + 8, slots[0])
        env.send(*self.network_op(10, queue, 1, tile_window(10) + 0x200))
        await env.poll_until_model(queue | ALIAS, 8, size=3)
        await self.store_word(queue + 8, slots[1])
        for state in (ST_SCRATCHPAD, ST_COMMAND, ST_COUNTER):
            answer = await self.store_word(queue | ALIAS, state)
            assert answer.resp == SLVERR, f"leaving QUEUE for state {state} with reads parked: {answer.resp}"
            await self.read(queue | ALIAS, 8, size=3)
            await self.check_error_log(ERR_LOCAL_ACCESS, addr=queue | ALIAS)
        # the parked reads still answer in order
        env.scoreboard.unsettle(slots[0], 16)
        await self.store_word(queue, 0xA1)
        await self.store_word(queue, 0xA2)
        await env.check_sent()
        await env.poll_until_model(slots[0], 8, size=3)
        await self.read(queue | ALIAS, 8, size=3)
        # set up again: the last parked read is forgotten, the next item waits
        await self.make_queue(queue, 0)
        await self.store_word(queue, 0xB1)
        await self.store_word(queue, 0xB2)
        await self.read(queue | ALIAS, 8, size=3)
        await ClockCycles(env.dut.clk_i, 40)
        await env.poll_until_model(slots[0], 16)
        await env.check_sent()
        # items waiting do not hold the line: they stay in the body as plain data
        answer = await self.store_word(queue | ALIAS, ST_SCRATCHPAD)
        assert answer.resp == OKAY
        await self.read(queue, 128)
        await self.read(queue | ALIAS, 8, size=3)
        assert await env.regs.read(reg.ERR_STATUS) == 0
        await env.settle()


@pyuvm.test()
class QueueLeaveWithRecordsPending(QueueTest):
    """Review row R36: with the reply output given no credit, a delivery is stuck and a dequeue's delivery
    read and an enqueue's body write wait behind it. The core then makes the line SCRATCHPAD and writes its own
    data over the body. The store waits until the records are done, so the late read delivers the item and
    the late write never meets the core's data."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        queue = QUEUE_BASE + 0xC00
        await self.make_queue(queue, 1)
        for index in range(10):
            await self.store_word(queue, 0xC0_0000 + index)

        # Deliveries to peer 10 fill the output's credit, the next one sticks in NI-in, and records queue up
        link = env.network.links[TILE_ID]
        link.blocked = True
        peer_slots = [tile_window(10) + 0x3000 + 8 * index for index in range(6)]
        for slot in peer_slots:
            answer = await self.store_word(queue + 8, slot)
            assert answer.resp == OKAY
        answer = await self.store_word(queue, 0xC1_0000)
        assert answer.resp == OKAY
        await ClockCycles(env.dut.clk_i, 50)

        leave = cocotb.start_soon(self.store_word(queue | ALIAS, ST_SCRATCHPAD))
        await ClockCycles(env.dut.clk_i, 200)
        waited = not leave.done()
        link.blocked = False
        answer = await leave
        assert answer.resp == OKAY
        assert waited, "the line left QUEUE while follow-on records of it were pending"

        # The body is plain data now; the core's own data must stay
        body = queue + 64
        for index in range(16):
            await self.store_word(body + 8 * index, 0xD0_0000 + index)
        await ClockCycles(env.dut.clk_i, 100)
        await self.read(body, 128)
        await self.read(queue | ALIAS, 8, size=3)
        await env.check_sent()
        assert await env.regs.read(reg.ERR_STATUS) == 0
        await env.settle()


@pyuvm.test()
class ReplyToQueueWord(QueueTest):
    """TOP-REPLY-QUEUE, review row R7: RDATAs and queue deliveries aimed at queue and command words are dropped,
    logged as dropped replies and credit nothing; nothing leaves the tile because of them."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        first = QUEUE_BASE
        second = QUEUE_BASE + 0x100
        command = EVENT_BASE + 0x200
        counter = EVENT_BASE + 0x240
        await self.make_queue(first, 0)
        await self.make_queue(second, 1)
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(command + 8, 0x1234)
        await self.store_word(counter | ALIAS, ST_COUNTER)
        await self.store_word(counter + 8, 1000)

        # RDATA from a peer at each queue word and a command word, crediting a local counter
        targets = [second, second + 8, command, command + 8]
        for index, target in enumerate(targets):
            header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_RDATA, length=7, domain=DOMAIN,
                            target=target, ack_addr=counter, incarnation=INCARNATION)
            env.send(header, word(0xEE00 + index))
            await env.poll_until_model(counter | ALIAS, 8, size=3)
            await env.poll_until_model(counter, 8, size=3)
            await self.check_error_log(ERR_REPLY_DROPPED, addr=target)
            await self.read(second | ALIAS, 8, size=3)
            await self.read(command | ALIAS, 8, size=3)
            # entering COUNTER again clears the sticky bit
            await self.store_word(counter | ALIAS, ST_SCRATCHPAD)
            await self.store_word(counter | ALIAS, ST_COUNTER)
            await self.store_word(counter + 8, 1000)
        await self.read(command, 32)

        # queue deliveries aimed at the second queue's words and at the command line: parked reads on the first
        # queue, from the core and from a peer, then items that meet them
        aims = [second, second + 8, command + 16]
        await self.store_word(first + 8, aims[0])
        env.send(*self.network_op(10, first, 1, aims[1], incarnation=INCARNATION))
        await env.poll_until_model(first | ALIAS, 8, size=3)
        await self.store_word(first + 8, aims[2])
        await self.read(first | ALIAS, 8, size=3)
        for index, aim in enumerate(aims):
            await self.store_word(first, 0xD0 + index)
            await self.read(first | ALIAS, 8, size=3)
            await ClockCycles(env.dut.clk_i, 40)
            await self.check_error_log(ERR_REPLY_DROPPED, addr=aim)
        await self.read(second | ALIAS, 8, size=3)
        await self.read(command, 64)
        await self.read(command | ALIAS, 8, size=3)

        # a delivery back to the dequeue packet's source carries the packet's stamp, stale or not, and one to
        # another tile is stamped here, so a peer's stale stamp does not keep it from landing in the own window
        far = tile_window(11) + 0x80
        env.send(*self.network_op(11, first, 1, far, incarnation=INCARNATION ^ 0xFF))
        await env.poll_until_model(first | ALIAS, 8, size=3)
        await self.store_word(first, 0xD9)
        await ClockCycles(env.dut.clk_i, 40)
        await env.check_sent()
        slot = SLOT_BASE + 0x80
        env.send(*self.network_op(11, first, 1, slot, incarnation=INCARNATION ^ 0xFF))
        await env.poll_until_model(first | ALIAS, 8, size=3)
        await self.store_word(first, 0xDA)
        await ClockCycles(env.dut.clk_i, 40)
        await self.read(slot, 8, size=3)
        await env.check_sent()
        await env.settle()


@pyuvm.test()
class QueueOrderMixed(QueueTest):
    """TOP-QUEUE-ORDER: the core (one AXI ID) and peer tiles enqueue and dequeue on one queue at once, in a free
    order. Every item reaches exactly one read, and the matches fit FIFO order on both sides."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        rng = random.Random(env.seed * 101 + 5)
        queue = QUEUE_BASE
        await self.make_queue(queue, 3)
        env.model.free_order.add(queue)
        order = QueueOrder()
        core_items = [0xC000 + index for index in range(24)]
        # the core's reads answer to local slots, which are read back once every item has arrived
        core_reads = [SLOT_BASE + 0x800 + 8 * index for index in range(18)]
        env.scoreboard.unsettle(SLOT_BASE + 0x800, 8 * len(core_reads))
        producer_items = {10: [0xA000 + index for index in range(24)]}
        consumer_reads = {11: [tile_window(11) + 0x5000 + 8 * index for index in range(15)],
                          9: [tile_window(9) + 0x6000 + 8 * index for index in range(15)]}
        stamps = {}

        async def core_agent():
            ops = [(0, value) for value in core_items] + [(1, value) for value in core_reads]
            rng.shuffle(ops)
            events = []
            for kind, value in ops:
                events.append(self.issue_write(queue + 8 * kind, word(value), ident=0, size=3))
                await ClockCycles(env.dut.clk_i, rng.randrange(0, 24))
            for event in events:
                await env.wait_for(event, "core queue store")

        async def producer(peer, values):
            ack = tile_window(peer) + 0x40
            for value in values:
                order.enqueue(peer, value)
                count = len(env.peers[peer].received)
                env.inject(*self.network_op(peer, queue, 0, value, ack=ack))
                packet = await self.next_packet(peer, count)
                header = packet.header
                assert (header.opcode, header.target, header.nbytes, header.failure, header.incarnation) == (
                    OP_ACK, ack, 8, 0, PEER_OWN[peer]), f"ACK of an enqueue: {header}"
                await ClockCycles(env.dut.clk_i, rng.randrange(0, 30))

        async def consumer(peer, responses):
            for response in responses:
                order.dequeue(peer, response)
                stamps[response] = PEER_OWN[peer]
                count = len(env.peers[peer].received)
                env.inject(*self.network_op(peer, queue, 1, response))
                while True:
                    packet = await self.next_packet(peer, count)
                    count += 1
                    if packet.header.target == response:
                        break
                await ClockCycles(env.dut.clk_i, rng.randrange(0, 30))

        agents = [cocotb.start_soon(core_agent())]
        agents += [cocotb.start_soon(producer(peer, values)) for peer, values in producer_items.items()]
        agents += [cocotb.start_soon(consumer(peer, responses)) for peer, responses in consumer_reads.items()]
        for agent in agents:
            await agent
        total = len(core_items) + sum(map(len, producer_items.values()))
        local = {}
        for _ in range(200):
            data = await self.read(SLOT_BASE + 0x800, 8 * len(core_reads), ident=7)
            local = {SLOT_BASE + 0x800 + offset: int.from_bytes(data.data[offset : offset + 8], "little")
                     for offset in range(0, len(data.data), 8)}
            if all(local.values()):
                break
            await ClockCycles(env.dut.clk_i, 20)
        for _ in range(20000):
            deliveries = [packet for packet in env.received() if packet.header.opcode == OP_RDATA]
            if len(deliveries) + len(core_reads) >= total and env.network.idle():
                break
            await RisingEdge(env.dut.clk_i)

        # the core's ops in the order the core port issued them
        for agent, kind, value, _ in env.model.queue_log:
            if kind == 0:
                order.enqueue("core", value)
            else:
                order.dequeue("core reader", value)
        problems = []
        for response, item in local.items():
            if item:
                order.delivered(response, item)
        for packet in env.received():
            header = packet.header
            if header.opcode != OP_RDATA:
                continue
            data, _ = packet.payload()
            item = int.from_bytes(data, "little")
            order.delivered(header.target, item)
            expected = (OP_RDATA, TILE_ID, 8, DOMAIN, 0, 0, 0, stamps.get(header.target))
            seen = (header.opcode, header.source_tile, header.nbytes, header.domain, header.ack_addr,
                    header.failure, header.error, header.incarnation)
            if seen != expected:
                problems.append(f"delivery {header}: expected (opcode, source, bytes, domain, ack, failure, "
                                f"error, incarnation) {expected}")
        problems += order.check()
        items, reads = order.unmatched()
        if items or reads:
            problems.append(f"{len(items)} items and {len(reads)} reads never matched")
        for peer in env.peers.values():
            peer.received.clear()
        assert not problems, "\n".join(problems[:8])
        cocotb.log.info("queue order: %d matches fit FIFO order", len(order.matches))

        # head and count do not depend on the order
        env.model.free_order.discard(queue)
        line = env.model.line(queue, 5)
        line.meta = queue_meta(total % 64, 0, 3)
        await self.read(queue | ALIAS, 8, size=3)
        assert await env.regs.read(reg.ERR_STATUS) == 0
        await env.settle()

    async def next_packet(self, peer, count, limit=20000):
        received = self.env.peers[peer].received
        for _ in range(limit):
            if len(received) > count:
                return received[count]
            await RisingEdge(self.env.dut.clk_i)
        raise WatchdogExpired(f"peer {peer}: no packet {count + 1} in {limit} cycles")


@pyuvm.test()
class QueueStampsUnderReplies(QueueTest):
    """TOP-QUEUE-STAMP-PORT, interface specification, Queue: a dequeue packet's stamp is read when it takes its
    follow-on entry, before its write issues. Peer 9 sends core-flagged enqueues and dequeues to a queue of
    32 entries, with responses on peer 10, mixed with plain WRITEs without an ack address, about one packet in
    two cycles, while peer 10 sends ACKs to a COUNTER line at a like rate, so queue writes wait behind replies
    at NI-in's bank port. The network reorders each class, so the matches are checked for completeness and
    stamps, not for order: every item reaches exactly one response address, each delivery carries this
    tile's table entry for peer 10, every core op gets its ACK, and the counter adds up every ACK."""

    async def body(self):
        env = self.env
        await env.reset()
        await self.open_queue_regions()
        rng = random.Random(env.seed * 53 + 9)
        queue = QUEUE_BASE
        counter = EVENT_BASE + 0x200  # in the descriptor's bank
        await self.make_queue(queue, 2)
        env.model.free_order.add(queue)
        answer = await self.store_word(counter | ALIAS, ST_COUNTER)
        assert answer.resp == OKAY
        await self.store_word(counter + 8, 1)
        stores = [SLOT_BASE + 0x400 + 0x20 * index for index in range(64)]

        items = [0x5300_0000 + index for index in range(STAMP_QUEUE_OPS // 2)]
        responses = [tile_window(10) + 0x1_0000 + 8 * index for index in range(STAMP_QUEUE_OPS // 2)]
        requests = ["queue"] * STAMP_QUEUE_OPS + ["write"] * STAMP_WRITES
        rng.shuffle(requests)
        answered = [0, 0]

        def count_ack(packet):
            header = packet.header
            if header.opcode == OP_ACK and header.core:
                answered[header.core_tag & 1] += 1

        env.peers[9].listeners.append(count_ack)

        async def requester():
            sent = [0, 0]
            values = (items, responses)
            for request in requests:
                if request == "write":
                    # each row always gets the same bytes, so the network's order does not matter
                    target = rng.choice(stores)
                    header = Header(dest_tile=TILE_ID, source_tile=9, opcode=OP_WRITE, length=31, domain=DOMAIN,
                                    target=target, incarnation=PEER_OWN[9])
                    env.send(header, bytes((target + lane) & 0xFF for lane in range(32)))
                else:
                    # no order of the packets in flight fills the body with items or with parked reads
                    while True:
                        kinds = [kind for kind in (0, 1) if sent[kind] < len(values[kind])
                                 and sent[kind] - answered[1 - kind] < STAMP_SKEW]
                        if kinds:
                            break
                        await RisingEdge(env.dut.clk_i)
                    kind = rng.choice(kinds)
                    env.send(*self.network_op(9, queue, kind, values[kind][sent[kind]], core=1))
                    sent[kind] += 1
                await ClockCycles(env.dut.clk_i, 2)

        async def acknowledger():
            for _ in range(STAMP_ACKS):
                length = rng.randrange(1, 257)
                env.send(Header(dest_tile=TILE_ID, source_tile=10, opcode=OP_ACK, length=length - 1, domain=DOMAIN,
                                target=counter, incarnation=INCARNATION))
                await ClockCycles(env.dut.clk_i, 2)

        start = env.monitor.cycle
        agents = [cocotb.start_soon(requester()), cocotb.start_soon(acknowledger())]
        for agent in agents:
            await agent
        deliveries = []
        for _ in range(20000):
            deliveries = [packet for packet in env.peers[10].received if packet.header.opcode == OP_RDATA]
            if sum(answered) == STAMP_QUEUE_OPS and len(deliveries) == len(items) and env.network.idle():
                break
            await RisingEdge(env.dut.clk_i)
        cocotb.log.info("queue stamps: %d request and %d reply packets in %d cycles", len(requests), STAMP_ACKS,
                        env.monitor.cycle - start)

        problems = []
        delivered = {}
        for packet in deliveries:
            header = packet.header
            data, _ = packet.payload()
            delivered.setdefault(header.target, []).append(int.from_bytes(data, "little"))
            expected = (OP_RDATA, TILE_ID, 10, 8, DOMAIN, 0, 0, 0, PEER_STAMPS[10])
            seen = (header.opcode, header.source_tile, header.dest_tile, header.nbytes, header.domain,
                    header.ack_addr, header.failure, header.error, header.incarnation)
            if seen != expected:
                problems.append(f"delivery {header}: expected (opcode, source, dest, bytes, domain, ack, failure, "
                                f"error, incarnation) {expected}")
        if sorted(delivered) != sorted(responses):
            problems.append(f"deliveries reached {len(delivered)} of {len(responses)} response addresses")
        values = sorted(value for landed in delivered.values() for value in landed)
        if values != sorted(items):
            problems.append(f"{len(values)} items delivered, {len(items)} enqueued, or an item twice")
        env.peers[10].received = [packet for packet in env.peers[10].received if packet not in deliveries]
        env.peers[9].listeners.remove(count_ack)
        assert not problems, "\n".join(problems[:8])
        await env.check_sent()

        # every ACK added, and head and count do not depend on the order
        await env.poll_until_model(counter, 8, size=3)
        for row in stores[::2]:
            await self.read(row, 64)
        env.model.free_order.discard(queue)
        env.model.line(queue, 5).meta = queue_meta(len(items) % 32, 0, 2)
        await self.read(queue | ALIAS, 8, size=3)
        assert await env.regs.read(reg.ERR_STATUS) == 0
        await env.settle()
