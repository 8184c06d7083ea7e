"""Four-tile tests: local traffic on every tile, resets of one tile, remote ops and RDMA over the network."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, gather

from dv.model import registers as reg
from dv.net.packet import OP_WRITE, tile_of, window

from .env import ALIAS, NUM_TILES, STATUS_INIT_DONE, WAY_BYTES, WAY_LOG2, FourTileTest, WatchdogExpired, unpause, user

DOMAIN = 3
OKAY = 0
SLVERR = 2
ST_COMMAND = 5
ST_COUNTER = 6
REMOTE_TIMEOUT = 4000


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


def everywhere(*coroutines):
    return gather(*coroutines)


# SETUP


async def bring_up(env, credits=True):
    await env.reset()
    for agent in env.tiles:
        assert await agent.read_reg(reg.TILE) == agent.tile
        assert await agent.read_reg(reg.STATUS) & STATUS_INIT_DONE
        await agent.write_reg(reg.REMOTE_TIMEOUT, REMOTE_TIMEOUT)
    await ClockCycles(env.dut.clk_i, 20)
    if credits:
        check_credits(env, range(NUM_TILES), 8)


def check_credits(env, tiles, total):
    """Credits each tile returned, and the network advertised to it, since the start of the test."""
    for tile in tiles:
        stats = env.network.stats(tile)
        assert stats.credits_from_tile == [total, total], f"tile {tile} returned {stats.credits_from_tile} credits"
        assert stats.credits_to_tile == [total, total], f"tile {tile} was given {stats.credits_to_tile} credits"


async def local_traffic(agent, rng, operations, base, size, busy=0.0):
    """Random reads and writes inside one scratchpad region, checked against the reference bytes."""
    if busy:
        agent.axi.read_if.r_channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))
        agent.axi.write_if.b_channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))
    for _ in range(operations):
        nbytes = rng.choice([8, 32, 64, 96, 256])
        addr = base + rng.randrange(0, size - nbytes + 1, 8 if nbytes == 8 else 32)
        ident = rng.randrange(8)
        beat_size = 3 if nbytes == 8 else 5
        if rng.random() < 0.5:
            data = bytes(rng.randrange(256) for _ in range(nbytes))
            resp = await agent.write(addr, data, ident=ident, domain=DOMAIN, size=beat_size)
            assert resp == OKAY, f"tile {agent.tile} write {addr:#x} answered {resp}"
            agent.reference.write(addr, data)
        else:
            data, resp = await agent.read(addr, nbytes, ident=ident, domain=DOMAIN, size=beat_size)
            assert resp == OKAY, f"tile {agent.tile} read {addr:#x} answered {resp}"
            expected = agent.reference.read(addr, nbytes)
            assert bytes(data) == expected, f"tile {agent.tile} read {addr:#x}: {bytes(data).hex()} != {expected.hex()}"
    unpause(agent.axi.read_if.r_channel)
    unpause(agent.axi.write_if.b_channel)


async def check_region(agent, base, size):
    for addr in range(base, base + size, 4096):
        length = min(4096, base + size - addr)
        data, resp = await agent.read(addr, length, domain=DOMAIN)
        assert resp == OKAY, f"tile {agent.tile} read of {addr:#x} answered {resp}"
        assert bytes(data) == agent.reference.read(addr, length), f"tile {agent.tile} region {addr:#x} differs"


# LOCAL TRAFFIC


@pyuvm.test()
class Smoke(FourTileTest):
    """Region tables over APB, scratchpad traffic on all four tiles at once, and an idle network."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed)
        await bring_up(env, credits=False)
        bases = {}

        async def setup(agent):
            bases[agent.tile] = await agent.scratchpad(0, 0, WAY_LOG2, 1, DOMAIN)

        await everywhere(*[setup(agent) for agent in env.tiles])
        await everywhere(*[
            local_traffic(agent, random.Random(rng.random()), 60, bases[agent.tile], WAY_BYTES,
                          busy=0.3 if agent.tile % 2 else 0.0)
            for agent in env.tiles
        ])
        await everywhere(*[check_region(agent, bases[agent.tile], WAY_BYTES) for agent in env.tiles])
        await ClockCycles(env.dut.clk_i, 50)
        for agent in env.tiles:
            assert agent.monitor.b and agent.monitor.r, f"tile {agent.tile} saw no core traffic"
        assert env.network.flits_sent() == 0, "a flit left a tile without a remote op"
        assert not env.network.packets


@pyuvm.test()
class ResetOneTileInTraffic(FourTileTest):
    """Tile 2 is reset under traffic: the others go on, its link restarts, the network stays idle."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 5)
        await bring_up(env, credits=False)
        bases = {}

        async def setup(agent):
            bases[agent.tile] = await agent.scratchpad(0, 0, WAY_LOG2, 1, DOMAIN)

        await everywhere(*[setup(agent) for agent in env.tiles])
        others = [agent for agent in env.tiles if agent.tile != 2]
        running = cocotb.start_soon(everywhere(*[
            local_traffic(agent, random.Random(rng.random()), 40, bases[agent.tile], WAY_BYTES) for agent in others
        ]))
        victim = env.tiles[2]
        traffic = cocotb.start_soon(local_traffic(victim, random.Random(7), 1000, bases[2], WAY_BYTES))
        await ClockCycles(env.dut.clk_i, 300)
        traffic.cancel()
        victim.pin("rst_ni").value = 0
        await ClockCycles(env.dut.clk_i, 5)
        victim.pin("rst_ni").value = 1
        victim.reference.reset()
        # a register read and a core read presented while the walk runs complete after it
        status = cocotb.start_soon(victim.read_reg(reg.STATUS))
        await env.wait_open([2])
        data, resp = await victim.read(bases[2], 32, domain=DOMAIN)
        assert resp == SLVERR, "a read after reset found a region the reset should have cleared"
        assert await status & STATUS_INIT_DONE
        await running
        await ClockCycles(env.dut.clk_i, 20)
        assert env.network.stats(2).resets == 1
        await victim.scratchpad(0, 0, WAY_LOG2, 1, DOMAIN)
        await local_traffic(victim, random.Random(9), 20, bases[2], WAY_BYTES)
        await everywhere(*[check_region(agent, bases[agent.tile], WAY_BYTES) for agent in env.tiles])
        assert env.network.flits_sent() == 0


# LINK


@pyuvm.test()
class LinkBringUpAndReset(FourTileTest):
    """Credits after the walk on every tile, and the exchange restarting after tile 2 alone is reset."""

    async def body(self):
        env = self.env
        await bring_up(env)
        await ClockCycles(env.dut.clk_i, 100)
        check_credits(env, range(NUM_TILES), 8)
        victim = env.tiles[2]
        victim.pin("rst_ni").value = 0
        await ClockCycles(env.dut.clk_i, 3)
        victim.pin("rst_ni").value = 1
        await env.wait_open([2])
        await ClockCycles(env.dut.clk_i, 40)
        check_credits(env, [2], 16)
        check_credits(env, [0, 1, 3], 8)
        assert env.network.flits_sent() == 0


# REMOTE OPS AND TRANSFERS


async def remote_setup(env, sources=(0,), targets=(1,), regions=1):
    """Scratchpad regions with remote permission on every tile, and windows of the targets on the sources."""
    bases = {}

    async def setup(agent):
        bases[agent.tile] = []
        for index in range(regions):
            base = await agent.scratchpad(index, index * WAY_BYTES, WAY_LOG2, 1 + index, DOMAIN)
            bases[agent.tile].append(base)
        if agent.tile in sources:
            for offset, target in enumerate(targets):
                await agent.noncacheable(regions + 2 + offset, window(target), 32, DOMAIN)

    await everywhere(*[setup(agent) for agent in env.tiles])
    return bases


async def event_lines(agent, index, way, offset):
    """A command line and a counter line in their own 1 KiB region."""
    base = await agent.scratchpad(index, offset, 10, way, DOMAIN)
    command = base
    counter = base + 64
    assert await agent.store_word(command | ALIAS, ST_COMMAND, domain=DOMAIN) == 0
    assert await agent.store_word(counter | ALIAS, ST_COUNTER, domain=DOMAIN) == 0
    return command, counter


@pyuvm.test()
class RemoteStoreLoad(FourTileTest):
    """Core remote stores and loads from tiles 0 and 2 into tile 1, checked there and by loading back."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 11)
        await bring_up(env)
        await remote_setup(env, sources=(0, 2), targets=(1,))
        target = env.tiles[1]

        async def remote(agent, offset):
            for index in range(12):
                addr = window(1) + offset + 64 * index
                nbytes = rng.choice([8, 32, 64])
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                resp = await agent.write(addr, data, ident=index % 8, size=3 if nbytes == 8 else 5)
                assert resp == 0, f"remote store from tile {agent.tile} to {addr:#x} answered {resp}"
                target.reference.write(addr, data)
                got, resp = await agent.read(addr, nbytes, ident=(index + 3) % 8, size=3 if nbytes == 8 else 5)
                assert resp == 0, f"remote load from tile {agent.tile} of {addr:#x} answered {resp}"
                assert bytes(got) == data

        await everywhere(remote(env.tiles[0], 0x400), remote(env.tiles[2], 0x1000))
        await env.quiet()
        await check_region(target, window(1), WAY_BYTES)
        requests = [packet for packet in env.network.packets if packet.header.opcode == OP_WRITE]
        assert requests and all(packet.header.core for packet in requests)


class TransferTest(FourTileTest):
    async def transfer_setup(self, size):
        env = self.env
        regions = max(1, size // WAY_BYTES)
        await bring_up(env)
        await remote_setup(env, sources=(0,), targets=(1, 2), regions=regions)
        source = env.tiles[0]
        command, counter = await event_lines(source, regions, regions + 1, regions * WAY_BYTES)
        data = bytes(random.Random(env.seed).randrange(256) for _ in range(size))
        for addr in range(0, size, 4096):
            assert await source.write(window(0) + addr, data[addr : addr + 4096]) == 0
            source.reference.write(window(0) + addr, data[addr : addr + 4096])
        # counter at minus the size, notifying tile 2
        notify = window(2) + 0x100
        assert await source.store_word(counter + 8, -size) == 0
        assert await source.store_word(counter + 16, 0xC0FFEE) == 0
        assert await source.store_word(counter + 32, notify) == 0
        self.counter = env.counters.declare(0, counter, [notify], 0xC0FFEE, -size)
        self.notify = notify
        env.acks.expect_transfer("rdma", window(1), size, ack=counter, data=data)
        env.tiles[1].reference.write(window(1), data)
        env.tiles[2].reference.write(notify, (0xC0FFEE).to_bytes(8, "little"))
        return command, counter, data

    async def fire(self, command, counter, size):
        """Three arguments, then the last one alone; returns the cycle that last store was taken."""
        env = self.env
        source = env.tiles[0]
        assert await source.store_word(command + 0, size) == 0
        assert await source.store_word(command + 8, window(0)) == 0
        assert await source.store_word(command + 16, window(1)) == 0
        monitor = source.monitor
        marks = (len(monitor.aw), len(monitor.w))
        assert await source.store_word(command + 24, counter, ident=7) == 0
        aw_cycle = monitor.aw[marks[0]][0]
        w_cycle = monitor.w[marks[1]][0]
        return max(aw_cycle, w_cycle)

    async def wait_notification(self, limit=4000):
        for _ in range(limit):
            await RisingEdge(self.env.dut.clk_i)
            if self.counter.seen[self.notify]:
                await self.env.quiet()
                return
        raise WatchdogExpired(f"no notification reached {self.notify:#x} in {limit} cycles")

    async def wait_zero(self, counter, limit=40000, every=32):
        source = self.env.tiles[0]
        for _ in range(limit // every):
            value, resp = await source.load_word(counter)
            assert resp == 0
            if value == 0:
                return self.env.cycle
            await ClockCycles(self.env.dut.clk_i, every)
        raise WatchdogExpired(f"counter {counter:#x} did not reach zero in {limit} cycles (value {value:#x})")


@pyuvm.test()
class Rdma64KiB(TransferTest):
    """A 64 KiB command-buffer transfer from tile 0 to tile 1 over a 20-cycle network."""

    latency = 20
    watchdog_cycles = 400000

    async def body(self):
        env = self.env
        size = 64 * 1024
        command, counter, data = await self.transfer_setup(size)
        start = await self.fire(command, counter, size)
        end = await self.wait_zero(counter)
        await self.wait_notification()
        writes = [packet for packet in env.network.packets
                  if packet.source == 0 and packet.header.opcode == OP_WRITE and tile_of(packet.header.target) == 1]
        first = min(packet.sent_cycles[1] for packet in writes)
        last = max(packet.sent_cycles[-1] for packet in writes)
        throughput = size / (last - first + 1)
        message = f"rdma throughput: {throughput:.1f} B/cycle (target 28)"
        print(message)
        env.log.info(message)
        env.log.info("rdma end to end: %d cycles from the last argument store to the counter read at zero",
                     end - start)
        await check_region(env.tiles[1], window(1), size)
        assert throughput >= 28, message


@pyuvm.test()
class RemoteWriteLatency(TransferTest):
    """A 64-byte remote write over a 4-cycle network: last argument store to the ACK in the source counter."""

    latency = 4

    async def body(self):
        env = self.env
        size = 64
        command, counter, data = await self.transfer_setup(size)
        source = env.tiles[0]
        monitor = source.monitor
        mark = (len(monitor.ar), len(monitor.r))
        polling = True

        async def poll():
            # a load every second cycle; the first that sees zero bounds the landing of the ACK
            ident = 0
            while polling:
                source.axi.init_read(counter, 8, arid=ident, size=3, user=user(DOMAIN))
                ident = (ident + 1) % 7
                await ClockCycles(env.dut.clk_i, 2)

        store = await self.fire(command, counter, size)
        poller = cocotb.start_soon(poll())
        for _ in range(2000):
            await RisingEdge(env.dut.clk_i)
            landed = self._first_zero(monitor, mark, counter)
            if landed is not None:
                break
        polling = False
        await poller
        await ClockCycles(env.dut.clk_i, 100)
        assert landed is not None, "the counter never read zero after the transfer"
        latency = landed - store
        message = f"remote write latency: {latency} cycles (target 48)"
        print(message)
        env.log.info(message)
        await self.wait_notification()
        await check_region(env.tiles[1], window(1), WAY_BYTES)
        assert latency <= 48, message

    @staticmethod
    def _first_zero(monitor, mark, counter):
        """Earliest AR cycle of a counter load that returned zero, matching loads to beats per ID in order."""
        zero = []
        pending = {}
        for cycle, ident, addr in monitor.ar[mark[0] :]:
            if addr == counter:
                pending.setdefault(ident, []).append(cycle)
        for _, ident, data, resp, _ in monitor.r[mark[1] :]:
            queue = pending.get(ident)
            if not queue:
                continue
            cycle = queue.pop(0)
            lane = counter % 32
            if resp == 0 and (data >> (8 * lane)) & (2**64 - 1) == 0:
                zero.append(cycle)
        return min(zero) if zero else None
