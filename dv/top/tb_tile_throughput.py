import logging
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.model import registers as reg
from dv.model.params import KIND_NONCACHEABLE, OKAY, ST_COMMAND
from dv.model.tile import Region, region_for
from dv.net.packet import OP_WRITE, Header
from dv.net.packet import window as tile_window

from .env import TILE_ID, window
from .link_env import PEER_TILES, LinkTest
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2, CoreTest

REQUESTERS = ("core", "network input", "network output")
PACKET_BYTES = 256
CORE_OUTSTANDING = 32
TRANSFER_BYTES = WAY_BYTES
TRANSFERS_AHEAD = 2  # transfers fired and not yet received whole at the peer
NETWORK_QUEUE = 3  # peer packets queued in the network for the tile
SAMPLE_ROWS = 64  # rows of the network input region read back at the end


class XbarCounter:
    """Per requester, at the crossbar's requester ports: cycles with a request offered, requests taken, and
    responses returned. Offered in the crossbar unit's sense is one request per requester and cycle."""

    def __init__(self, dut):
        self.xbar = dut.u_tile.u_xbar
        self.clock = dut.clk_i
        self.counting = False
        self.cycles = 0
        self.valid = [0] * len(REQUESTERS)
        self.taken = [0] * len(REQUESTERS)
        self.completed = [0] * len(REQUESTERS)

    async def run(self):
        xbar = self.xbar
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            if not self.counting:
                continue
            self.cycles += 1
            for index in range(len(REQUESTERS)):
                valid = int(xbar.req_valid[index].value)
                self.valid[index] += valid
                self.taken[index] += valid & int(xbar.req_ready[index].value)
                self.completed[index] += int(xbar.rsp_valid[index].value) & int(xbar.rsp_ready[index].value)

    def figure(self):
        return 100.0 * sum(self.completed) / (len(REQUESTERS) * self.cycles)

    def table(self):
        lines = []
        for index, name in enumerate(REQUESTERS):
            lines.append(f"{name}: {self.valid[index]} cycles offering, {self.taken[index]} taken, "
                         f"{self.completed[index]} completed of {self.cycles}")
        return lines


class TileThroughput(LinkTest, CoreTest):
    """Core, network input and network output each offer a 32-byte scratchpad access a cycle to random banks
    with the scrubbers on at their reset interval. The core stores and loads random rows of its region, peers
    send 256-byte WRITEs back to back to random packet slots of another region, and local transfers of a third
    region go to a peer. Completed accesses are counted at the crossbar's requester ports."""

    cycles = 5000
    watchdog_cycles = 400000

    async def body(self):
        env = self.env
        dut = env.dut
        await env.reset()
        rng = random.Random(env.seed * 1000 + 61)
        core_region, input_region, source_region, control_region = [
            region_for(window() + way_index * WAY_BYTES, WAY_LOG2, way_index + 1, DOMAIN, 1, 1, 1, 1)
            for way_index in range(4)
        ]
        for index, region in enumerate((core_region, input_region, source_region, control_region), start=1):
            await env.make_scratchpad(index, region)
            env.require_locked(region)
        peer = PEER_TILES[0]
        await env.regs.program(5, Region(1, KIND_NONCACHEABLE, 32, tile_window(peer), 0, DOMAIN, 1, 1))
        await env.regs.commit(5)
        await self.write(source_region.base, rng.randbytes(WAY_BYTES))
        command_line = control_region.base
        await self.store_word(command_line | ALIAS, ST_COMMAND)
        await env.regs.write(reg.SCRUB_CONTROL, reg.SCRUB_ENABLE | reg.SCRUB_INTERVAL_RESET << reg.SCRUB_INTERVAL_LSB)

        counter = XbarCounter(dut)
        cocotb.start_soon(counter.run())
        self.received_bytes = 0
        for tile in PEER_TILES:
            env.peers[tile].listeners.append(self._count_received)
            env.peers[tile].log.setLevel(logging.WARNING)
        fired_bytes = 0
        sent_packets = 0
        core_events = []
        slots = rng.sample(range(WAY_BYTES // PACKET_BYTES), WAY_BYTES // PACKET_BYTES)
        link = env.network.links[TILE_ID]
        warm_up = 400
        total = warm_up + self.cycles
        for cycle in range(total):
            if cycle == warm_up:
                counter.counting = True
            core_events = [event for event in core_events if not event.is_set()]
            if fired_bytes - self.received_bytes < TRANSFERS_AHEAD * TRANSFER_BYTES:
                dest = tile_window(peer) + rng.randrange(4) * TRANSFER_BYTES
                words = b"".join(value.to_bytes(8, "little")
                                 for value in (TRANSFER_BYTES, source_region.base, dest, 0))
                core_events.append(self.issue_write(command_line, words, ident=0))
                fired_bytes += TRANSFER_BYTES
            while len(core_events) < CORE_OUTSTANDING:
                addr = core_region.base + 32 * rng.randrange(WAY_BYTES // 32)
                ident = rng.randrange(1, 8)
                if rng.random() < 0.5:
                    core_events.append(self.issue_read(addr, 32, ident=ident))
                else:
                    core_events.append(self.issue_write(addr, rng.randbytes(32), ident=ident))
            queued = len(link.queued[0]) + sum(len(env.peers[tile].outbox) for tile in PEER_TILES)
            if queued < NETWORK_QUEUE:
                # The network reorders packets, so a slot is written again only after all the others
                target = input_region.base + PACKET_BYTES * slots[sent_packets % len(slots)]
                header = Header(dest_tile=TILE_ID, source_tile=PEER_TILES[sent_packets % len(PEER_TILES)],
                                opcode=OP_WRITE, length=PACKET_BYTES - 1, domain=DOMAIN, target=target)
                env.send(header, rng.randbytes(PACKET_BYTES))
                sent_packets += 1
            await RisingEdge(dut.clk_i)
        counter.counting = False
        figure = counter.figure()
        for line in counter.table():
            cocotb.log.info("bank throughput: %s", line)
        cocotb.log.info("bank throughput through the tile: %.1f%% of 3 x %d cycles, %.1f%% of the cycles with a "
                        "request offered", figure, counter.cycles, 100.0 * sum(counter.completed) / sum(counter.valid))
        print(f"bank throughput through the cache top: {figure:.1f}% of offered (target 85%) over {counter.cycles} "
              f"cycles; " + "; ".join(counter.table()))

        for event in core_events:
            await env.wait_for(event, "core access")
        await env.settle()
        await env.check_sent(limit=40000)
        for _ in range(4000):
            if env.network.idle():
                break
            await RisingEdge(dut.clk_i)
        await ClockCycles(dut.clk_i, 40)
        # network input rows as the model holds them
        for _ in range(SAMPLE_ROWS):
            answer = await self.read(input_region.base + 32 * rng.randrange(WAY_BYTES // 32), 32)
            assert answer.resp == OKAY
        progress = await env.regs.read(reg.SCRUB_PROGRESS, check=False)
        cocotb.log.info("%d core reads and %d writes checked, %d packets from the tile checked, %d packets into "
                        "the tile, scrub progress %#x", env.scoreboard.checked_reads, env.scoreboard.checked_writes,
                        env.checked_packets, sent_packets, progress)
        assert progress, "the scrubbers checked no row"
        assert figure >= 85.0, f"bank throughput through the tile {figure:.1f}% is under the 85% target"

    def _count_received(self, packet):
        self.received_bytes += packet.header.nbytes


@pyuvm.test()
class BankThroughputShort(TileThroughput):
    cycles = 5000


@pyuvm.test()
class BankThroughput(TileThroughput):
    cycles = 50000
