"""Directed four-tile tests of the network path: faults, timeouts, transfers, counters, resets, incarnations."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import (
    ERR_COMMAND_REFUSED,
    ERR_MALFORMED,
    ERR_POISON,
    ERR_REMOTE_ACCESS,
    ERR_REPLY_DROPPED,
    ERR_STALE_REPLY,
    ERR_TIMEOUT,
    REQ_NI_IN,
)
from dv.net.packet import OP_ACK, OP_RDATA, OP_READ, OP_WRITE, Flit, Header, make_packet, payload_bytes, tile_of, window

from .env import ALIAS, NUM_TILES, FourTileTest, user
from .software import (
    COUNTER_STICKY,
    DOMAIN,
    GUARDED_OFFSET,
    OKAY,
    SLVERR,
    ST_COUNTER,
    ST_SCRATCHPAD,
    ack_packet,
    command,
    counter,
    counter_value,
    delivered,
    error_count,
    error_log,
    event_line,
    fill,
    line_state,
    make_state,
    notifications,
    publish_incarnations,
    read_back,
    reset_tile,
    set_incarnation,
    set_table,
    source_word,
    tile_regions,
    wait_counter,
    wait_until,
)
from .tb_four_tile import bring_up, everywhere

SHORT_TIMEOUT = 400


async def system_setup(env, guarded=()):
    await bring_up(env)
    bases = {}

    async def setup(agent):
        bases[agent.tile] = await tile_regions(agent, guarded=agent.tile in guarded)

    await everywhere(*[setup(agent) for agent in env.tiles])
    return bases


def random_bytes(rng, count):
    return bytes(rng.randrange(256) for _ in range(count))


async def settle(env, cycles=200):
    """Network empty, then again after a pause in which a tile could still answer what it last received."""
    await env.quiet()
    await ClockCycles(env.dut.clk_i, cycles)
    await env.quiet()
    await ClockCycles(env.dut.clk_i, 20)


# REMOTE FAULTS AND TIMEOUTS


@pyuvm.test()
class RemoteFaultsAndTimeouts(FourTileTest):
    """Denied, unmapped and alias targets answer SLVERR and are logged at the target; a held reply makes the
    op time out, and its late arrival is dropped as stale."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 21)
        await system_setup(env, guarded=(1,))
        source, target = env.tiles[0], env.tiles[1]
        guarded = window(1) + GUARDED_OFFSET + 0x40
        unmapped = window(1) + 0x1000_0000
        alias = window(1) + 0x200 | ALIAS

        # faults at the target
        assert await source.write(guarded, random_bytes(rng, 32)) == SLVERR
        _, resp = await source.read(guarded + 32, 32)
        assert resp == SLVERR, f"remote load of a region closed to packets answered {resp}"
        assert await source.write(unmapped, random_bytes(rng, 8), size=3) == SLVERR
        assert await source.store_word(alias, ST_SCRATCHPAD) == SLVERR
        status, logged = await error_log(target)
        assert status == 1 << ERR_REMOTE_ACCESS, f"tile 1 ERR_STATUS {status:#x}"
        first = logged[ERR_REMOTE_ACCESS]
        assert first.count == 4, f"tile 1 logged {first.count} remote access errors, not 4"
        assert first.addr == guarded, f"first remote access error at {first.addr:#x}, not {guarded:#x}"
        assert first.source == source_word(REQ_NI_IN, 0, DOMAIN), f"error source {first.source:#x}"
        assert await read_back(target, guarded & ~0x3F, 64) == bytes(64), "a denied store changed the line"
        status, _ = await error_log(source)
        assert status == 0, f"tile 0 logged {status:#x} for remote ops its target refused"

        # a store whose ACK is held past the timeout
        await source.write_reg(reg.REMOTE_TIMEOUT, SHORT_TIMEOUT)
        addr = window(1) + 0x100
        data = random_bytes(rng, 32)
        hold = env.network.hold(lambda header: header.opcode == OP_ACK and header.core and header.dest_tile == 0)
        start = env.cycle
        assert await source.write(addr, data) == SLVERR, "a store without its ACK did not time out"
        waited = env.cycle - start
        assert waited >= SHORT_TIMEOUT, f"the store timed out after {waited} cycles, REMOTE_TIMEOUT {SHORT_TIMEOUT}"
        assert len(hold.packets) == 1
        assert await read_back(target, addr, 32) == data, "the timed-out store did not land at its target"
        target.reference.write(addr, data)

        # a load whose RDATA is held past the timeout
        hold_read = env.network.hold(lambda header: header.opcode == OP_RDATA and header.core and header.dest_tile == 0)
        _, resp = await source.read(addr, 32)
        assert resp == SLVERR, "a load without its RDATA did not time out"
        assert len(hold_read.packets) == 1
        count = await error_count(source, ERR_TIMEOUT)
        assert count == 2, f"tile 0 logged {count} timeouts, not 2"

        # late replies are dropped as stale
        env.network.release(hold)
        env.network.release(hold_read)
        await settle(env)
        status, logged = await error_log(source)
        assert status == (1 << ERR_TIMEOUT) | (1 << ERR_STALE_REPLY), f"tile 0 ERR_STATUS {status:#x}"
        assert logged[ERR_STALE_REPLY].count == 2, f"{logged[ERR_STALE_REPLY].count} stale replies, not 2"
        assert logged[ERR_TIMEOUT].addr == addr, f"timeout logged at {logged[ERR_TIMEOUT].addr:#x}"

        # the line serves remote ops again
        data = random_bytes(rng, 32)
        assert await source.write(addr, data) == OKAY
        got, resp = await source.read(addr, 32)
        assert resp == OKAY and bytes(got) == data, "remote ops after a timeout"


# TRANSFERS THROUGH THE NETWORK AND THE LOOPBACK


@pyuvm.test()
class RemotePullAndLocalCopy(FourTileTest):
    """Tile 0 pulls from tile 1 and copies inside its own window at once, unaligned, with notifications."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 31)
        await system_setup(env)
        agent, remote = env.tiles[0], env.tiles[1]
        pull_source = window(1) + 0x805
        pull_dest = window(0) + 0x1003
        pull_size = 1000
        copy_source = window(0) + 0x41
        copy_dest = window(0) + 0x1800 + 0x1D
        copy_size = 700
        pull_data = random_bytes(rng, pull_size)
        copy_data = random_bytes(rng, copy_size)
        await fill(remote, pull_source, pull_data)
        await fill(agent, copy_source, copy_data)
        lines = [event_line(0, index) for index in range(4)]
        notify = [window(2) + 0x200, window(2) + 0x208]
        words = [0x1111_2222_3333_4444, 0x5555_6666_7777_8888]
        for index in range(2):
            await make_state(agent, lines[2 * index], 5)
            await counter(agent, lines[2 * index + 1], -[pull_size, copy_size][index], [notify[index]], words[index])
            env.counters.declare(0, lines[2 * index + 1], [notify[index]], words[index], -[pull_size, copy_size][index])
            env.tiles[2].reference.write(notify[index], words[index].to_bytes(8, "little"))
        env.acks.expect_transfer("pull", pull_dest, pull_size, ack=lines[1], data=pull_data)
        commands = [
            command(agent, lines[0], pull_size, pull_source, pull_dest, lines[1], ident=1),
            command(agent, lines[2], copy_size, copy_source, copy_dest, lines[3], ident=2),
        ]
        answers = await everywhere(*commands)
        assert all(resp == OKAY for answer in answers for resp in answer), f"argument stores answered {answers}"
        await wait_counter(env, agent, lines[1], 0)
        await wait_counter(env, agent, lines[3], 0)
        env.counters.add(lines[1], pull_size)
        env.counters.add(lines[3], copy_size)
        await settle(env)
        assert await read_back(agent, pull_dest, pull_size) == pull_data, "pulled bytes differ"
        assert await read_back(agent, copy_dest, copy_size) == copy_data, "copied bytes differ"
        assert await read_back(env.tiles[2], notify[0], 16) == b"".join(w.to_bytes(8, "little") for w in words)
        for index in range(2):
            _, meta = await line_state(agent, lines[2 * index + 1])
            assert not meta & COUNTER_STICKY, f"counter {index} has its sticky error set"
        reads = [packet for packet in env.network.packets if packet.header.opcode == OP_READ]
        assert reads and all(packet.source == 0 and packet.header.dest_tile == 1 for packet in reads)
        assert not [packet for packet in env.network.packets
                    if packet.header.opcode == OP_WRITE and tile_of(packet.header.target) == 0], \
            "a local copy went out on the link"
        for address in notify:
            assert len(notifications(env, 0, address)) == 1


# AN ACKNOWLEDGMENT AND A CORE STORE ON ONE COUNTER


@pyuvm.test()
class AckAndStoreSameCycle(FourTileTest):
    """An ACK and a core add reach one counter at offsets swept across the cycle in which they meet; the
    counter ends with both added and fires once in either order."""

    offsets = range(-10, 11)
    delay = None

    async def body(self):
        env = self.env
        await system_setup(env)
        agent = env.tiles[0]
        line = event_line(0, 1)
        notify = window(2) + 0x300
        word = 0xACC0_5700
        await counter(agent, line, 0, [notify], word)
        state = env.counters.declare(0, line, [notify], word, 0)
        env.tiles[2].reference.write(notify, word.to_bytes(8, "little"))
        meetings = []
        # (start value, ACK bytes, core add): both positive, and an add that cancels the ACK
        for start, ack_bytes, add in ((-96, 64, 32), (0, 64, -64), (-256, 200, 56)):
            for offset in self.offsets:
                assert await agent.store_word(line + 8, start) == OKAY
                env.counters.set(line, start)
                await settle(env, 20)
                seen = len(notifications(env, 0, notify))
                meetings.append(await self.meet(agent, line, ack_bytes, add, offset))
                env.counters.add(line, ack_bytes)
                env.counters.add(line, add)
                await settle(env, 60)
                value = await counter_value(agent, line)
                assert value == start + ack_bytes + add, (
                    f"start {start}, ACK {ack_bytes}, add {add}, offset {offset}: counter ends {value}")
                fired = len(notifications(env, 0, notify)) - seen
                assert fired == 1, f"start {start}, ACK {ack_bytes}, add {add}, offset {offset}: {fired} fires"
        assert state.fires == 3 * len(self.offsets)
        low, high = min(meetings), max(meetings)
        env.log.info("ACK delivery minus store handshake ranged from %d to %d cycles", low, high)
        assert low <= -6 and high >= 6, f"the sweep covered offsets {low} to {high} only"

    async def meet(self, agent, line, ack_bytes, add, offset):
        """Core add handshaken about offset cycles before the ACK's flit enters the tile; returns the real
        offset. The start of the AXI write and the entry of an injected packet are placed on one timeline,
        with the master's delay to the AW handshake measured once."""
        env = self.env
        if self.delay is None:
            start = env.cycle
            handshakes = len(agent.monitor.aw)
            assert await agent.store_word(line + 24, 0) == OKAY
            self.delay = agent.monitor.aw[handshakes][0] - start
        flits = ack_packet(0, 1, line, ack_bytes, incarnation=0)
        lead = offset - env.network.latency - 1 + self.delay
        handshakes = len(agent.monitor.aw)
        if lead >= 0:
            store = cocotb.start_soon(agent.store_word(line, add, ident=5))
            await ClockCycles(env.dut.clk_i, lead) if lead else None
            packet = env.network.inject(flits)
        else:
            packet = env.network.inject(flits)
            await ClockCycles(env.dut.clk_i, -lead)
            store = cocotb.start_soon(agent.store_word(line, add, ident=5))
        assert await store == OKAY
        await wait_until(env, lambda: packet.delivered, 200, "the ACK's delivery")
        return packet.delivered_cycles[0] - agent.monitor.aw[handshakes][0]


# RESET OF A TILE THAT OTHERS SEND TO


@pyuvm.test()
class ResetWhileOthersSend(FourTileTest):
    """Tile 1 is reset while tiles 0, 2 and 3 send remote ops and a transfer to it and it has requests of its
    own in flight; the senders see OKAY or SLVERR and never hang, and replies to tile 1's old requests are
    dropped as stale once software has advanced its incarnation."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 41)
        await system_setup(env)
        incarnations = [1, 1, 1, 1]
        await publish_incarnations(env, incarnations)
        for agent in env.tiles:
            await agent.write_reg(reg.REMOTE_TIMEOUT, 600)
        victim = env.tiles[1]
        outcomes = {tile: [] for tile in range(NUM_TILES)}
        running = True

        async def sender(agent):
            zone = window(1) + 0x400 * agent.tile
            index = 0
            while running:
                addr = zone + 32 * (index % 16)
                data = random_bytes(rng, 32)
                resp = await agent.write(addr, data, ident=index % 8)
                outcomes[agent.tile].append(resp)
                got, resp_load = await agent.read(addr, 32, ident=(index + 1) % 8)
                outcomes[agent.tile].append(resp_load)
                if resp == OKAY and resp_load == OKAY:
                    assert bytes(got) in (data, bytes(32)), f"tile {agent.tile} loaded {bytes(got).hex()}"
                index += 1

        # tile 0 also pushes to tile 1 with its ACKs on tile 0
        pusher = env.tiles[0]
        push_line = event_line(0, 0)
        push_counter = event_line(0, 1)
        await make_state(pusher, push_line, 5)
        await counter(pusher, push_counter, -2048)
        await fill(pusher, window(0) + 0x1000, random_bytes(rng, 2048))

        # tile 1's own requests: one remote load and one pull from tile 3 are held in the network
        pull_line = event_line(1, 0)
        pull_counter = event_line(1, 1)
        await make_state(victim, pull_line, 5)
        await counter(victim, pull_counter, -256)
        hold_core = env.network.hold(
            lambda header: header.opcode == OP_READ and header.core and header.source_tile == 1, limit=1)
        hold_pull = env.network.hold(
            lambda header: header.opcode == OP_READ and not header.core and header.source_tile == 1)
        victim_load = cocotb.start_soon(victim.read(window(2) + 0x40, 32))
        assert await command(victim, pull_line, 256, window(3) + 0x100, window(1) + 0x1C00, pull_counter) == [OKAY] * 4
        await wait_until(env, lambda: hold_core.packets and hold_pull.packets, 2000, "tile 1's held READs")

        senders = [cocotb.start_soon(sender(env.tiles[tile])) for tile in (0, 2, 3)]
        await ClockCycles(env.dut.clk_i, 300)
        assert await command(pusher, push_line, 2048, window(0) + 0x1000, window(1) + 0x1000, push_counter) == [OKAY] * 4
        await ClockCycles(env.dut.clk_i, 40)
        victim_load.cancel()
        await reset_tile(env, 1)
        await ClockCycles(env.dut.clk_i, 1500)
        running = False
        await everywhere(*senders)

        # software brings tile 1 back with a new incarnation and tells the others
        await tile_regions(victim)
        await victim.write_reg(reg.REMOTE_TIMEOUT, 600)
        incarnations[1] = 2
        await publish_incarnations(env, incarnations)
        await settle(env)
        stale = await error_count(victim, ERR_STALE_REPLY)
        mark = len(env.network.packets)
        released = env.network.release(hold_core) + env.network.release(hold_pull)
        await settle(env, 400)
        dropped = await error_count(victim, ERR_STALE_REPLY) - stale
        replies = [packet for packet in env.network.packets[mark:] if packet.header.dest_tile == 1 and packet.cls == 1]
        assert len(released) == 2 and len(replies) == 2, f"{len(released)} READs released, {len(replies)} replies"
        assert dropped == 2, f"{dropped} stale replies logged at tile 1 for the replies to its two old requests"
        assert await read_back(victim, window(1) + 0x1C00, 256) == bytes(256), "a stale RDATA landed"
        assert await counter_value(victim, pull_counter) == 0, "tile 1's counter is not as reset left it"

        for tile in (0, 2, 3):
            answers = outcomes[tile]
            assert answers and set(answers) <= {OKAY, SLVERR}, f"tile {tile} answers {set(answers)}"
            assert SLVERR in answers, f"tile {tile} saw no failed op while tile 1 was in reset"
        value = await counter_value(pusher, push_counter)
        assert -2048 <= value <= 0, f"push counter reads {value}"

        # every sender reaches tile 1 again
        for agent in (env.tiles[0], env.tiles[2], env.tiles[3]):
            addr = window(1) + 0x400 * agent.tile
            data = random_bytes(rng, 32)
            assert await agent.write(addr, data) == OKAY
            got, resp = await agent.read(addr, 32)
            assert resp == OKAY and bytes(got) == data
        data, resp = await victim.read(window(2) + 0x40, 32)
        assert resp == OKAY
        # the reset cut core ops and the push on purpose
        env.acks.clear()


# THE THIRD-TILE INCARNATION CASE


@pyuvm.test()
class ThirdTileIncarnation(FourTileTest):
    """Tile 0 pulls from tile 1 into tile 2 with the ack on tile 2, all at different incarnations; then with a
    stale table entry; then with an old READ in flight across a reset of tile 2."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 51)
        await system_setup(env)
        incarnations = [3, 5, 7, 9]
        await publish_incarnations(env, incarnations)
        initiator, holder, receiver = env.tiles[0], env.tiles[1], env.tiles[2]
        size = 600
        source = window(1) + 0x103
        data = random_bytes(rng, 0x1000)
        await fill(holder, window(1), data)
        command_line = event_line(0, 0)
        await make_state(initiator, command_line, 5)
        ack_line = event_line(2, 1)

        # a remote source with the ack on another tile than the destination is refused
        mark = len(env.network.packets)
        assert await command(initiator, command_line, size, source, window(2) + 0x407, event_line(0, 1)) == [OKAY] * 4
        await ClockCycles(env.dut.clk_i, 300)
        assert len(env.network.packets) == mark, "a refused command sent packets"
        status, logged = await error_log(initiator)
        assert status == 1 << ERR_COMMAND_REFUSED and logged[ERR_COMMAND_REFUSED].count == 1, (
            f"tile 0 ERR_STATUS {status:#x} after a refused command")
        notify = window(3) + 0x40
        word = 0x7E11_7E11

        async def pull(dest, expect_landing):
            await counter(receiver, ack_line, -size, [notify], word)
            mark = len(env.network.packets)
            assert await command(initiator, command_line, size, source, dest, ack_line) == [OKAY] * 4
            if expect_landing:
                await wait_counter(env, receiver, ack_line, 0)
            else:
                await wait_until(env, lambda: any(packet.header.opcode == OP_RDATA
                                                  for packet in env.network.packets[mark:]), 4000, "an RDATA")
            await settle(env)
            packets = env.network.packets[mark:]
            rdata = [packet for packet in packets if packet.header.opcode == OP_RDATA and packet.header.dest_tile == 2]
            assert rdata, "no RDATA reached tile 2"
            value = await counter_value(receiver, ack_line)
            landed = await read_back(receiver, dest, size)
            _, meta = await line_state(receiver, ack_line)
            assert not meta & COUNTER_STICKY, "the counter's sticky error is set"
            if expect_landing:
                assert value == 0, f"counter reads {value} after a pull that should land"
                assert landed == data[0x103 : 0x103 + size], "pulled bytes differ"
            else:
                assert value == -size, f"counter reads {value} after stale RDATAs"
                assert landed == bytes(size), "a stale RDATA wrote its bytes"
            return packets, rdata

        # right stamps
        packets, rdata = await pull(window(2) + 0x407, True)
        reads = [packet for packet in packets if packet.header.opcode == OP_READ]
        stamps = {packet.header.incarnation for packet in reads + rdata}
        assert stamps == {7}, f"READs and RDATAs of a pull into tile 2 carried incarnations {stamps}, not 7"
        assert len(notifications(env, 2, notify)) == 1

        # stale table entry on the initiator
        await set_table(initiator, 2, 6)
        before = await error_count(receiver, ERR_STALE_REPLY)
        _, rdata = await pull(window(2) + 0xA00, False)
        after = await error_count(receiver, ERR_STALE_REPLY)
        assert after - before == len(rdata), f"{after - before} stale replies logged for {len(rdata)} RDATAs"
        await set_table(initiator, 2, 7)

        # an old READ in flight while tile 2 is reset and comes back at incarnation 8
        hold = env.network.hold(lambda header: header.opcode == OP_READ and header.dest_tile == 1)
        await counter(receiver, ack_line, -size, [notify], word)
        assert await command(initiator, command_line, size, source, window(2) + 0x1200, ack_line) == [OKAY] * 4
        await ClockCycles(env.dut.clk_i, 300)
        assert hold.packets, "no READ held"
        await reset_tile(env, 2)
        await tile_regions(receiver)
        incarnations[2] = 8
        await publish_incarnations(env, incarnations)
        await counter(receiver, ack_line, -size, [notify], word)
        before = await error_count(receiver, ERR_STALE_REPLY)
        mark = len(env.network.packets)
        env.network.release(hold)
        await settle(env)
        rdata = [packet for packet in env.network.packets[mark:] if packet.header.opcode == OP_RDATA]
        after = await error_count(receiver, ERR_STALE_REPLY)
        assert rdata and {packet.header.incarnation for packet in rdata} == {7}
        assert after - before == len(rdata), f"{after - before} stale replies logged for {len(rdata)} old RDATAs"
        assert await counter_value(receiver, ack_line) == -size, "an old RDATA credited the counter"
        assert await read_back(receiver, window(2) + 0x1200, size) == bytes(size), "an old RDATA landed"

        # and the next pull lands
        await pull(window(2) + 0x1600 + 9, True)


# COMMAND ARGUMENTS AT THE SYSTEM LEVEL


@pyuvm.test()
class CommandReverseAndRestore(FourTileTest):
    """Arguments stored in reverse order fire on the size; the destination stored again right after the fire
    starts the next command and leaves the fired one as captured."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 61)
        await system_setup(env)
        agent = env.tiles[0]
        line = event_line(0, 2)
        ack = event_line(0, 3)
        await make_state(agent, line, 5)
        source = window(0) + 0x205
        data = random_bytes(rng, 256)
        await fill(agent, source, data)
        first_dest, second_dest = window(1) + 0x433, window(1) + 0x900
        first_size, second_size = 128, 96
        await counter(agent, ack, -(first_size + second_size))
        # one counter takes both, so the ACK totals are checked per line, not per transfer
        env.acks.expect_transfer("first", first_dest, first_size, data=data[:first_size])
        env.acks.expect_transfer("second", second_dest, second_size, data=data[:second_size])
        words = {0: first_size, 1: source, 2: first_dest, 3: ack}
        # ack, destination, source, size on one ID, then the destination again at once
        events = [agent.axi.init_write(line + 8 * index, words[index].to_bytes(8, "little"), awid=4, size=3,
                                       user=user(DOMAIN)) for index in (3, 2, 1, 0)]
        events.append(agent.axi.init_write(line + 16, second_dest.to_bytes(8, "little"), awid=4, size=3,
                                           user=user(DOMAIN)))
        for event in events:
            await event.wait()
            assert event.data.resp == OKAY
        state, meta = await line_state(agent, line)
        assert state == 5 and meta & 0xF == 0b0100, f"command line state {state}, flags {meta & 0xF:#x}"
        await ClockCycles(env.dut.clk_i, 400)
        assert await counter_value(agent, ack) == -second_size, "the first command did not complete alone"
        assert await read_back(env.tiles[1], second_dest, second_size) == bytes(second_size), \
            "bytes reached the destination stored after the fire before the next command fired"
        assert await command(agent, line, second_size, source, 0, ack, order=(3, 1, 0)) == [OKAY] * 3
        await wait_counter(env, agent, ack, 0)
        await settle(env)
        assert await read_back(env.tiles[1], first_dest, first_size) == data[:first_size]
        assert await read_back(env.tiles[1], second_dest, second_size) == data[:second_size]


# PROTOCOL MODEL COUNTEREXAMPLES


@pyuvm.test()
class AckAfterLeavingCounter(FourTileTest):
    """An ACK that reaches a line after it left COUNTER is dropped and logged; released at offsets around the
    state change, it either lands and notifies once or is dropped, and the line ends zero."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 71)
        await system_setup(env)
        agent = env.tiles[0]
        command_line, line = event_line(0, 4), event_line(0, 5)
        notify = window(2) + 0x380
        await make_state(agent, command_line, 5)
        await fill(agent, window(0) + 0x600, random_bytes(rng, 64))
        for offset in [None] + list(range(-6, 7, 2)):
            await counter(agent, line, -64, [notify], 0x5EED)
            hold = env.network.hold(lambda header: header.opcode == OP_ACK and not header.core
                                    and header.dest_tile == 0)
            assert await command(agent, command_line, 64, window(0) + 0x600, window(1) + 0x600, line) == [OKAY] * 4
            await wait_until(env, lambda: hold.packets, 2000, "the transfer's ACK")
            await ClockCycles(env.dut.clk_i, 20)
            dropped = await error_count(agent, ERR_REPLY_DROPPED)
            seen = len(notifications(env, 0, notify))
            if offset is None:
                assert await agent.store_word(line | ALIAS, ST_SCRATCHPAD) == OKAY
                env.network.release(hold)
            else:
                leave = agent.axi.init_write(line | ALIAS, ST_SCRATCHPAD.to_bytes(8, "little"), awid=2, size=3,
                                             user=user(DOMAIN))
                await ClockCycles(env.dut.clk_i, max(0, offset + 6))
                env.network.release(hold)
                await leave.wait()
                assert leave.data.resp == OKAY
            await settle(env)
            fired = len(notifications(env, 0, notify)) - seen
            dropped = await error_count(agent, ERR_REPLY_DROPPED) - dropped
            state, _ = await line_state(agent, line)
            assert state == ST_SCRATCHPAD
            assert await read_back(agent, line, 64) == bytes(64), "the line is not zero after leaving COUNTER"
            assert (fired, dropped) in ((1, 0), (0, 1)), (
                f"offset {offset}: {fired} notifications and {dropped} dropped ACKs")
            if offset is None:
                assert (fired, dropped) == (0, 1), "an ACK held until after the state change was not dropped"
            await make_state(agent, line, ST_COUNTER)


@pyuvm.test()
class NotificationLostToReset(FourTileTest):
    """A notification to tile 1 waits in the network while tile 1 is reset: it is discarded and not sent
    again, and the next crossing notifies."""

    async def body(self):
        env = self.env
        await system_setup(env)
        agent, victim = env.tiles[2], env.tiles[1]
        line = event_line(2, 1)
        notify = window(1) + 0x100
        word = 0x0B5E_55ED
        await counter(agent, line, -8, [notify], word)
        hold = env.network.hold(lambda header: header.opcode == OP_WRITE and header.target == notify)
        assert await agent.store_word(line, 8) == OKAY
        await wait_until(env, lambda: hold.packets, 2000, "the notification")
        await reset_tile(env, 1)
        assert hold.packets == [] and len(notifications(env, 2, notify)) == 1
        env.network.release(hold)
        await tile_regions(victim)
        await set_incarnation(victim, 1)
        for other in (0, 2, 3):
            await set_table(env.tiles[other], 1, 1)
        await ClockCycles(env.dut.clk_i, 2000)
        assert len(notifications(env, 2, notify)) == 1, "a notification lost to a reset was sent again"
        assert await read_back(victim, notify, 8) == bytes(8)
        await counter(agent, line, -8, [notify], word)
        assert await agent.store_word(line, 8) == OKAY
        await settle(env)
        sent = notifications(env, 2, notify)
        assert len(sent) == 2 and len(delivered(sent)) == 1
        assert await read_back(victim, notify, 8) == word.to_bytes(8, "little")


@pyuvm.test()
class StaleIncarnationEntry(FourTileTest):
    """Tile 0 is reset and comes back at incarnation 2. Until tile 1 refreshes its entry, the ACKs of its
    writes to tile 0 carry the old stamp and are dropped at tile 0; after the refresh they land."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 81)
        await system_setup(env)
        await publish_incarnations(env, [1, 1, 1, 1])
        reset, writer = env.tiles[0], env.tiles[1]
        await reset_tile(env, 0)
        await tile_regions(reset)
        await set_incarnation(reset, 2)
        ack = event_line(0, 1)
        await counter(reset, ack, -64)
        line = event_line(1, 0)
        await make_state(writer, line, 5)
        data = random_bytes(rng, 64)
        await fill(writer, window(1) + 0x300, data)
        before = await error_count(reset, ERR_STALE_REPLY)
        assert await command(writer, line, 64, window(1) + 0x300, window(0) + 0x300, ack) == [OKAY] * 4
        await settle(env)
        assert await read_back(reset, window(0) + 0x300, 64) == data, "the WRITE itself must land"
        assert await error_count(reset, ERR_STALE_REPLY) - before == 1
        assert await counter_value(reset, ack) == -64, "an ACK with the old stamp was credited"
        await set_table(writer, 0, 2)
        assert await command(writer, line, 64, window(1) + 0x300, window(0) + 0x340, ack) == [OKAY] * 4
        await wait_counter(env, reset, ack, 0)
        assert await error_count(reset, ERR_STALE_REPLY) - before == 1


# A SENDER RESET INSIDE A PACKET


@pyuvm.test()
class SenderResetMidPacket(FourTileTest):
    """Tile 0 is reset after the head and three data flits of a 256-byte WRITE: the network closes the packet
    with a poisoned tail, tile 1 logs poison and answers a failure ACK to the counter on tile 2, and serves the
    next packet."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 91)
        await system_setup(env)
        sender, receiver, keeper = env.tiles[0], env.tiles[1], env.tiles[2]
        ack = event_line(2, 1)
        await counter(keeper, ack, -1024)
        line = event_line(0, 0)
        await make_state(sender, line, 5)
        await fill(sender, window(0) + 0x400, random_bytes(rng, 1024))
        link = env.network.links[0]

        async def cut():
            while True:
                await RisingEdge(env.dut.clk_i)
                packet = link.open[0]
                if packet is not None and len(packet.flits) >= 4:
                    sender.pin("rst_ni").value = 0
                    return packet

        watcher = cocotb.start_soon(cut())
        assert await command(sender, line, 1024, window(0) + 0x400, window(1) + 0x800, ack) == [OKAY] * 4
        packet = await watcher
        await ClockCycles(env.dut.clk_i, 5)
        sender.pin("rst_ni").value = 1
        sender.reference.reset()
        await env.wait_open([0])
        await settle(env)
        assert packet.closed_by_reset and packet.flits[-1].poison and packet.flits[-1].tail
        data_flits = len(packet.flits) - 2
        assert 3 <= data_flits <= 4, f"the cut packet carried {data_flits} data flits"
        status, logged = await error_log(receiver)
        assert status == 1 << ERR_POISON and logged[ERR_POISON].count == 1, f"tile 1 ERR_STATUS {status:#x}"
        failures = [reply for reply in env.network.packets
                    if reply.source == 1 and reply.header.opcode == OP_ACK and reply.header.dest_tile == 2]
        assert len(failures) == 1 and failures[0].header.failure, "the cut WRITE was not answered by one failure ACK"
        assert failures[0].header.nbytes == 256
        assert await counter_value(keeper, ack) == -1024, "a cut WRITE credited bytes"
        _, meta = await line_state(keeper, ack)
        assert meta & COUNTER_STICKY, "the failure ACK did not set the counter's sticky error"
        data = random_bytes(rng, 64)
        assert await env.tiles[3].write(window(1) + 0x40, data) == OKAY
        assert await read_back(receiver, window(1) + 0x40, 64) == data
        # the failure ACK of the cut packet is expected here
        env.acks.clear()


# FAILED TRANSFERS


@pyuvm.test()
class TransfersIntoClosedRegions(FourTileTest):
    """A pull from a region closed to packets and a push into one: failure replies, nothing written, nothing
    credited, the counters' sticky errors set, and the refusals logged at the closed tile."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 101)
        await system_setup(env, guarded=(1,))
        agent, closed = env.tiles[0], env.tiles[1]
        lines = [event_line(0, index) for index in range(4)]
        await fill(agent, window(0) + 0x300, random_bytes(rng, 300))
        for index in (0, 2):
            await make_state(agent, lines[index], 5)
        await counter(agent, lines[1], -300)
        await counter(agent, lines[3], -300)
        guarded = window(1) + GUARDED_OFFSET
        pull = command(agent, lines[0], 300, guarded + 0x10, window(0) + 0x1000 + 7, lines[1], ident=1)
        push = command(agent, lines[2], 300, window(0) + 0x300, guarded + 0x180, lines[3], ident=2)
        answers = await everywhere(pull, push)
        assert all(resp == OKAY for answer in answers for resp in answer)
        await settle(env, 400)
        for line in (lines[1], lines[3]):
            assert await counter_value(agent, line) == -300, "a failed transfer credited bytes"
            _, meta = await line_state(agent, line)
            assert meta & COUNTER_STICKY, f"counter {line:#x} has no sticky error after failure replies"
        assert await read_back(agent, window(0) + 0x1000 + 7, 300) == bytes(300), "a failure RDATA wrote bytes"
        assert await read_back(closed, guarded, 1024) == bytes(1024), "a denied WRITE changed the closed region"
        replies = [packet for packet in env.network.packets if packet.source == 1 and packet.cls == 1]
        assert replies and all(packet.header.failure and packet.header.error for packet in replies), \
            "a reply from the closed region was not a failure with the error flag"
        status, logged = await error_log(closed)
        requests = [packet for packet in env.network.packets if packet.source == 0 and packet.cls == 0]
        assert status == 1 << ERR_REMOTE_ACCESS and logged[ERR_REMOTE_ACCESS].count == len(requests), (
            f"tile 1 logged {logged.get(ERR_REMOTE_ACCESS)} for {len(requests)} refused requests")
        # failure replies are what this test expects
        env.acks.clear()


# REMOTE ORDER ON ONE LINE


@pyuvm.test()
class RemoteSameLineOrder(FourTileTest):
    """Back-to-back remote stores and loads of one line with several IDs over a reordering network: each load
    returns the store issued last before it, and the line ends with the last store."""

    jitter = 24

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 111)
        await system_setup(env)
        agent = env.tiles[0]
        addr = window(1) + 0x240
        marks = (len(agent.monitor.aw), len(agent.monitor.ar))
        issued = []
        for index in range(24):
            ident = rng.randrange(8)
            if rng.random() < 0.6:
                value = rng.randrange(1 << 64)
                event = agent.axi.init_write(addr, value.to_bytes(8, "little"), awid=ident, size=3, user=user(DOMAIN))
                issued.append(("store", value, event))
            else:
                event = agent.axi.init_read(addr, 8, arid=ident, size=3, user=user(DOMAIN))
                issued.append(("load", None, event))
            await ClockCycles(env.dut.clk_i, rng.randrange(0, 3))
        for _, _, event in issued:
            await event.wait()
        # issue order: address handshakes, a write first when both come in one cycle
        stores = [(cycle, 0) for cycle, _, address in agent.monitor.aw[marks[0]:] if address == addr]
        loads = [(cycle, 1) for cycle, _, address in agent.monitor.ar[marks[1]:] if address == addr]
        store_values = [value for kind, value, _ in issued if kind == "store"]
        load_events = [event for kind, _, event in issued if kind == "load"]
        assert len(stores) == len(store_values) and len(loads) == len(load_events)
        last = 0
        seen_stores = 0
        seen_loads = 0
        for _, kind in sorted(stores + loads):
            if kind == 0:
                last = store_values[seen_stores]
                seen_stores += 1
            else:
                answer = load_events[seen_loads].data
                seen_loads += 1
                assert answer.resp == OKAY
                got = int.from_bytes(answer.data, "little")
                assert got == last, f"load {seen_loads} returned {got:#x}, the last store before it wrote {last:#x}"
        assert seen_loads >= 3 and seen_stores >= 3, f"only {seen_loads} loads and {seen_stores} stores met"
        for kind, _, event in issued:
            if kind == "store":
                assert event.data.resp == OKAY
        assert int.from_bytes(await read_back(env.tiles[1], addr, 8), "little") == last, "the line does not hold " \
            "the last store"


# LEAVING COUNTER WHILE THE OUTPUT IS FULL


@pyuvm.test()
class CounterLeaveWithFullTable(FourTileTest):
    """Tile 0's output gets no credit while 64 transfers wait in its table. A counter crosses zero and its
    line is at once made SCRATCHPAD: once credits flow, the notification leaves exactly once with the
    line's word, the store completes, the line reads zero and every transfer lands."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 121)
        await system_setup(env)
        agent, keeper = env.tiles[0], env.tiles[2]
        data = random_bytes(rng, 64)
        await fill(agent, window(0) + 0x40, data)
        ack = event_line(2, 0)
        await counter(keeper, ack, -64 * 64)
        line = window(0) + 0x1F00
        notify = window(2) + 0x500
        word = 0x1EAF_C0DE_0000_0001
        await counter(agent, line, -8, [notify], word)
        link = env.network.links[0]
        link.blocked = True
        for index in range(64):
            command_line = event_line(0, index)
            await make_state(agent, command_line, 5)
            assert await command(agent, command_line, 64, window(0) + 0x40, window(1) + 64 * index, ack) == [OKAY] * 4
            env.tiles[1].reference.write(window(1) + 64 * index, data)
        assert await agent.store_word(line, 8) == OKAY
        leave = agent.axi.init_write(line | ALIAS, ST_SCRATCHPAD.to_bytes(8, "little"), awid=6, size=3,
                                     user=user(DOMAIN))
        await ClockCycles(env.dut.clk_i, 400)
        env.log.info("state change %s while the notification could not leave",
                     "answered" if leave.is_set() else "waited")
        assert not notifications(env, 0, notify), "a notification left without a credit"
        link.blocked = False
        await leave.wait()
        assert leave.data.resp == OKAY
        await wait_counter(env, keeper, ack, 0)
        await settle(env)
        sent = notifications(env, 0, notify)
        assert len(sent) == 1, f"{len(sent)} notifications for one crossing"
        assert await read_back(keeper, notify, 8) == word.to_bytes(8, "little")
        state, _ = await line_state(agent, line)
        assert state == ST_SCRATCHPAD and await read_back(agent, line, 64) == bytes(64)
        landed = await read_back(env.tiles[1], window(1), 64 * 64)
        assert landed == data * 64, "a transfer of the full table did not land"


# MALFORMED AND POISONED PACKETS AT THE LINK


def write_flits(target, payload, ack=0, dest=1, source=0, **fields):
    header = Header(dest_tile=dest, source_tile=source, opcode=OP_WRITE, length=len(payload) - 1, domain=DOMAIN,
                    target=target, ack_addr=ack, **fields)
    return make_packet(header, payload)


async def link_setup(env, salt, acked):
    """Tile 1 receives testbench packets whose ACKs go to a counter on tile 0 that expects acked bytes."""
    rng = random.Random(env.seed + salt)
    await system_setup(env)
    ack = event_line(0, 1)
    await counter(env.tiles[0], ack, -acked)
    return rng, env.tiles[1], ack


def retail(flits, count):
    """The packet's first count flits, the last of them carrying the tail."""
    flits = [Flit(flit.cls, flit.head, 0, flit.poison, flit.data) for flit in flits[:count]]
    flits[-1].tail = 1
    return flits


@pyuvm.test()
class MalformedAndPoisonedPackets(FourTileTest):
    """Malformed packets of every kind the specification lists, then poisoned ones, are sent to tile 1: each
    is drained, logged once and answered as specified, nothing is written, and a good WRITE lands after."""

    async def body(self):
        env = self.env
        rng, receiver, ack = await link_setup(env, 131, 64)
        base = window(1) + 0x800

        def area(index):
            return base + 0x100 * index

        good = write_flits(area(0), random_bytes(rng, 64), ack=ack)
        unknown = write_flits(area(1), random_bytes(rng, 32))
        unknown[0].data = Header.unpack(unknown[0].data).pack() | 5 << 14
        wrong_class = [Flit(0, 1, 1, 0, Header(dest_tile=1, source_tile=0, opcode=OP_ACK, length=63,
                                               domain=DOMAIN, target=ack).pack())]
        malformed = {
            "unknown opcode": unknown,
            "ACK in the request class": wrong_class,
            "dest_tile of another tile": write_flits(window(2) + 0x100, random_bytes(rng, 32), dest=2),
            "payload across 256 bytes": write_flits(area(2) + 0xF0, random_bytes(rng, 32)),
            "target outside the window": write_flits(window(2) + 0x100, random_bytes(rng, 32)),
            "ack address outside the windows": write_flits(area(3), random_bytes(rng, 32), ack=0x1000),
            "early tail": retail(write_flits(area(4), random_bytes(rng, 64)), 2),
            "late tail": write_flits(area(5), random_bytes(rng, 32)) + [Flit(0, 0, 1, 0, 0)],
            "READ returning outside the windows": make_packet(Header(
                dest_tile=1, source_tile=0, opcode=OP_READ, length=31, domain=DOMAIN, target=area(6),
                return_addr=0x2000)),
            "failure RDATA with one of two data flits": retail(make_packet(Header(
                dest_tile=1, source_tile=0, opcode=OP_RDATA, length=63, domain=DOMAIN, target=area(9),
                failure=1, error=1), bytes(64)), 2),
        }
        malformed["late tail"][-2].tail = 0
        poisoned_head = write_flits(area(7), random_bytes(rng, 32), ack=ack)
        poisoned_head[0].poison = 1
        poisoned_data = write_flits(area(8), random_bytes(rng, 64), ack=ack)
        poisoned_data[2].poison = 1

        async def deliver(name, flits):
            env.log.info("sending the %s packet", name)
            packet = env.network.inject(flits, dest=1)
            await wait_until(env, lambda: packet.delivered, 500, f"delivery of the {name} packet")
            await ClockCycles(env.dut.clk_i, 60)

        mark = len(env.network.packets)
        for name, flits in malformed.items():
            before = await error_count(receiver, ERR_MALFORMED)
            await deliver(name, flits)
            after = await error_count(receiver, ERR_MALFORMED)
            assert after - before == 1, f"the {name} packet was logged {after - before} times as malformed"
        replies = [packet for packet in env.network.packets[mark:] if not packet.injected]
        assert not replies, f"malformed packets were answered: {[str(packet) for packet in replies]}"
        for name, flits in (("poisoned head", poisoned_head), ("poisoned data flit", poisoned_data)):
            await deliver(name, flits)
        await deliver("good", good)
        await settle(env)
        status, logged = await error_log(receiver)
        assert status == (1 << ERR_MALFORMED) | (1 << ERR_POISON), f"tile 1 ERR_STATUS {status:#x}"
        assert logged[ERR_POISON].count == 2, f"{logged[ERR_POISON].count} poisoned packets logged, not 2"
        replies = [packet.header for packet in env.network.packets[mark:] if not packet.injected]
        assert [(reply.opcode, reply.dest_tile, reply.failure, reply.nbytes) for reply in replies] == [
            (OP_ACK, 0, 1, 64), (OP_ACK, 0, 0, 64)], f"replies {[str(reply) for reply in replies]}"
        assert await counter_value(env.tiles[0], ack) == 0
        assert await read_back(receiver, area(0), 64) == good_payload(good)
        for index in (1, 2, 3, 4, 5, 6, 7, 9):
            assert await read_back(receiver, area(index), 0x100) == bytes(0x100), (
                f"a malformed or poisoned packet wrote bytes at {area(index):#x}")
        # the failure ACK of the poisoned WRITE is expected here
        env.acks.clear()


def good_payload(flits):
    header = Header.unpack(flits[0].data)
    return payload_bytes(header.target, header.nbytes, flits[1:])[0]


@pyuvm.test()
class LinkFramingErrors(FourTileTest):
    """A flit without a head where a head is expected is drained and logged once as malformed; a flit with the
    head bit inside an open packet is data, so that packet lands; the next packet is served."""

    async def body(self):
        env = self.env
        rng, receiver, ack = await link_setup(env, 141, 128)
        headless = [Flit(0, 0, 0, 0, rng.getrandbits(256)), Flit(0, 0, 1, 0, rng.getrandbits(256))]
        inner = write_flits(window(1) + 0x900, random_bytes(rng, 64), ack=ack)
        inner[2].head = 1
        good = write_flits(window(1) + 0xA00, random_bytes(rng, 64), ack=ack)
        for flits in (headless, inner, good):
            packet = env.network.inject(flits, dest=1)
            await wait_until(env, lambda: packet.delivered, 500, "a delivery")
            await ClockCycles(env.dut.clk_i, 60)
        await settle(env)
        status, logged = await error_log(receiver)
        assert status == 1 << ERR_MALFORMED and logged[ERR_MALFORMED].count == 1, f"tile 1 ERR_STATUS {status:#x}"
        assert await read_back(receiver, window(1) + 0x900, 64) == good_payload(inner)
        assert await read_back(receiver, window(1) + 0xA00, 64) == good_payload(good)
        assert await counter_value(env.tiles[0], ack) == 0
        # the ACKs answer testbench WRITEs, which the scoreboard does not count
        env.acks.clear()
