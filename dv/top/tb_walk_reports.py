import random

import pyuvm

from dv.common.ram_inject import RamInjector
from dv.model.params import ERR_ECC_UNCORRECTED, LINE_BYTES, OKAY, SLVERR, ST_COMMAND, ST_INVALID, ST_SCRATCHPAD
from dv.model.tile import region_for

from .env import SETS, window
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2
from .tb_slot_drops import SlotDropTest

ROUNDS = 20
OWN_SPAN_LOG2 = 31  # the own window below the alias
PRIOR_STATES = ("zeroed", "data", "counter", "command")


def random_region(rng, way, sets_of=None):
    """A scratchpad region of the way anywhere legal in the own window, aligned to its size. With sets_of,
    the region's sets include that line's set."""
    size_log2 = rng.randint(10, WAY_LOG2)
    high = rng.randrange(1 << (OWN_SPAN_LOG2 - WAY_LOG2)) << WAY_LOG2
    if sets_of is None:
        low = rng.randrange(WAY_BYTES >> size_log2) << size_log2
    else:
        low = sets_of & (WAY_BYTES - 1) & -(1 << size_log2)
    return region_for(window() + high + low, size_log2, way, DOMAIN, 1, 1, 0, 0)


def line_in(region, line):
    """Address of the region's line in the set of line."""
    return region.base & -WAY_BYTES | line & (WAY_BYTES - 1) & -LINE_BYTES


def describe(region):
    return f"base {region.base:#x} size 2^{region.size_log2} way {region.way}"


@pyuvm.test()
class WalkReportsRandom(SlotDropTest):
    """Interface specification, Error log and Reconfiguration and maintenance: random regions of random ways,
    sizes and places in the own window. Each round locks one, makes the tag entry of one of its lines
    uncorrectable, and either unlocks it, or unlocks it first and then locks a second region of the way whose
    sets include that line's. The walk's first ECC_UNCORRECTED report names the walked region's line in that
    set, and its op rewrites the entry good. Before an unlock the line holds zeros, written data, a counter or
    a command buffer."""

    watchdog_cycles = 600000

    async def body(self):
        env = self.env
        rng = random.Random(env.seed * 97 + 13)
        await env.reset()
        self.ram = RamInjector(env.dut, SETS)

        for round_index in range(ROUNDS):
            way = rng.randint(1, 15)
            region = random_region(rng, way)
            await self.lock(0, region)
            line = rng.randrange(region.base, region.limit, LINE_BYTES)
            bits = rng.sample(range(3 + self.ram.tag_bits), 2)

            if rng.random() < 0.5:
                prior = rng.choice(PRIOR_STATES)
                env.log.info("round %d: unlock of %s, line %#x %s, bits %s", round_index, describe(region), line,
                             prior, bits)
                await self.prepare(line, prior, rng)
                await self.bad_entry(line, way, bits)
                await self.probe([line])
                await self.start_walk(0, unlock=True)
                await self.check_report(region, line, round_index)
                self.entry_rewritten([line], way, ST_INVALID)
                answer = await self.read(line, 32)
                assert answer.resp == SLVERR, f"load of {line:#x} answered after its region was unlocked"
                continue

            await self.start_walk(0, unlock=True)
            assert await self.walk_reports() == 0, "an unlock over good entries reported ECC_UNCORRECTED"
            over = random_region(rng, way, sets_of=line)
            env.log.info("round %d: lock of %s after unlock of %s, line %#x, bits %s", round_index, describe(over),
                         describe(region), line, bits)
            await self.bad_entry(line, way, bits)
            await self.lock(1, over)
            expected = line_in(over, line)
            await self.check_report(over, expected, round_index)
            self.entry_rewritten([expected], way, ST_SCRATCHPAD)
            answer = await self.read(expected, 64)
            assert answer.resp == OKAY, f"load of the locked line {expected:#x} answered {answer.resp}"

            await self.start_walk(1, unlock=True)
            assert await self.walk_reports() == 0, "an unlock over good entries reported ECC_UNCORRECTED"
        await env.settle()

    async def prepare(self, line, prior, rng):
        if prior == "data":
            await self.write(line, rng.randbytes(LINE_BYTES))
        elif prior == "counter":
            await self.counter(line, rng.getrandbits(64))
        elif prior == "command":
            answer = await self.store_word(line | ALIAS, ST_COMMAND)
            assert answer.resp == OKAY, f"COMMAND store to {line:#x} answered {answer.resp}"
            await self.store_word(line + 8 * rng.randrange(4), rng.getrandbits(64))

    async def check_report(self, region, expected, round_index):
        """At least one report of the walk, the first at the walked region's line; the other classes as the
        model has them."""
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count >= 1, f"round {round_index}: the walk of {describe(region)} made no ECC_UNCORRECTED report"
        assert first == expected, (
            f"round {round_index}: the walk of {describe(region)} logged the bad entry at {first:#x}, not at its "
            f"line {expected:#x}")
        await self.walk_reports()
