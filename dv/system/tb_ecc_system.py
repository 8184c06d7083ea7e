"""Four-tile ECC tests: bit flips planted in one tile's RAM models, carried by transfers to another tile."""

import random

import pyuvm
from cocotb.triggers import ClockCycles

from dv.common.ram_inject import RamInjector
from dv.model.params import ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_POISON, REQ_NI_IN, REQ_NI_OUT
from dv.net.packet import FLIT_BYTES, OP_ACK, OP_RDATA, OP_WRITE, window

from .env import SETS, FourTileTest
from .software import (
    COUNTER_STICKY,
    DATA_WAY,
    DOMAIN,
    ST_COMMAND,
    ST_COUNTER,
    clear_errors,
    command,
    counter,
    counter_value,
    error_log,
    event_line,
    fill,
    line_state,
    make_state,
    read_back,
    source_word,
    wait_counter,
)
from .tb_network_paths import settle, system_setup


def sent_writes(env, mark, source, dest):
    """WRITEs a tile sent to another since mark, in target order."""
    packets = [packet for packet in env.network.packets[mark:]
               if not packet.injected and packet.source == source and packet.header.opcode == OP_WRITE
               and packet.header.dest_tile == dest]
    return sorted(packets, key=lambda packet: packet.header.target)


def acks_to(env, mark, tile, line):
    return [packet.header for packet in env.network.packets[mark:]
            if not packet.injected and packet.header.opcode == OP_ACK and packet.header.dest_tile == tile
            and packet.header.target == line]


@pyuvm.test()
class EccRdmaBetweenTiles(FourTileTest):
    """TOP-ECC-RDMA between tiles 0 and 1: a correctable word in a source row crosses corrected and is logged
    by tile 0; an uncorrectable word poisons exactly the data flit that holds its row, tile 1 logs the
    poisoned WRITE and answers a failure ACK, and tile 0's counter stops short of zero with its sticky error
    set. Tile 1's pull from a row of tile 0 with an uncorrectable word gets that flit poisoned and credits
    nothing for its RDATA."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 701)
        await system_setup(env)
        sender, receiver = env.tiles[0], env.tiles[1]
        ram = RamInjector(env.dut.u_tile0, SETS)
        size = 512
        source = window(0) + 0x400
        dest = window(1) + 0x1000
        data = bytes(rng.randrange(256) for _ in range(size))
        await fill(sender, source, data)
        lines = [event_line(0, index) for index in range(4)]
        for clean_line, flag_line in ((lines[0], lines[1]), (lines[2], lines[3])):
            await make_state(sender, clean_line, ST_COMMAND)
            await counter(sender, flag_line, -size)
        await ClockCycles(env.dut.clk_i, 20)

        # One flipped bit in a row of the first packet: the bytes land as stored, the counter reaches zero
        single = source + 0x60
        flipped = [64 * 1 + rng.randrange(64)]
        ram.flip_row(single, DATA_WAY, flipped)
        await ClockCycles(env.dut.clk_i, 1)
        await clear_errors(sender)
        mark = len(env.network.packets)
        env.acks.expect_transfer("corrected", dest, size, ack=lines[1], data=data)
        await command(sender, lines[0], size, source, dest, lines[1])
        await wait_counter(env, sender, lines[1], 0)
        await settle(env)
        assert not any(packet.poisoned for packet in sent_writes(env, mark, 0, 1)), "a flit left poisoned"
        assert await read_back(receiver, dest, size) == data, "bytes differ at the destination"
        status, logged = await error_log(sender)
        assert status == 1 << ERR_ECC_CORRECTED, f"tile 0 ERR_STATUS {status:#x} after a corrected source word"
        entry = logged[ERR_ECC_CORRECTED]
        assert entry.count >= 1, "corrected source word not logged"
        assert entry.addr == ram.ram_location(single, DATA_WAY, 1), f"corrected word logged at {entry.addr:#x}"
        assert entry.source == source_word(REQ_NI_OUT, 0, DOMAIN), f"corrected word source {entry.source:#x}"
        status, _ = await error_log(receiver)
        assert status == 0, f"tile 1 ERR_STATUS {status:#x} after a clean transfer"

        # Two flipped bits in word 2 of the row at offset 0x120: the second packet's second data flit. The
        # corrected row is put back first, as reads do not rewrite it.
        ram.flip_row(single, DATA_WAY, flipped)
        bad = source + 0x120
        ram.flip_word(bad, DATA_WAY, 2, 2)
        await ClockCycles(env.dut.clk_i, 1)
        assert ram.judge_row(ram.read_row(bad, DATA_WAY))[2] == "uncorrectable"
        await clear_errors(sender)
        await clear_errors(receiver)
        mark = len(env.network.packets)
        await command(sender, lines[2], size, source, dest + size, lines[3])
        await wait_counter(env, sender, lines[3], -size + 256, limit=8000)
        await settle(env)
        assert await counter_value(sender, lines[3]) == -size + 256, "counter moved on the failure ACK"
        state, meta = await line_state(sender, lines[3])
        assert state == ST_COUNTER and meta & COUNTER_STICKY, f"sticky error not set, state {state} meta {meta:#x}"

        writes = sent_writes(env, mark, 0, 1)
        assert sum(packet.header.nbytes for packet in writes) == size, "transfer bytes sent"
        for packet in writes:
            target = packet.header.target
            poisoned = [index for index, flit in enumerate(packet.flits[1:]) if flit.poison]
            expected = [(bad - bad % FLIT_BYTES - source - (target - dest - size)) // FLIT_BYTES] \
                if target - dest - size <= bad - source < target - dest - size + packet.header.nbytes else []
            assert packet.flits[0].poison == 0, "a head flit left poisoned"
            assert poisoned == expected, f"packet to {target:#x}: data flits {poisoned} poisoned, {expected} expected"
        replies = acks_to(env, mark, 0, lines[3])
        assert sorted((reply.failure, reply.nbytes) for reply in replies) == [(0, 256), (1, 256)], (
            f"acknowledgments {[str(reply) for reply in replies]}")

        status, logged = await error_log(sender)
        assert status == 1 << ERR_ECC_UNCORRECTED, f"tile 0 ERR_STATUS {status:#x}"
        entry = logged[ERR_ECC_UNCORRECTED]
        assert entry.count == 1, f"uncorrectable source word logged {entry.count} times"
        assert entry.addr == ram.ram_location(bad, DATA_WAY, 2), f"uncorrectable word logged at {entry.addr:#x}"
        assert entry.source == source_word(REQ_NI_OUT, 0, DOMAIN), f"uncorrectable word source {entry.source:#x}"
        status, logged = await error_log(receiver)
        assert status == 1 << ERR_POISON and logged[ERR_POISON].count == 1, f"tile 1 ERR_STATUS {status:#x}"
        assert await read_back(receiver, dest + size, 256) == data[:256], "the clean packet did not land"

        # Tile 1 pulls a fresh copy of the bytes from tile 0 with an uncorrectable word in its row 0x60: tile 0
        # answers the READ with that row's flit poisoned, and tile 1 credits nothing for that RDATA. The bad
        # word lies in tile 0, whose RAM models the flat tile of the bench exposes.
        copy = source + 0x1000
        await fill(sender, copy, data)
        pulled = copy + 0x60
        ram.flip_word(pulled, DATA_WAY, 1, 2)
        await ClockCycles(env.dut.clk_i, 1)
        await clear_errors(sender)
        await clear_errors(receiver)
        pull_lines = [event_line(1, index) for index in range(2)]
        await make_state(receiver, pull_lines[0], ST_COMMAND)
        await counter(receiver, pull_lines[1], -size)
        mark = len(env.network.packets)
        landing = dest + 0x1000
        await command(receiver, pull_lines[0], size, copy, landing, pull_lines[1])
        await wait_counter(env, receiver, pull_lines[1], -256, limit=8000)
        await settle(env)
        assert await counter_value(receiver, pull_lines[1]) == -256, "counter credited for a poisoned RDATA"
        state, meta = await line_state(receiver, pull_lines[1])
        assert state == ST_COUNTER and meta & COUNTER_STICKY, "sticky error not set after a poisoned RDATA"
        rdatas = sorted((packet for packet in env.network.packets[mark:]
                         if not packet.injected and packet.source == 0 and packet.header.opcode == OP_RDATA),
                        key=lambda packet: packet.header.target)
        assert sum(packet.header.nbytes for packet in rdatas) == size, "pulled bytes sent"
        for packet in rdatas:
            offset = packet.header.target - landing
            poisoned = [index for index, flit in enumerate(packet.flits[1:]) if flit.poison]
            expected = [(pulled - copy - offset) // FLIT_BYTES] if offset <= pulled - copy < offset + 256 else []
            assert poisoned == expected, f"RDATA to {packet.header.target:#x}: data flits {poisoned} poisoned"
        status, logged = await error_log(sender)
        assert status == 1 << ERR_ECC_UNCORRECTED, f"tile 0 ERR_STATUS {status:#x}"
        entry = logged[ERR_ECC_UNCORRECTED]
        assert (entry.count, entry.addr) == (1, ram.ram_location(pulled, DATA_WAY, 1)), (
            f"tile 0 logged the bad word {entry.count} times, first at {entry.addr:#x}")
        pull_source = entry.source
        status, logged = await error_log(receiver)
        assert status == 1 << ERR_POISON and logged[ERR_POISON].count == 1, f"tile 1 ERR_STATUS {status:#x}"
        assert await read_back(receiver, landing + 256, 256) == data[256:], "the clean RDATA did not land"
        # the failure ACK is the expected outcome here
        env.acks.clear()
        # the end-of-test checks run here too, so that they are not skipped when the last check fails
        env.check()
        # the log's source of a packet's error names the packet's source tile
        assert pull_source == source_word(REQ_NI_IN, 1, DOMAIN), f"tile 0 reported the READ's bad word by {pull_source:#x}"
