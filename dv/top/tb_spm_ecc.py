"""Top-level ECC tests of the spm build: bit flips in the scratchpad and event lines of its single array."""

import random

import pyuvm

from dv.common.ram_inject import RamInjector
from dv.model.params import (
    ERR_ECC_CORRECTED,
    ERR_ECC_UNCORRECTED,
    REQ_CORE,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
)

from .env import SETS, TILE_ID
from .tb_cache_top import ALIAS, DOMAIN
from .tb_ecc_top import MASK64, SCRUB_SOURCE, EccChecks
from .tb_spm_top import SpmTest

WAY = 4


@pyuvm.test()
class SpmEccLines(EccChecks, SpmTest):
    """Single flips in the data rows and tag entries of scratchpad, command, counter and queue lines: reads
    and a counter add use the corrected words and log each, and one scrub pass rewrites every flip with
    state, arguments, value and queue items kept. Double flips: a scratchpad row fails reads and a partial store until a store
    rewrites it whole, a counter row fails its reads, a bad counter entry fails the line's ops, and the
    scrubber reports what stays uncorrectable in each pass."""

    async def body(self):
        env = self.env
        await env.reset()
        (region,) = await self.open_ways([WAY])
        self.ram = RamInjector(env.dut, SETS)
        self.way = WAY
        rng = random.Random(env.seed + 61)
        base = region.base
        plain = base + 0x1040
        command = base + 0x2080
        counter = base + 0x30C0
        queue = base + 0x40C0
        source = (REQ_CORE << 11) | (TILE_ID << 4) | DOMAIN
        await self.write(plain, bytes(rng.randrange(256) for _ in range(64)))
        await self.store_word(command | ALIAS, ST_COMMAND)
        await self.store_word(command + 8, 0x1234)
        await self.store_word(command + 24, 0x5678)
        await self.store_word(counter | ALIAS, ST_COUNTER)
        await self.store_word(counter + 8, 40)
        await self.store_word(queue | ALIAS, ST_QUEUE)
        for item in (0x71, 0x72, 0x73):
            await self.store_word(queue, item)
        await env.settle()
        lines = (plain, command, counter, queue)
        places = [self.ram.line_place(line)[:2] for line in lines]
        assert len(set(places)) == 4, "the lines must lie in four sets"
        await self.clear_counts()

        # Reads and a counter add over single flips: corrected words, one report per op
        rows = [plain + 32, command, counter]
        words = [rng.randrange(4), 1, 0]
        body = queue + 64
        clean_rows = [self.ram.read_row(addr, WAY) for addr in rows[:2] + [body]]
        for addr, word in zip(rows, words):
            self.ram.flip_row(addr, WAY, [64 * word + rng.randrange(64)])
        await self.planted()
        await self.read(plain + 32, 32)
        count, first, first_source = await self.log_of(ERR_ECC_CORRECTED)
        assert (count, first, first_source) == (1, self.ram.ram_location(plain + 32, WAY, words[0]), source), (
            f"corrected read logged {count} times, first at {first:#x} by {first_source:#x}")
        await self.read(command, 32)
        await self.store_word(counter, MASK64 - 9)  # 40 - 10
        await self.read(counter, 32)
        count, _, _ = await self.log_of(ERR_ECC_CORRECTED)
        assert count >= 3, f"three corrected ops logged {count} times"
        # the add wrote its row back corrected
        assert self.ram.judge_row(self.ram.read_row(counter, WAY)) == ["clean"] * 4
        clean_entries = [self.ram.read_entry(bank, bank_set, WAY) for bank, bank_set in places]
        for (bank, bank_set), bit in zip(places, (0, 5, self.ram.tag_bits + 1, 12)):
            self.ram.flip_entry(bank, bank_set, WAY, [bit])
        self.ram.flip_row(body, WAY, [64 + rng.randrange(64)])
        await self.planted()
        await self.clear_counts()

        # One scrub pass rewrites the three rows still flipped and the four entries
        await self.scrub(interval=0)
        await self.wait_passes(1)
        await self.scrub(enable=False)
        assert [self.ram.read_row(addr, WAY) for addr in rows[:2] + [body]] == clean_rows, "rows not rewritten"
        assert [self.ram.read_entry(bank, bank_set, WAY) for bank, bank_set in places] == clean_entries, (
            "tag entries not rewritten")
        corrected, uncorrected = await self.scrub_counts()
        assert (corrected, uncorrected) == (7, 0), f"scrub counts {corrected}, {uncorrected}"
        count, first, first_source = await self.log_of(ERR_ECC_CORRECTED)
        assert count == 7 and first_source == SCRUB_SOURCE, f"ECC_CORRECTED {count} times by {first_source:#x}"
        # the queue still hands out its items in order, to words of the own window
        slots = base + 0x5000
        env.scoreboard.unsettle(slots, 24)
        for index in range(3):
            await self.store_word(queue + 8, slots + 8 * index)
        await env.poll_until_model(slots, 24, size=3)
        await self.read(queue | ALIAS, 8, size=3)
        for line in lines:
            await self.read(line | ALIAS, 8, size=3)
            await self.read(line, 64)
        await self.clear_counts()

        # Double flips in a scratchpad row and in the counter's value row
        self.ram.flip_word(plain, WAY, 2, 2)
        env.model.inject_data(plain, WAY, 2)
        self.ram.flip_word(counter + 32, WAY, 1, 2)
        env.model.inject_data(counter + 32, WAY, 1)
        await self.planted()
        answer = await self.read(plain, 32)
        assert answer.resp == SLVERR
        answer = await self.write(plain + 4, bytes(2), size=1)
        assert answer.resp == SLVERR
        answer = await self.read(counter + 32, 32)
        assert answer.resp == SLVERR
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count == 3 and first == self.ram.ram_location(plain, WAY, 2), (
            f"ECC_UNCORRECTED {count} times, first at {first:#x}")
        await self.clear_counts()

        # A double flip in the counter's entry: its ops fail and change nothing
        bank, bank_set = places[2]
        self.ram.flip_entry(bank, bank_set, WAY, [1, 7])
        env.model.inject_tag(counter, WAY)
        await self.planted()
        answer = await self.store_word(counter, 1)
        assert answer.resp == SLVERR
        answer = await self.read(counter | ALIAS, 8, size=3)
        assert answer.resp == SLVERR
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count == 2 and first == counter, f"bad entry: ECC_UNCORRECTED {count} times, first at {first:#x}"
        await self.clear_counts()

        # The scrubber reports the two bad words and the bad entry once a pass and leaves them bad. A row of
        # a line whose entry is bad is not checked, so the counter's bad word is not seen.
        await self.scrub(interval=0)
        await self.wait_passes(1)
        await self.clear_counts()
        await self.wait_passes(1)
        await self.scrub(enable=False)
        corrected, uncorrected = await self.scrub_counts()
        assert corrected == 0 and 1 <= uncorrected <= 4, f"scrub counts {corrected}, {uncorrected}"
        assert self.ram.judge_row(self.ram.read_row(plain, WAY))[2] == "uncorrectable"
        assert self.ram.judge_entry(bank, bank_set, WAY) == "uncorrectable"
        # a store of the whole row makes the scratchpad row good again
        await self.write(plain, bytes(range(32)))
        await self.read(plain, 64)
        await env.settle()
