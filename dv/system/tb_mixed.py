import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import ERR_LOCAL_ACCESS, ERR_POISON
from dv.net.packet import OP_READ, OP_WRITE, tile_of, window

from .env import MEMORY_TILE, NUM_TILES, SPM_TILES, WAY_BYTES, FourTileTest, user
from .software import (
    COUNTER_STICKY,
    DOMAIN,
    OKAY,
    SLVERR,
    ST_COMMAND,
    command,
    counter,
    error_log,
    event_line,
    fill,
    line_state,
    make_state,
    publish_incarnations,
    read_back,
    tile_regions,
    wait_counter,
)
from .tb_four_tile import check_region, everywhere, local_traffic
from .tb_network_paths import random_bytes, settle, system_setup

SPM_PAIR = (2, 3)
INCARNATIONS = {0: 0x10, 1: 0x11, 2: 0x12, 3: 0x13}
DRAM_INDEX = 4
DRAM_LOG2 = 20
MAILBOX = 0x1F00  # notification slots in every data region


def dram_base(tile):
    return 0x0100_0000 * (tile + 1)


async def mixed_setup(env):
    """Regions of every tile, incarnations published, MEMORY_TILE on every tile (the cache build only holds it)."""
    if SPM_TILES != set(SPM_PAIR):
        raise AssertionError(f"mixed tests need tiles 2 and 3 of the spm build, the bench has {sorted(SPM_TILES)}")
    bases = await system_setup(env)
    await publish_incarnations(env, INCARNATIONS)
    for agent in env.tiles:
        await agent.write_reg(reg.MEMORY_TILE, MEMORY_TILE)
        status = await agent.read_reg(reg.STATUS)
        assert bool(status & reg.STATUS_SPM_BUILD) == agent.spm, f"tile {agent.tile} STATUS {status:#x}"
    return bases


async def dram_region(agent):
    await agent.noncacheable(DRAM_INDEX, dram_base(agent.tile), DRAM_LOG2, DOMAIN)
    return dram_base(agent.tile)


class Lines:
    """Event lines handed out in order on each tile."""

    def __init__(self):
        self.used = {tile: 0 for tile in range(NUM_TILES)}

    def take(self, tile):
        line = event_line(tile, self.used[tile])
        self.used[tile] += 1
        return line


class Mailboxes:
    """Notification slots of the data regions, each named once."""

    def __init__(self):
        self.used = {tile: 0 for tile in range(NUM_TILES)}

    def take(self, tile):
        slot = window(tile) + MAILBOX + 8 * self.used[tile]
        self.used[tile] += 1
        return slot


async def ack_counter(env, tile, line, total, mailbox, word):
    """A counter at minus its transfers' total, notifying one slot on another tile."""
    await counter(env.tiles[tile], line, -total, [mailbox], word)
    env.counters.declare(tile, line, [mailbox], word, -total)
    env.tiles[tile_of(mailbox)].reference.write(mailbox, word.to_bytes(8, "little"))


def credited_inside(ack, dest):
    """The ack lands in the destination tile itself, so no ACK crosses the network for the scoreboard to add."""
    return tile_of(ack) == tile_of(dest)


# TRANSFERS IN EVERY DIRECTION


# name, firing tile, (source tile, offset), (destination tile, offset), ack tile, size
TRANSFERS = [
    ("push cache to spm", 0, (0, 0x003), (2, 0x1005), 0, 700),
    ("push spm to cache", 2, (2, 0x001), (1, 0x1011), 2, 1000),
    ("push spm to spm", 3, (3, 0x000), (2, 0x1807), 2, 513),
    ("push with the ack on the destination", 0, (0, 0x400), (2, 0x1A40), 2, 256),
    ("pull by spm from cache", 3, (0, 0x809), (3, 0x1002), 3, 600),
    ("pull by cache from spm", 1, (2, 0x821), (1, 0x1803), 1, 900),
    ("push to a third tile", 1, (1, 0x005), (3, 0x1801), 0, 300),
    ("pull into a third tile", 2, (1, 0x800), (0, 0x1831), 0, 450),
]


@pyuvm.test()
class MixedTransfers(FourTileTest):
    """Command-buffer transfers between cache and spm tiles in every direction, all in flight at once."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 61)
        await mixed_setup(env)
        lines, mailboxes = Lines(), Mailboxes()

        # A counter per transfer whose ACKs cross the network, as the scoreboard totals them per transfer.
        # The transfers credited inside their destination share one counter per tile, so the two into tile 2
        # take one counter to zero together.
        counters = {}
        for name, _, _, dest, ack_tile, size in TRANSFERS:
            inside = credited_inside(window(ack_tile), window(dest[0]))
            counters.setdefault((ack_tile, inside, None if inside else name), []).append((name, size))
        lines_of = {}
        for index, (key, members) in enumerate(counters.items()):
            line = lines.take(key[0])
            total = sum(size for _, size in members)
            await ack_counter(env, key[0], line, total, mailboxes.take((key[0] + 1) % NUM_TILES),
                              0x5EED_0000 + index)
            for name, _ in members:
                lines_of[name] = line

        commands = []
        for ident, (name, fire, source, dest, ack_tile, size) in enumerate(TRANSFERS):
            data = random_bytes(rng, size)
            source_addr = window(source[0]) + source[1]
            dest_addr = window(dest[0]) + dest[1]
            await fill(env.tiles[source[0]], source_addr, data)
            env.tiles[dest[0]].reference.write(dest_addr, data)
            env.acks.expect_transfer(name, dest_addr, size, ack=lines_of[name], data=data)
            line = lines.take(fire)
            await make_state(env.tiles[fire], line, ST_COMMAND)
            order = [0, 1, 2, 3] if ident % 2 else [3, 2, 1, 0]
            commands.append(command(env.tiles[fire], line, size, source_addr, dest_addr, lines_of[name], order,
                                    ident=ident % 8))
        answers = await everywhere(*commands)
        assert all(resp == OKAY for answer in answers for resp in answer), f"argument stores answered {answers}"

        for (ack_tile, _, _), members in counters.items():
            line = lines_of[members[0][0]]
            await wait_counter(env, env.tiles[ack_tile], line, 0)
        for name, _, _, dest, ack_tile, size in TRANSFERS:
            if credited_inside(window(ack_tile), window(dest[0])):
                env.counters.add(lines_of[name], size)
        await settle(env)

        for name, _, _, dest, _, size in TRANSFERS:
            dest_addr = window(dest[0]) + dest[1]
            got = await read_back(env.tiles[dest[0]], dest_addr, size)
            assert got == env.tiles[dest[0]].reference.read(dest_addr, size), f"{name}: bytes differ"
        for line in set(lines_of.values()):
            _, meta = await line_state(env.tiles[tile_of(line)], line)
            assert not meta & COUNTER_STICKY, f"counter {line:#x} has its sticky error set"
        await everywhere(*[check_region(agent, window(agent.tile), WAY_BYTES) for agent in env.tiles])
        reads = [packet.header for packet in env.network.packets if packet.header.opcode == OP_READ]
        pulls = {(fire, source[0]) for _, fire, source, _, _, _ in TRANSFERS if source[0] != fire}
        assert {(header.source_tile, header.dest_tile) for header in reads} == pulls, \
            f"READs went between {sorted((h.source_tile, h.dest_tile) for h in reads)}, pulls are {sorted(pulls)}"
        for agent in env.tiles:
            status, _ = await error_log(agent)
            assert status == 0, f"tile {agent.tile} logged {status:#x}"


# DRAM THROUGH THE MEMORY TILE


@pyuvm.test()
class SpmDramWithFourTiles(FourTileTest):
    """Core loads and stores of both spm tiles to DRAM go to the memory tile, while the cache tiles run local
    traffic and a transfer between them."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 71)
        await mixed_setup(env)
        dram = {}
        for tile in SPM_PAIR:
            base = await dram_region(env.tiles[tile])
            preload = random_bytes(rng, 8192)
            env.memory_tile.write(base, preload)
            dram.update({base + offset: value for offset, value in enumerate(preload)})

        async def dram_traffic(agent, seed):
            local = random.Random(seed)
            base = dram_base(agent.tile)
            for index in range(24):
                nbytes = local.choice([1, 4, 8, 32, 64, 256])
                size = {1: 0, 4: 2, 8: 3}.get(nbytes, 5)
                addr = base + local.randrange(0, 8192 - nbytes + 1, nbytes if nbytes < 32 else 32)
                if local.random() < 0.5:
                    data = random_bytes(local, nbytes)
                    resp = await agent.write(addr, data, ident=index % 8, size=size)
                    assert resp == OKAY, f"tile {agent.tile} DRAM store {addr:#x} answered {resp}"
                    dram.update({addr + offset: value for offset, value in enumerate(data)})
                else:
                    data, resp = await agent.read(addr, nbytes, ident=index % 8, size=size)
                    assert resp == OKAY, f"tile {agent.tile} DRAM load {addr:#x} answered {resp}"
                    expected = bytes(dram.get(addr + offset, 0) for offset in range(nbytes))
                    assert bytes(data) == expected, \
                        f"tile {agent.tile} DRAM load {addr:#x}: {bytes(data).hex()} != {expected.hex()}"

        # a push between the cache tiles, beside the DRAM traffic
        source, line, ack_line = window(0) + 0x100, event_line(0, 0), event_line(0, 1)
        data = random_bytes(rng, 1024)
        await fill(env.tiles[0], source, data)
        await ack_counter(env, 0, ack_line, len(data), window(3) + MAILBOX, 0xD0A1)
        await make_state(env.tiles[0], line, ST_COMMAND)
        env.acks.expect_transfer("push between the cache tiles", window(1) + 0x1000, len(data), ack=ack_line,
                                 data=data)
        env.tiles[1].reference.write(window(1) + 0x1000, data)

        await everywhere(
            dram_traffic(env.tiles[2], rng.random()),
            dram_traffic(env.tiles[3], rng.random()),
            local_traffic(env.tiles[0], random.Random(rng.random()), 30, window(0) + 0x1800, 0x400),
            local_traffic(env.tiles[1], random.Random(rng.random()), 30, window(1) + 0x1800, 0x400, busy=0.3),
            command(env.tiles[0], line, len(data), source, window(1) + 0x1000, ack_line),
        )
        await wait_counter(env, env.tiles[0], ack_line, 0)
        await settle(env)

        problems = []
        for _, packet in env.memory_tile.received:
            header = packet.header
            seen = (header.source_tile in SPM_PAIR, header.core, header.domain,
                    header.incarnation == INCARNATIONS.get(header.source_tile))
            if header.opcode not in (OP_READ, OP_WRITE) or seen != (True, 1, DOMAIN, True):
                problems.append(str(packet))
        assert env.memory_tile.received, "no packet reached the memory tile"
        assert not problems, f"packets to the memory tile: {problems[:4]}"
        assert not env.memory_tile.errors, f"memory tile: {env.memory_tile.errors[:4]}"
        for tile in SPM_PAIR:
            base = dram_base(tile)
            expected = bytes(dram.get(base + offset, 0) for offset in range(8192))
            assert env.memory_tile.read(base, 8192) == expected, f"DRAM of tile {tile} differs"
        await read_back(env.tiles[1], window(1) + 0x1000, len(data))
        await everywhere(*[check_region(agent, window(agent.tile), WAY_BYTES) for agent in env.tiles])


@pyuvm.test()
class DramSourceTransfers(FourTileTest):
    """A DRAM-source transfer from a cache tile through its memory port into an spm tile, DRAM-source transfers
    of an spm tile through the memory tile into a cache tile and into itself, and an spm tile's transfer to
    DRAM."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 81)
        await mixed_setup(env)
        lines, mailboxes = Lines(), Mailboxes()
        for tile in (0, 2, 3):
            await dram_region(env.tiles[tile])
        cache_source = dram_base(0) + 0x123
        spm_source = dram_base(3) + 0x45
        own_source = dram_base(3) + 0x1001
        cache_data, spm_data, own_data = random_bytes(rng, 1500), random_bytes(rng, 1200), random_bytes(rng, 700)
        env.tiles[0].ram.write(cache_source, cache_data)
        env.memory_tile.write(spm_source, spm_data)
        env.memory_tile.write(own_source, own_data)
        push_data = random_bytes(rng, 900)
        await fill(env.tiles[2], window(2) + 0x40, push_data)

        # name, firing tile, source, destination, ack tile
        transfers = [
            ("DRAM through the memory port to spm", 0, cache_source, window(2) + 0x1005, 0, cache_data),
            ("DRAM through the memory tile to cache", 3, spm_source, window(1) + 0x1003, 1, spm_data),
            ("DRAM through the memory tile to itself", 3, own_source, window(3) + 0x1809, 3, own_data),
            ("spm to DRAM", 2, window(2) + 0x40, dram_base(2) + 0x207, 2, push_data),
        ]
        commands = []
        acks = {}
        for ident, (name, fire, source, dest, ack_tile, data) in enumerate(transfers):
            ack = lines.take(ack_tile)
            acks[name] = ack
            await ack_counter(env, ack_tile, ack, len(data), mailboxes.take((ack_tile + 2) % NUM_TILES),
                              0xD4A0 + ident)
            env.acks.expect_transfer(name, dest, len(data), ack=ack, data=data)
            if tile_of(dest) is not None:
                env.tiles[tile_of(dest)].reference.write(dest, data)
            line = lines.take(fire)
            await make_state(env.tiles[fire], line, ST_COMMAND)
            commands.append(command(env.tiles[fire], line, len(data), source, dest, ack, ident=ident))
        reads = []
        watch = cocotb.start_soon(self.memory_reads(env.tiles[0], reads))
        answers = await everywhere(*commands)
        assert all(resp == OKAY for answer in answers for resp in answer), f"argument stores answered {answers}"
        for name, _, _, dest, ack_tile, data in transfers:
            await wait_counter(env, env.tiles[ack_tile], acks[name], 0)
            if tile_of(dest) == ack_tile:
                env.counters.add(acks[name], len(data))
        await settle(env)
        watch.cancel()
        # rows from the first to the last, cut at 512-byte boundaries of the source, ARSIZE 5, INCR
        expected, row = [], cache_source & ~0x1F
        while row <= (cache_source + len(cache_data) - 1) & ~0x1F:
            end = min((row | 0x1FF) + 1, ((cache_source + len(cache_data) - 1) & ~0x1F) + 32)
            expected.append((row, (end - row) // 32 - 1, 5, 1))
            row = end
        seen = [(addr, length, size, burst) for _, ident, addr, length, size, burst in reads]
        assert seen == expected, f"memory port reads {[(hex(a), n, s, b) for a, n, s, b in seen]}"
        assert all(16 <= ident < 32 for _, ident, *_ in reads), f"read IDs {[read[1] for read in reads]}"

        for name, _, _, dest, _, data in transfers:
            if tile_of(dest) is None:
                got = env.memory_tile.read(dest, len(data))
            else:
                got = await read_back(env.tiles[tile_of(dest)], dest, len(data))
            assert got == data, f"{name}: bytes differ"
        for ack in acks.values():
            _, meta = await line_state(env.tiles[tile_of(ack)], ack)
            assert not meta & COUNTER_STICKY, f"counter {ack:#x} has its sticky error set"
        kinds = {(header.opcode, header.source_tile)
                 for header in (packet.header for _, packet in env.memory_tile.received)}
        assert kinds == {(OP_READ, 3), (OP_WRITE, 2)}, f"memory tile received {sorted(kinds)}"
        assert not env.memory_tile.errors, f"memory tile: {env.memory_tile.errors[:4]}"
        await everywhere(*[check_region(agent, window(agent.tile), WAY_BYTES) for agent in env.tiles])


    async def memory_reads(self, agent, reads):
        """AR handshakes of a cache tile's memory port: (cycle, id, address, length, size, burst)."""
        while True:
            await RisingEdge(self.env.dut.clk_i)
            if int(agent.pin("m_axi_arvalid").value) and int(agent.pin("m_axi_arready").value):
                reads.append((self.env.cycle, int(agent.pin("m_axi_arid").value),
                              int(agent.pin("m_axi_araddr").value), int(agent.pin("m_axi_arlen").value),
                              int(agent.pin("m_axi_arsize").value), int(agent.pin("m_axi_arburst").value)))


# RESET OF AN SPM TILE


@pyuvm.test()
class SpmTileResetInTraffic(FourTileTest):
    """Tile 3 (spm) is reset with core traffic, a push to tile 1 and remote loads from tile 0 in flight; a load
    and a store wait at its core port and are taken in the first cycle it opens; the other tiles run on."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 91)
        await mixed_setup(env)
        victim = env.tiles[3]
        cut_dest = window(1) + 0x1000
        pushed = random_bytes(rng, 2048)
        await fill(victim, window(3), pushed)
        for tile in (0, 1, 2):
            await fill(env.tiles[tile], window(tile) + 0x800, random_bytes(rng, 256))
        line, ack_line = event_line(3, 0), event_line(3, 1)
        await make_state(victim, line, ST_COMMAND)
        await counter(victim, ack_line, -2048, [])

        async def remote_loads():
            for index in range(100):
                addr = window(0) + 0x800 + 8 * (index % 32)
                await victim.read(addr, 8, ident=index % 8, size=3)

        others = cocotb.start_soon(everywhere(*[
            local_traffic(env.tiles[tile], random.Random(rng.random()), 60, window(tile) + 0x1800, 0x700)
            for tile in (0, 1, 2)
        ]))
        own = cocotb.start_soon(local_traffic(victim, random.Random(rng.random()), 1000, window(3) + 0x1000, 0x800))
        loads = cocotb.start_soon(remote_loads())
        await command(victim, line, 2048, window(3), cut_dest, ack_line)
        await ClockCycles(env.dut.clk_i, 20)

        # reset, with a load, a store and a register read presented while the walk runs
        own.cancel()
        loads.cancel()
        victim.pin("rst_ni").value = 0
        await ClockCycles(env.dut.clk_i, 6)
        victim.pin("rst_ni").value = 1
        victim.reference.reset()
        load_addr, store_addr = window(3) + 0x40, window(3) + 0x80
        first = cocotb.start_soon(self.first_open_cycle(victim))
        load = victim.axi.init_read(load_addr, 32, arid=1, size=5, user=user(DOMAIN))
        store = victim.axi.init_write(store_addr, bytes(range(32)), awid=2, size=5, user=user(DOMAIN))
        status = cocotb.start_soon(victim.read_reg(reg.STATUS))
        await env.wait_open([3])
        assert await first, "a load or store waiting at the core port was not taken in the first cycle it opened"
        await load.wait()
        await store.wait()
        assert load.data.resp == SLVERR, f"a load with no region after reset answered {load.data.resp}"
        assert store.data.resp == SLVERR, f"a store with no region after reset answered {store.data.resp}"
        assert await status & reg.STATUS_INIT_DONE
        _, logged = await error_log(victim)
        assert ERR_LOCAL_ACCESS in logged and logged[ERR_LOCAL_ACCESS].count == 2, f"tile 3 log {logged}"
        assert logged[ERR_LOCAL_ACCESS].addr in (load_addr, store_addr)

        # back into service: regions, a new incarnation in every table, traffic checked again
        await others
        await env.quiet()
        await ClockCycles(env.dut.clk_i, 200)
        # what tile 3 had in flight before its reset leaves the acknowledgment totals
        env.acks.cut(3, env.cycle)
        assert env.network.stats(3).resets == 1
        await tile_regions(victim)
        incarnations = {**INCARNATIONS, 3: 0x23}
        await publish_incarnations(env, incarnations)
        await victim.write_reg(reg.MEMORY_TILE, MEMORY_TILE)
        data = random_bytes(rng, 512)
        assert await env.tiles[0].write(window(3) + 0x200, data) == OKAY
        victim.reference.write(window(3) + 0x200, data)
        got, resp = await victim.read(window(0) + 0x800, 64)
        assert resp == OKAY and bytes(got) == env.tiles[0].reference.read(window(0) + 0x800, 64)
        await local_traffic(victim, random.Random(rng.random()), 40, window(3) + 0x1000, 0x800)
        await settle(env)
        # the cut push may have written part of its destination on tile 1, so each byte holds its old value
        # or the pushed one
        landed = await read_back(env.tiles[1], cut_dest, 2048)
        before = env.tiles[1].reference.read(cut_dest, 2048)
        stray = [offset for offset, value in enumerate(landed) if value not in (before[offset], pushed[offset])]
        assert not stray, f"cut push left {len(stray)} bytes that are neither old nor pushed, first at {stray[0]:#x}"
        env.tiles[1].reference.write(cut_dest, landed)
        await everywhere(*[check_region(agent, window(agent.tile), WAY_BYTES) for agent in env.tiles])
        for tile in (0, 1, 2):
            status, logged = await error_log(env.tiles[tile])
            # tile 1 may see the cut push's poisoned tail
            assert not status & ~(1 << ERR_POISON), f"tile {tile} logged {status:#x}: {logged}"

    async def first_open_cycle(self, agent):
        """Whether the load and the store were valid in the first cycle their channel's ready rose."""
        taken = {}
        while len(taken) < 2:
            await RisingEdge(self.env.dut.clk_i)
            for channel in ("ar", "aw"):
                if channel not in taken and int(agent.pin(f"s_axi_{channel}ready").value):
                    taken[channel] = bool(int(agent.pin(f"s_axi_{channel}valid").value))
        return all(taken.values())
