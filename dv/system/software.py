"""Register and event-line sequences that software runs on the four tiles, as the specification describes them."""

from dataclasses import dataclass

from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.params import NUM_ERR_CLASSES
from dv.net.packet import OP_ACK, OP_WRITE, Header, make_packet, window

from .env import ALIAS, NUM_TILES, WAY_BYTES, WAY_LOG2, WatchdogExpired

DOMAIN = 3
OKAY = 0
SLVERR = 2
ST_SCRATCHPAD = 4
ST_COMMAND = 5
ST_COUNTER = 6
COUNTER_STICKY = 1 << 6
MASK64 = (1 << 64) - 1

# Region table indices used by the system tests
DATA_INDEX = 0
EVENT_INDEX = 1
GUARDED_INDEX = 2
WINDOW_INDEX = 8  # plus the tile whose window the entry opens

# Ways of the regions; way 0 stays cache
DATA_WAY = 1
EVENT_WAY = 2
GUARDED_WAY = 3
EVENT_OFFSET = WAY_BYTES  # event region follows the data region in the window
EVENT_LOG2 = 12
GUARDED_OFFSET = 2 * WAY_BYTES
GUARDED_LOG2 = 10

def source_word(requester, tile, domain):
    return (requester << 11) | (tile << 4) | domain


# ERROR LOG


@dataclass
class LoggedError:
    count: int
    addr: int
    source: int


async def error_log(agent):
    """ERR_STATUS and, per class, count, first address and source."""
    status = await agent.read_reg(reg.ERR_STATUS)
    classes = {}
    for cls in range(NUM_ERR_CLASSES):
        count = await agent.read_reg(reg.err_count(cls))
        if count or status >> cls & 1:
            low = await agent.read_reg(reg.err_addr_lo(cls))
            high = await agent.read_reg(reg.err_addr_hi(cls))
            classes[cls] = LoggedError(count, (high << 32) | low, await agent.read_reg(reg.err_source(cls)))
    return status, classes


async def error_count(agent, cls):
    return await agent.read_reg(reg.err_count(cls))


async def clear_errors(agent):
    await agent.write_reg(reg.ERR_STATUS, (1 << NUM_ERR_CLASSES) - 1)
    for cls in range(NUM_ERR_CLASSES):
        await agent.write_reg(reg.err_count(cls), 0)


# INCARNATIONS


async def set_incarnation(agent, value):
    await agent.write_reg(reg.INCARNATION, value)


async def set_table(agent, tile, value):
    await agent.write_reg(reg.INC_TABLE_INDEX, tile)
    await agent.write_reg(reg.INC_TABLE_DATA, value)


async def read_table(agent, tile):
    await agent.write_reg(reg.INC_TABLE_INDEX, tile)
    return await agent.read_reg(reg.INC_TABLE_DATA)


async def publish_incarnations(env, incarnations, tiles=None):
    """Every tile's INCARNATION and, on every tile, the table entries of the others."""
    tiles = range(NUM_TILES) if tiles is None else tiles
    for agent in env.tiles:
        if agent.tile in tiles:
            await set_incarnation(agent, incarnations[agent.tile])
        for other in range(NUM_TILES):
            if other != agent.tile:
                await set_table(agent, other, incarnations[other])


# REGIONS


async def tile_regions(agent, guarded=False):
    """Data region (way 1), event region (way 2), an optional region closed to packets (way 3), and windows
    of the other tiles; returns the data region's base."""
    base = await agent.scratchpad(DATA_INDEX, 0, WAY_LOG2, DATA_WAY, DOMAIN)
    await agent.scratchpad(EVENT_INDEX, EVENT_OFFSET, EVENT_LOG2, EVENT_WAY, DOMAIN)
    if guarded:
        await agent.scratchpad(GUARDED_INDEX, GUARDED_OFFSET, GUARDED_LOG2, GUARDED_WAY, DOMAIN, remote=(0, 0))
    for other in range(NUM_TILES):
        if other != agent.tile:
            await agent.noncacheable(WINDOW_INDEX + other, window(other), 32, DOMAIN)
    return base


def event_line(tile, index):
    """Address of line index of a tile's event region."""
    return window(tile) + EVENT_OFFSET + 64 * index


# EVENT LINES


async def make_state(agent, line, state):
    resp = await agent.store_word(line | ALIAS, state)
    assert resp == OKAY, f"tile {agent.tile}: control alias store of state {state} to {line:#x} answered {resp}"


async def line_state(agent, line):
    word, resp = await agent.load_word(line | ALIAS)
    assert resp == OKAY, f"tile {agent.tile}: control alias load of {line:#x} answered {resp}"
    tag_bits = agent_tag_bits()
    return word >> tag_bits & 0x7, word & ((1 << tag_bits) - 1)


def agent_tag_bits():
    """Metadata width at the control alias: 24 bits at full size, 26 at the layout size."""
    return 26 if WAY_BYTES < 32 * 1024 else 24


async def counter(agent, line, value, notify=(), word=0):
    """A counter line with its value (through the set word), notification word and addresses."""
    state, _ = await line_state(agent, line)
    if state != ST_COUNTER:
        await make_state(agent, line, ST_COUNTER)
    for index in range(4):
        address = notify[index] if index < len(notify) else 0
        assert await agent.store_word(line + 32 + 8 * index, address) == OKAY
    assert await agent.store_word(line + 16, word) == OKAY
    assert await agent.store_word(line + 8, value) == OKAY


async def counter_value(agent, line):
    value, resp = await agent.load_word(line)
    assert resp == OKAY, f"tile {agent.tile}: load of counter {line:#x} answered {resp}"
    return value - (1 << 64) if value >> 63 else value


async def command(agent, line, size, source, dest, ack, order=(0, 1, 2, 3), ident=0):
    """Stores the four arguments in the order given, each as one 8-byte beat; returns the responses."""
    words = [size, source, dest, ack]
    answers = []
    for index in order:
        answers.append(await agent.store_word(line + 8 * index, words[index], ident=ident))
    return answers


async def wait_counter(env, agent, line, expected, limit=40000, every=64):
    value = None
    for _ in range(limit // every):
        value = await counter_value(agent, line)
        if value == expected:
            return value
        await ClockCycles(env.dut.clk_i, every)
    raise WatchdogExpired(f"tile {agent.tile} counter {line:#x} reads {value}, not {expected}, after {limit} cycles")


async def wait_until(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return env.cycle
        await RisingEdge(env.dut.clk_i)
    raise WatchdogExpired(f"{what} not seen in {limit} cycles")


async def fill(agent, addr, data):
    for offset in range(0, len(data), 4096):
        chunk = data[offset : offset + 4096]
        assert await agent.write(addr + offset, chunk) == OKAY
        agent.reference.write(addr + offset, chunk)


async def read_back(agent, addr, nbytes):
    data, resp = await agent.read(addr, nbytes)
    assert resp == OKAY, f"tile {agent.tile}: read of {addr:#x} answered {resp}"
    return bytes(data)


# RESET AS SOFTWARE RUNS IT


async def reset_tile(env, tile, cycles=5):
    agent = env.tiles[tile]
    agent.pin("rst_ni").value = 0
    await ClockCycles(env.dut.clk_i, cycles)
    agent.pin("rst_ni").value = 1
    agent.reference.reset()
    await env.wait_open([tile])


# TESTBENCH PACKETS


def ack_packet(dest, source, target, nbytes, incarnation, domain=DOMAIN, failure=False):
    header = Header(dest_tile=dest, source_tile=source, opcode=OP_ACK, length=nbytes - 1, domain=domain,
                    target=target, incarnation=incarnation, failure=int(failure), error=int(failure))
    return make_packet(header)


def notifications(env, source, target):
    """WRITEs a tile sent to one notification address."""
    return [packet for packet in env.network.packets
            if not packet.injected and packet.source == source and packet.flits[0].head
            and packet.header.opcode == OP_WRITE and not packet.header.core and not packet.header.ack_addr
            and packet.header.target == target]


def delivered(packets):
    return [packet for packet in packets if packet.delivered and not packet.dropped]
