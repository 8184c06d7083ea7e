import random

import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiLockType

from dv.common.ram_inject import RamInjector
from dv.model import burst as axb
from dv.model import registers as reg
from dv.model.link_tile import DEQUEUE_WORD, ENQUEUE_WORD
from dv.model.cached import MemoryFault
from dv.model.params import (
    DECERR,
    KIND_CACHEABLE,
    KIND_NONCACHEABLE,
    LINE_BYTES,
    NUM_COUNTER_SLOTS,
    NUM_ERR_CLASSES,
    SLVERR,
    ST_CLEAN,
    ST_COMMAND,
    ST_COUNTER,
    ST_DIRTY,
    ST_EVICTING,
    ST_QUEUE,
    ST_SCRATCHPAD,
)
from dv.model.tile import Region

from .env import TopEnv, user, window
from .link_env import LinkScoreboard, MEMORY_TILE, PEER_TILES
from .scoreboard import CoreScoreboard, Mismatch
from .tb_cache_memory import CACHED_BASE, REMOTE_TILE, UNCACHED_BASE, CacheTest, MemoryEnv, cached_line
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, CoreTest, scratchpad
from .tb_spm_top import SpmEnv, SpmTest

OTHER_DOMAIN = 9
SWEEP_INDEX = 3
SWEEP_WAY = 7
SWEEP_LOG2 = 13
WIDE_LOG2 = 15
UNLOCKED_INDEX = 4
UNLOCKED_WAY = 2
UNLOCKED_OFFSET = 0x1_0000  # above the 32 KiB entry
TIGHT_CODE = 4  # largest queue whose body fits after the sweep's tight line
BEAT_WORDS = 8
WORD_MASK = (1 << 64) - 1
NONCACHEABLE_BASE = 0x0100_0000
CACHEABLE_BASE = 0x0200_0000
UNMAPPED_DRAM = 0x0400_0000
DRAM_LOG2 = 24
PAGE = 0x1000
CACHED_SET = 64  # sets of the scratchpad entry over way 0


# SCOREBOARD THAT KEEPS GOING
# A sweep reports every case that differs from the model, not only the first, so a wrong response or wrong
# data is recorded and the run goes on. Faults of the bus protocol itself still stop it.


class Collecting:
    def _fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        # response and data mismatches
        if not text.startswith(("read id", "write id")):
            raise Mismatch(text)


class CollectingScoreboard(Collecting, CoreScoreboard):
    pass


class CollectingLinkScoreboard(Collecting, LinkScoreboard):
    pass


class SweepEnv(TopEnv):
    scoreboard_class = CollectingScoreboard


class SpmSweepEnv(SpmEnv):
    scoreboard_class = CollectingLinkScoreboard


class BurstMemoryEnv(MemoryEnv):
    scoreboard_class = CollectingScoreboard


def word_beats(addr, values, burst=axb.INCR):
    """Raw W beats of a burst of 8-byte words, one value per beat in burst order."""
    beats = []
    for beat, value in zip(axb.beats(addr, len(values) - 1, 3, burst), values):
        lane = beat.addr % axb.BUS_BYTES
        data = bytearray(axb.BUS_BYTES)
        data[lane : lane + 8] = (value & WORD_MASK).to_bytes(8, "little")
        beats.append((bytes(data), 0xFF << lane))
    return beats


def spread(rng, value):
    """The control word with random bits in its ignored field [63:6]."""
    return value | rng.getrandbits(58) << 6


# CHECKS


class RefusalChecks:
    """The error log against the model after each case, and every difference kept for the end."""

    def start_problems(self):
        self.problems = []

    async def logged(self, what, exact=True):
        """Status, count, first address and source of every class against the model; both logs cleared.
        exact=False accepts any count from one up, for whole-burst refusals, whose count is left open."""
        regs = self.env.regs
        errors = self.env.model.errors
        status = await regs.read(reg.ERR_STATUS, check=False)
        if status != errors.status:
            self.problems.append(f"{what}: ERR_STATUS {status:#05x}, model {errors.status:#05x}")
        for cls in range(NUM_ERR_CLASSES):
            if not (status | errors.status) >> cls & 1:
                continue
            count = await regs.read(reg.err_count(cls), check=False)
            addr = await regs.read(reg.err_addr_lo(cls), check=False)
            addr |= await regs.read(reg.err_addr_hi(cls), check=False) << 32
            source = await regs.read(reg.err_source(cls), check=False)
            seen = f"count {count} address {addr:#x} source {source:#x}"
            first = errors.first[cls]
            if not errors.status >> cls & 1:
                self.problems.append(f"{what}: class {cls} logged ({seen}), model logs none")
                continue
            expected = f"count {errors.count[cls]} address {first.addr:#x} source {first.source:#x}"
            count_ok = count == errors.count[cls] if exact else count >= 1
            if not (count_ok and addr == first.addr and source == first.source):
                self.problems.append(f"{what}: class {cls} {seen}, model {expected}")
        first_class = await regs.read(reg.ERR_FIRST_CLASS, check=False)
        expected, _ = self.env.registers.read(reg.ERR_FIRST_CLASS)
        if first_class != expected:
            self.problems.append(f"{what}: ERR_FIRST_CLASS {first_class:#x}, model {expected:#x}")
        either = status | errors.status
        await regs.write(reg.ERR_STATUS, (1 << NUM_ERR_CLASSES) - 1)
        for cls in range(NUM_ERR_CLASSES):
            if either >> cls & 1:
                await regs.write(reg.err_count(cls), 0)

    def finish(self):
        mismatches = self.env.scoreboard.errors
        lines = [f"{len(self.problems)} log differences, {len(mismatches)} response or data differences"]
        lines += self.problems[:40] + mismatches[:40]
        assert not self.problems and not mismatches, "\n".join(lines)


# CONTROL ALIAS STORES


class AliasStoreSweep(RefusalChecks, CoreTest):
    """Control alias stores of every new state and queue size code, ignored bits [63:6] set, at every word
    of the line, into every locked line state (a QUEUE with items and with a parked read among them) and, in
    the cache build, into a line that is not locked. Then other beat sizes and alignments, partial and empty
    strobes, an exclusive store, another domain, and bursts of words whose beats are refused or accepted one
    by one. Each store answers as the model says, leaves the state and data the model has, and each refusal
    is logged in the model's class at the beat's alias address with the access's domain."""

    env_class = SweepEnv
    watchdog_cycles = 400000

    async def body(self):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed + 71)
        region = await self.open_scratchpad(index=SWEEP_INDEX, way=SWEEP_WAY, size_log2=SWEEP_LOG2)
        # a queue of size code 4 fits after this line exactly, 5 and 6 do not
        self.tight = region.limit - LINE_BYTES - (8 << (TIGHT_CODE + 3))
        self.roomy = region.base
        self.case = 0
        await self.sweep_states(self.tight)
        # A region with room for a body of 1,024 entries, so size code 7 is refused by its code alone. One way
        # spans less at the layout size, and the entry's addresses then wrap onto the locked sets.
        await env.regs.program(SWEEP_INDEX, scratchpad(0, WIDE_LOG2, SWEEP_WAY))
        await env.regs.commit(SWEEP_INDEX)
        for code in range(TIGHT_CODE + 1, 8):
            for state in ("SCRATCHPAD", "QUEUE"):
                await self.enter(self.roomy, state)
                await self.alias_case(self.roomy, ST_QUEUE | code << 3, f"{state} line of a 32 KiB region")
        if not env.model.spm:
            await self.unlocked_line()
        await self.beat_shapes(self.tight)
        await self.bursts(region)
        await env.settle()
        self.finish()

    # LINE STATES

    async def enter(self, line, state):
        """The line in one of the sweep's states, reached through the alias, with data of its own."""
        alias = line | ALIAS
        # set up as a queue first, which every locked state allows, so no parked read stays
        await self.store_word(alias, ST_QUEUE | 1 << 3)
        await self.store_word(alias, ST_SCRATCHPAD)
        await self.write(line, self.rng.randbytes(LINE_BYTES))
        if state == "COMMAND":
            await self.store_word(alias, ST_COMMAND)
            await self.store_word(line + 8, self.rng.getrandbits(40))
        elif state == "COUNTER":
            await self.store_word(alias, ST_COUNTER)
            await self.store_word(line + 8, 5)
        elif state.startswith("QUEUE"):
            await self.store_word(alias, ST_QUEUE | 1 << 3)
            if state == "QUEUE items":
                for item in (0x11, 0x22):
                    await self.store_word(line + 8 * ENQUEUE_WORD, item)
            elif state == "QUEUE parked":
                await self.store_word(line + 8 * DEQUEUE_WORD, window() + 0x7F8)

    async def alias_case(self, line, value, what):
        addr = line | ALIAS | 8 * (self.case % BEAT_WORDS)
        self.case += 1
        stored = spread(self.rng, value) if self.case % 2 else value
        await self.store_word(addr, stored)
        await self.read(line | ALIAS, 8, size=3)
        await self.read(line, LINE_BYTES)
        await self.logged(f"{what}: alias store {stored:#x} at {addr:#x}")

    async def sweep_states(self, line):
        states = ("SCRATCHPAD", "COMMAND", "COUNTER", "QUEUE", "QUEUE items", "QUEUE parked")
        for state in states:
            for new_state in range(ST_QUEUE):
                await self.enter(line, state)
                await self.alias_case(line, new_state | self.rng.randrange(8) << 3, f"{state} line")
            for code in range(8):
                await self.enter(line, state)
                await self.alias_case(line, ST_QUEUE | code << 3, f"{state} line")

    async def unlocked_line(self):
        """A scratchpad entry over a way no lock has reached: every alias store and load is refused."""
        env = self.env
        region = scratchpad(UNLOCKED_OFFSET, 10, UNLOCKED_WAY)
        await env.regs.program(UNLOCKED_INDEX, region)
        await env.regs.commit(UNLOCKED_INDEX)
        line = region.base + 0x80
        for value in (ST_SCRATCHPAD, ST_COMMAND, ST_COUNTER, ST_QUEUE, 1):
            await self.alias_case(line, value, "unlocked line")
        await self.read(line | ALIAS | 0x18, 8, size=3)
        await self.logged(f"alias load of the unlocked line at {line | ALIAS | 0x18:#x}")
        await env.regs.program(UNLOCKED_INDEX, Region())
        await env.regs.commit(UNLOCKED_INDEX)

    # SIZES, ALIGNMENT, STROBES, DOMAINS

    async def shape_case(self, line, what, access):
        await access
        await self.read(line | ALIAS, 8, size=3)
        await self.read(line, LINE_BYTES)
        await self.logged(what)

    async def beat_shapes(self, line):
        env = self.env
        alias = line | ALIAS
        value = ST_COMMAND.to_bytes(8, "little")
        await self.enter(line, "SCRATCHPAD")
        for size, offset in ((0, 0x28), (0, 0x2B), (1, 0x10), (1, 0x16), (2, 0x08), (2, 0x3C)):
            nbytes = 1 << size
            await self.shape_case(line, f"alias store of AWSIZE {size} at {alias + offset:#x}",
                                  self.write(alias + offset, value[:nbytes], size=size))
        await self.shape_case(line, f"alias store of AWSIZE 4 at {alias + 0x10:#x}",
                              self.write(alias + 0x10, value + bytes(8), size=4))
        await self.shape_case(line, f"alias store of AWSIZE 5 at {alias + 0x20:#x}",
                              self.write(alias + 0x20, value * 4, size=5))
        # an 8-byte beat that starts inside a word
        for offset in (0x0C, 0x33):
            await self.shape_case(line, f"alias store of AWSIZE 3 at {alias + offset:#x}",
                                  self.write(alias + offset, value[: 8 - offset % 8], size=3))
        for size, offset in ((0, 0x19), (2, 0x24), (4, 0x30), (5, 0x00), (3, 0x1C)):
            nbytes = (1 << size) - offset % (1 << size)
            await self.shape_case(line, f"alias load of AWSIZE {size} at {alias + offset:#x}",
                                  self.read(alias + offset, nbytes, size=size))
        # strobes: part of the word, none, and the word with lanes outside the beat
        data = bytes(8) + value + bytes(16)
        for strobes in (0x7F00, 0xFE00, 0, 0xFFFFFFFF):
            await self.shape_case(line, f"alias store at {alias + 0x28:#x} with strobes {strobes:#010x}",
                                  env.raw_write(alias + 0x28, 0, 3, axb.INCR, [(data, strobes)],
                                                user_value=user(DOMAIN)))
        await self.shape_case(line, "exclusive alias store",
                              self.write(alias + 0x18, ST_COUNTER.to_bytes(8, "little"), size=3,
                                         lock=AxiLockType.EXCLUSIVE))
        await self.shape_case(line, "alias store of another domain",
                              self.store_word(alias + 0x30, ST_COUNTER, domain=OTHER_DOMAIN))
        await self.shape_case(line, "privileged alias store of another domain",
                              self.store_word(alias + 0x38, ST_COUNTER, domain=OTHER_DOMAIN, privileged=True))
        await self.shape_case(line, "alias store of the owner after the privileged one",
                              self.store_word(alias + 0x08, ST_SCRATCHPAD))

    # BURSTS

    async def burst_case(self, addr, values, burst, what):
        env = self.env
        beats = word_beats(addr, values, burst)
        await env.raw_write(addr, len(values) - 1, 3, burst, beats, ident=5, user_value=user(DOMAIN))
        for line in sorted({(beat.addr & ~ALIAS) - beat.addr % LINE_BYTES
                            for beat in axb.beats(addr, len(values) - 1, 3, burst)}):
            await self.read(line | ALIAS, 8, size=3)
            await self.read(line, LINE_BYTES)
        await self.logged(what)

    async def bursts(self, region):
        env = self.env
        first = region.base + 0x200
        second = first + LINE_BYTES
        for line in (first, second):
            await self.enter(line, "SCRATCHPAD")
        # refusals at words 1, 3 and 5 among accepted state changes
        values = [ST_COMMAND, 2, ST_COUNTER, ST_QUEUE | 7 << 3, ST_SCRATCHPAD, 0, ST_QUEUE | 1 << 3, ST_COMMAND]
        await self.burst_case(first | ALIAS, values, axb.INCR, "INCR burst of eight alias words")
        # WRAP from word 5: the first refusal is the burst's first beat
        values = [3, ST_COUNTER, ST_QUEUE | 6 << 3, ST_SCRATCHPAD, 1, ST_COMMAND, ST_QUEUE | 7 << 3, ST_COUNTER]
        await self.burst_case(first | ALIAS | 0x28, values, axb.WRAP, "WRAP burst of eight alias words from word 5")
        # over two lines, the first refusal in the second line's word 6
        values = [ST_SCRATCHPAD] * 6 + [ST_COUNTER, ST_COMMAND, ST_QUEUE, ST_COMMAND, ST_SCRATCHPAD, ST_COUNTER,
                                        ST_COMMAND, ST_SCRATCHPAD, 0, ST_COUNTER]
        await self.burst_case(first | ALIAS, values, axb.INCR, "INCR burst of 16 alias words over two lines")
        # 16-byte beats: every beat refused
        await self.shape_case(second, "INCR burst of four 16-byte alias beats",
                              self.write(second | ALIAS, ST_COMMAND.to_bytes(8, "little") * 8, size=4))


@pyuvm.test()
class CacheRefusalAliasSweep(AliasStoreSweep):
    pass


@pyuvm.test()
class SpmRefusalAliasSweep(SpmTest, AliasStoreSweep):
    env_class = SpmSweepEnv


# CLASSES OF REFUSED CORE BEATS


class RefusedBeatClasses(RefusalChecks, CoreTest):
    """Every class a refused core beat is logged in, each at the address its rule gives. LOCAL_ACCESS at the
    beat's address: beats of a burst that leave the region (plain rows and alias words), another domain, a
    partial counter value store whose first strobe lies above the beat's first byte, a privileged access of
    another owner (logged with its own domain), the value and set words together, both queue words
    together; a full queue answers SLVERR unlogged. SLOTS_EXHAUSTED at the beat's alias address, after
    LOCAL_ACCESS beats of the same burst. ECC_UNCORRECTED at the line's address for a bad tag entry met by a
    load, a store and control alias beats (the alias line's address for those), and at the word's RAM
    location for a bad data word met by a load and a partial store. Remote op timeouts and refusals are
    checked at their address by the remote timeout and return path tests."""

    env_class = SweepEnv
    watchdog_cycles = 300000

    async def body(self):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed + 73)
        region = await self.open_scratchpad(index=SWEEP_INDEX, way=SWEEP_WAY, size_log2=SWEEP_LOG2)
        small = await self.open_scratchpad(index=5, offset=2 * WAY_BYTES + 0x400, size_log2=10, way=8)
        await self.region_refusals(small)
        await self.line_refusals(region)
        await self.slot_exhaustion(region)
        await self.ecc_refusals(region)
        await self.far_refusals()
        await env.settle()
        self.finish()

    async def far_refusals(self):
        pass

    async def region_refusals(self, small):
        env = self.env
        await self.write(small.base, self.rng.randbytes(1 << small.size_log2))
        start = small.limit - LINE_BYTES
        await self.write(start, self.rng.randbytes(4 * 32))
        await self.read(start, LINE_BYTES)
        await self.logged(f"INCR write of four rows from {start:#x}, two past the region")
        await self.read(start, 4 * 32)
        await self.logged(f"INCR read of four rows from {start:#x}, two past the region")
        await self.read(small.base + 0x40, 64, domain=OTHER_DOMAIN)
        await self.logged("read of another domain")
        await self.write(small.base + 0x85, self.rng.randbytes(7), size=3, domain=OTHER_DOMAIN)
        await self.logged("unaligned store of another domain")
        # alias words of the region's last line and of the line after it, which has no region
        values = [ST_COMMAND] * 6 + [ST_COUNTER] * 4
        addr = start | ALIAS | 0x10
        await env.raw_write(addr, len(values) - 1, 3, axb.INCR, word_beats(addr, values), ident=5,
                            user_value=user(DOMAIN))
        await self.read(start | ALIAS, 8, size=3)
        await self.logged(f"INCR burst of alias words from {addr:#x}, four past the region")

    async def line_refusals(self, region):
        env = self.env
        counter = region.base + 0x400
        queue = region.base + 0x800
        await self.store_word(counter | ALIAS, ST_COUNTER)
        await self.store_word(counter + 8, 7)
        cases = [
            ("counter value bytes 3 to 7, beat at the word", lambda: env.raw_write(
                counter, 0, 3, axb.INCR, [(bytes(range(32)), 0xF8)], user_value=user(DOMAIN))),
            ("counter value bytes 5 to 7, unaligned beat", lambda: self.write(counter + 5, bytes(3), size=3)),
            ("privileged counter value part of another domain", lambda: env.raw_write(
                counter, 0, 3, axb.INCR, [(bytes(range(32)), 0x0F)], user_value=user(OTHER_DOMAIN, True))),
            ("counter value and set words together", lambda: self.write(counter, bytes(16), size=4)),
        ]
        for what, access in cases:
            await access()
            await self.read(counter, 32)
            await self.logged(what)
        await self.store_word(queue | ALIAS, ST_QUEUE)
        await self.write(queue, bytes(16), size=4)
        await self.logged("enqueue and dequeue words together")
        await self.write(queue + 4, bytes(8), size=3)
        await self.logged("enqueue word from its fifth byte")
        for item in range(8):
            await self.store_word(queue + 8 * ENQUEUE_WORD, 0x100 + item)
        await self.store_word(queue + 8 * ENQUEUE_WORD, 0x200)
        await self.read(queue | ALIAS, 8, size=3)
        await self.logged("enqueue into a full queue")

    async def slot_exhaustion(self, region):
        env = self.env
        held = [region.base + 0x1000 + LINE_BYTES * index for index in range(NUM_COUNTER_SLOTS)]
        # one slot is the counter line's of line_refusals
        for index, line in enumerate(held[:-1]):
            await self.store_word(line | ALIAS | 8 * (index % 8), ST_COUNTER, ident=index % 8)
        await self.logged("63 lines made COUNTER")
        line = held[-1]
        values = [2, 1, ST_COUNTER, ST_COUNTER, ST_COMMAND, ST_COUNTER, 0, ST_SCRATCHPAD]
        await env.raw_write(line | ALIAS, 7, 3, axb.INCR, word_beats(line | ALIAS, values), ident=6,
                            user_value=user(DOMAIN))
        await self.read(line | ALIAS, 8, size=3)
        await self.logged("burst of alias words with every slot held")
        # WRAP from word 3 of a line: the exhaustion is the first beat
        values = [ST_COUNTER, 3, ST_COUNTER, ST_COMMAND, ST_COUNTER, ST_SCRATCHPAD, ST_QUEUE | 7 << 3, ST_COUNTER]
        await env.raw_write(line | ALIAS | 0x18, 7, 3, axb.WRAP, word_beats(line | ALIAS | 0x18, values, axb.WRAP),
                            ident=6, user_value=user(DOMAIN))
        await self.read(line | ALIAS, 8, size=3)
        await self.logged("WRAP burst of alias words from word 3 with every slot held")

    async def ecc_refusals(self, region):
        env = self.env
        ram = RamInjector(env.dut, env.model.geometry.sets)
        way = region.way
        bad_tag = region.base + 0x1C0
        bad_word = region.base + 0x300
        await self.write(bad_tag, self.rng.randbytes(LINE_BYTES))
        await self.write(bad_word, self.rng.randbytes(LINE_BYTES))
        await env.settle()
        ram.flip_line_entry(bad_tag, way, [2, 9])
        env.model.inject_tag(bad_tag, way)
        ram.flip_word(bad_word + 32, way, 2, 2)
        env.model.inject_data(bad_word + 32, way, 2)
        await ClockCycles(env.dut.clk_i, 1)
        cases = [
            ("store at word 5 of a line with a bad tag entry",
             lambda: self.store_word(bad_tag + 0x28, 0x55)),
            ("load at word 6 of a line with a bad tag entry", lambda: self.read(bad_tag + 0x30, 8, size=3)),
            ("alias store at word 5 of a line with a bad tag entry",
             lambda: self.store_word(bad_tag | ALIAS | 0x28, ST_COUNTER)),
            ("alias load at word 3 of a line with a bad tag entry",
             lambda: self.read(bad_tag | ALIAS | 0x18, 8, size=3)),
            ("load of word 3 in a row with bad word 2", lambda: self.read(bad_word + 0x38, 8, size=3)),
            ("one-byte store into word 0 of that row", lambda: self.write(bad_word + 0x21, bytes([0xA5]), size=0)),
        ]
        for what, access in cases:
            await access()
            await self.logged(what)


@pyuvm.test()
class CacheRefusalBeatClasses(RefusedBeatClasses):
    pass


@pyuvm.test()
class SpmRefusalBeatClasses(SpmTest, RefusedBeatClasses):
    """As in the cache build, and DRAM stores to the memory tile whose strobes are not one run, logged at the
    beat's address also when the beat's first strobe lies above it, with nothing sent."""

    env_class = SpmSweepEnv

    async def far_refusals(self):
        env = self.env
        await env.regs.write(reg.MEMORY_TILE, MEMORY_TILE)
        await env.regs.program(23, Region(1, KIND_NONCACHEABLE, DRAM_LOG2, NONCACHEABLE_BASE, 0, DOMAIN, 1, 1))
        await env.regs.commit(23)
        row = NONCACHEABLE_BASE + 0x240
        for offset, strobes in ((0x08, 0x0000_1B00), (0x08, 0x0000_5C00), (0x00, 0x8000_0001)):
            sent = len(env.memory_tile.received)
            size = 3 if offset else 5
            await env.raw_write(row + offset, 0, size, axb.INCR, [(self.rng.randbytes(32), strobes)],
                                user_value=user(DOMAIN))
            await ClockCycles(env.dut.clk_i, 40)
            what = f"DRAM store at {row + offset:#x} with strobes {strobes:#010x}"
            if len(env.memory_tile.received) != sent:
                self.problems.append(f"{what} sent a packet")
            await self.logged(what)


# TWO BAD WORDS IN ONE ROW


class DataWordReports(RefusalChecks, CoreTest):
    """Rows holding two uncorrectable words, met by loads of each word of the row and by one-byte stores into
    a good word. Each answers SLVERR and is logged once as ECC_UNCORRECTED at the RAM location of the lower
    bad word, whichever word the beat names."""

    env_class = SweepEnv

    async def body(self):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed + 83)
        region = await self.open_scratchpad(index=SWEEP_INDEX, way=SWEEP_WAY, size_log2=SWEEP_LOG2)
        ram = RamInjector(env.dut, env.model.geometry.sets)
        pairs = [(1, 3), (0, 2), (2, 3), (0, 1)]
        rows = [region.base + 0x400 + 0x100 * index + 32 * (index % 2) for index in range(len(pairs))]
        for row in rows:
            await self.write(row, self.rng.randbytes(32))
        await env.settle()
        # Each flip rewrites the whole row, so it must land before the next flip of that row reads it.
        for row, pair in zip(rows, pairs):
            for word in pair:
                ram.flip_word(row, region.way, word, 2)
                env.model.inject_data(row, region.way, word)
                await ClockCycles(env.dut.clk_i, 1)
        for row, pair in zip(rows, pairs):
            found = [word for word, verdict in enumerate(ram.judge_row(ram.read_row(row, region.way)))
                     if verdict == "uncorrectable"]
            assert found == list(pair), f"row {row:#x} holds uncorrectable words {found}, planted {pair}"
        for row, pair in zip(rows, pairs):
            for word in range(4):
                await self.read(row + 8 * word, 8, size=3)
                await self.logged(f"load of word {word} in a row with bad words {pair}")
            good = min(set(range(4)) - set(pair))
            await self.write(row + 8 * good + 3, bytes([0x5A]), size=0)
            await self.logged(f"one-byte store into word {good} of a row with bad words {pair}")
        await env.settle()
        self.finish()


@pyuvm.test()
class CacheRefusalDataWords(DataWordReports):
    pass


@pyuvm.test()
class SpmRefusalDataWords(SpmTest, DataWordReports):
    env_class = SpmSweepEnv


# MEMORY PORT ERRORS AND CACHED LINES (CACHE BUILD)


@pyuvm.test()
class CacheRefusalMemoryLines(RefusalChecks, CacheTest):
    """Core beats that memory answers with SLVERR or DECERR (a cacheable load's refill, a non-cacheable load
    and store), each at a word above the line's first: SLVERR, nothing installed or written, and
    LOCAL_ACCESS logged by the miss unit at the line's address with the own tile and domain 0. Then a
    CLEAN and a DIRTY line held in way 0, reached through a scratchpad entry that names way 0: alias
    stores and loads and plain loads of those lines answer SLVERR and are logged at the beat's address, and
    both cached lines keep their state and data. The same for an alias store and a store to way 0 while a
    refill holds it EVICTING."""

    def build_phase(self):
        self.env = BurstMemoryEnv("env", self)

    async def body(self):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed + 89)
        await self.open_dram()
        await self.memory_errors()
        await self.cached_lines()
        await env.settle()
        self.finish()

    def fault(self, base, limit, resp, reads=True, writes=False):
        self.env.memory.faults.append(MemoryFault(base, limit, resp, reads, writes, 1))
        self.env.model.memory_faults.append(MemoryFault(base, limit, resp, reads, writes, 1))

    async def memory_errors(self):
        cached = [cached_line(40, 2), cached_line(41, 2)]
        uncached = [UNCACHED_BASE + 0x2000, UNCACHED_BASE + 0x2240]
        self.fill_lines(cached + uncached, self.rng)
        self.fault(cached[0], cached[0] + LINE_BYTES, SLVERR)
        self.fault(cached[1], cached[1] + LINE_BYTES, DECERR)
        self.fault(uncached[0] + 0x18, uncached[0] + 0x20, SLVERR)
        self.fault(uncached[1] + 0x38, uncached[1] + 0x40, DECERR, reads=False, writes=True)
        cases = [
            ("load at word 5 of a line whose refill answers SLVERR", lambda: self.read(cached[0] + 0x28, 8, size=3)),
            ("load at word 6 of a line whose refill answers DECERR", lambda: self.read(cached[1] + 0x30, 16, size=4)),
            ("non-cacheable load at word 3 answered SLVERR", lambda: self.read(uncached[0] + 0x18, 8, size=3)),
            ("non-cacheable store at word 7 answered DECERR",
             lambda: self.write(uncached[1] + 0x38, self.rng.randbytes(8), size=3)),
        ]
        for what, access in cases:
            await access()
            await self.memory_quiet()
            await self.logged(what)
        for line in cached + uncached:
            await self.read(line, LINE_BYTES)
        await self.logged("the lines read again")

    async def cached_lines(self):
        env = self.env
        ram = RamInjector(env.dut, env.model.geometry.sets)
        clean = CACHED_BASE + CACHED_SET * LINE_BYTES
        dirty = clean + LINE_BYTES
        self.fill_lines([clean, dirty], self.rng)
        await self.read(clean, LINE_BYTES)
        await self.write(dirty + 0x10, self.rng.randbytes(16))
        await env.settle()
        # the store answers as it merges, before its refill fills the way
        await self.memory_quiet()
        expected = {clean: ST_CLEAN, dirty: ST_DIRTY}
        # the fill of row 1 lands a few cycles after the memory port falls quiet
        for _ in range(200):
            if all(self.way0_state(ram, line) == state for line, state in expected.items()):
                break
            await ClockCycles(env.dut.clk_i, 1)
        for line, state in expected.items():
            held = self.way0_state(ram, line)
            if held != state:
                self.problems.append(f"{line:#x} is state {held} in way 0, {state} expected, so the case is void")
        entry = scratchpad(CACHED_SET * LINE_BYTES, 10, 0)
        await env.regs.program(UNLOCKED_INDEX, entry)
        await env.regs.commit(UNLOCKED_INDEX)
        for line in (entry.base, entry.base + LINE_BYTES):
            alias = line | ALIAS
            cases = [
                (f"alias store of SCRATCHPAD at {alias + 0x28:#x}",
                 lambda: self.store_word(alias + 0x28, ST_SCRATCHPAD)),
                (f"alias load at {alias + 0x10:#x}", lambda: self.read(alias + 0x10, 8, size=3)),
                (f"load at {line + 0x20:#x}", lambda: self.read(line + 0x20, 32)),
            ]
            for what, access in cases:
                await access()
                await self.logged(f"{what}, way 0 holding a cached line")
        await self.evicting_line(ram, entry)
        await env.regs.program(UNLOCKED_INDEX, Region())
        await env.regs.commit(UNLOCKED_INDEX)
        for line, state in expected.items():
            await self.read(line, LINE_BYTES)
            held = self.way0_state(ram, line)
            if held != state:
                self.problems.append(f"{line:#x} left in state {held} after the refused beats, {state} expected")

    async def evicting_line(self, ram, entry):
        """Alias and plain beats to way 0 of a set while a refill holds that way EVICTING."""
        env = self.env
        line = CACHED_BASE + (CACHED_SET + 2) * LINE_BYTES
        self.fill_lines([line], self.rng)
        load = self.issue_read(line, LINE_BYTES, ident=4)
        for _ in range(40):
            await ClockCycles(env.dut.clk_i, 1)
            if self.way0_state(ram, line) == ST_EVICTING:
                break
        else:
            self.problems.append(f"way 0 of {line:#x} never EVICTING under its refill, so the case is void")
        target = entry.base + 2 * LINE_BYTES
        await self.store_word(target | ALIAS | 0x18, ST_COUNTER)
        await self.store_word(target + 0x08, 0x1234)
        if self.way0_state(ram, line) != ST_EVICTING:
            self.problems.append(f"the refill of {line:#x} ended before the refused beats, so the case is void")
        await env.wait_for(load, "load whose refill holds way 0")
        await self.logged("alias store and store to way 0 while it is EVICTING")

    @staticmethod
    def way0_state(ram, line):
        bank, bank_set, _ = ram.line_place(line)
        return ram.read_entry(bank, bank_set, 0) >> ram.tag_bits & 0x7


# ILLEGAL BURSTS TO EVERY KIND OF REGION


# (name, offset from a 4 KiB boundary inside the target, AxLEN, AxSIZE, AxBURST)
ILLEGAL = [
    ("FIXED", 0x100, 2, 4, axb.FIXED),
    ("INCR over 4 KiB", -32, 2, 5, axb.INCR),
    ("narrow INCR over 4 KiB", -8, 1, 3, axb.INCR),
    ("WRAP of three", 0x100, 2, 4, axb.WRAP),
    ("unaligned WRAP", 0x108, 3, 4, axb.WRAP),
    ("AxSIZE 6", 0x100, 0, 6, axb.INCR),
    ("AxSIZE 7", 0x100, 1, 7, axb.INCR),
]


class IllegalBursts(RefusalChecks):
    """Illegal bursts (FIXED, a 4 KiB crossing, WRAP of three beats, unaligned WRAP, AxSIZE 6 and 7) read and
    written to a scratchpad region, its control alias, cacheable and non-cacheable DRAM, another tile's
    window, DRAM with no region and the own window with no region, the writes as privileged accesses of
    another domain. Each answers SLVERR on every beat, changes no byte, sends nothing to the memory port or
    the network, and is logged as a local access error at the burst's address with the domain in AxUSER.
    Registers are reached only through APB and take no core burst."""

    watchdog_cycles = 400000

    async def body(self):
        env = self.env
        await env.reset()
        self.start_problems()
        self.rng = random.Random(env.seed + 79)
        await self.open_targets()
        self.bursts = 0
        for name, base in self.targets:
            for shape, offset, length, size, burst in ILLEGAL:
                addr = base + PAGE + offset
                beats = [(self.rng.randbytes(32), 0xFFFFFFFF) for _ in range(length + 1)]
                for direction, access in (
                    ("read", lambda: env.raw_read(addr, length, size, burst, ident=2, user_value=user(DOMAIN))),
                    # logged with the domain in AxUSER, also for a privileged access of another owner
                    ("write", lambda: env.raw_write(addr, length, size, burst, beats, ident=3,
                                                    user_value=user(OTHER_DOMAIN, privileged=True))),
                ):
                    what = f"{shape} {direction} to {name} at {addr:#x}"
                    before = self.port_activity()
                    await access()
                    await ClockCycles(env.dut.clk_i, 30)
                    after = self.port_activity()
                    if after != before:
                        self.problems.append(f"{what}: ports moved from {before} to {after}")
                    await self.logged(what, exact=False)
                    self.bursts += 1
        await self.unchanged()
        await env.settle()
        self.finish()

    async def open_far_entries(self):
        regs = self.env.regs
        entries = [(23, Region(1, KIND_NONCACHEABLE, DRAM_LOG2, NONCACHEABLE_BASE, 0, DOMAIN, 1, 1)),
                   (24, Region(1, KIND_CACHEABLE, DRAM_LOG2, CACHEABLE_BASE, 0, DOMAIN, 1, 1)),
                   (25, Region(1, KIND_NONCACHEABLE, 32, window(self.remote_tile), 0, DOMAIN, 1, 1))]
        for index, entry in entries:
            await regs.program(index, entry)
            await regs.commit(index)

    async def open_targets(self):
        region = await self.open_scratchpad(index=SWEEP_INDEX, way=SWEEP_WAY, size_log2=SWEEP_LOG2)
        await self.write(region.base, self.rng.randbytes(1 << SWEEP_LOG2))
        self.scratchpad = region
        await self.open_far_entries()
        for base in (NONCACHEABLE_BASE, CACHEABLE_BASE):
            self.preload(base, self.rng.randbytes(2 * PAGE))
        self.targets = [
            ("scratchpad", region.base),
            ("its control alias", region.base | ALIAS),
            ("non-cacheable DRAM", NONCACHEABLE_BASE),
            ("cacheable DRAM", CACHEABLE_BASE),
            ("another tile's window", window(self.remote_tile)),
            ("DRAM with no region", UNMAPPED_DRAM),
            ("the own window with no region", window() + 4 * WAY_BYTES),
        ]

    async def unchanged(self):
        """Legal reads of every byte the bursts named in the scratchpad and its alias, and the memory image."""
        base = self.scratchpad.base
        await self.read(base, 1 << SWEEP_LOG2)
        for offset in (0, 0x100, PAGE + 0x100):
            await self.read((base + offset) | ALIAS, LINE_BYTES, size=3)
        before = self.port_activity()
        for base in (NONCACHEABLE_BASE, CACHEABLE_BASE):
            if self.dram().read(base, 2 * PAGE) != self.env.model.dram_bytes(base, 2 * PAGE):
                self.problems.append(f"memory at {base:#x} changed")
            for offset in (PAGE - LINE_BYTES, PAGE, PAGE + 0x100):
                await self.read(base + offset, LINE_BYTES)
        # the same count must see legal DRAM reads, or its silence above proved nothing
        assert self.port_activity() != before, "legal DRAM reads left the port counts unchanged"
        self.env.log.info("%d illegal bursts checked", self.bursts)


class CacheIllegalBursts(IllegalBursts, CacheTest):
    remote_tile = REMOTE_TILE

    def build_phase(self):
        self.env = BurstMemoryEnv("env", self)

    async def body(self):
        self.env.attach_remote_tile()
        await super().body()

    def port_activity(self):
        env = self.env
        return (len(env.port.history), len(env.port.w_beats), env.monitor.noc_out_flits, len(env.remote.received))

    def dram(self):
        return self.env.memory

    def preload(self, base, data):
        self.env.memory.write(base, data)
        self.env.model.load_dram(base, data)


@pyuvm.test()
class CacheRefusalIllegalBursts(CacheIllegalBursts):
    pass


class SpmIllegalBursts(IllegalBursts, SpmTest):
    env_class = SpmSweepEnv
    remote_tile = PEER_TILES[0]

    async def open_far_entries(self):
        await self.env.regs.write(reg.MEMORY_TILE, MEMORY_TILE)
        await super().open_far_entries()

    def port_activity(self):
        env = self.env
        return (env.monitor.noc_out_flits, len(env.memory_tile.received), len(env.received()))

    def dram(self):
        return self.env.memory_tile

    def preload(self, base, data):
        self.env.memory_tile.write(base, data)
        self.env.model.preload(base, data)


@pyuvm.test()
class SpmRefusalIllegalBursts(SpmIllegalBursts):
    pass
