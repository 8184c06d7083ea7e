import random
from collections import Counter

import pyuvm
from cocotb.triggers import ClockCycles

from dv.common.ram_inject import RamInjector
from dv.model import registers as reg
from dv.model.params import (
    ERR_ECC_UNCORRECTED,
    ERR_SLOTS_EXHAUSTED,
    LINE_BYTES,
    NUM_COUNTER_SLOTS,
    NUM_ERR_CLASSES,
    OKAY,
    REQ_NI_IN,
    SLVERR,
    ST_COUNTER,
    ST_INVALID,
    ST_SCRATCHPAD,
)
from dv.model.tile import region_for
from dv.net.packet import OP_RDATA, OP_WRITE, Header

from .env import SETS, TILE_ID, send_held, window
from .tb_busy_slots import PEER, RDATA_BYTES, BusySlotTest
from .tb_cache_memory import CacheTest
from .tb_cache_top import ALIAS, DOMAIN, WAY_BYTES, WAY_LOG2, CoreTest
from .tb_ecc_top import EccChecks
from .tb_spm_top import SpmTest

SLOT_MASK = NUM_COUNTER_SLOTS - 1
ENTRY_FLIPS = (2, 9)  # two payload bits of the entry, which SECDED detects and cannot correct
OVER_OFFSET = 16 * WAY_BYTES  # a second entry over the same way and sets, above the regions of single ways
HELD_FIRES = 12
WALK_POLLS = 5000


def way_region(way, offset=None, owner=DOMAIN, remote_write=0):
    """A region of one way's span, placed at way spans into the own window unless told otherwise."""
    base = window() + (way * WAY_BYTES if offset is None else offset)
    return region_for(base, WAY_LOG2, way, owner, 1, 1, 0, remote_write)


def lines_of(region, skip=()):
    return [line for line in range(region.base, region.limit, LINE_BYTES) if line not in skip]


class SlotDrops(EccChecks):
    """Bad tag entries, walks, and the claims that count the free counter slots."""

    # TAG ENTRIES

    async def bad_entry(self, line, way, bits=ENTRY_FLIPS):
        """The line's tag entry made uncorrectable in the RAM and in the model."""
        if not hasattr(self, "ram"):
            self.ram = RamInjector(self.env.dut, SETS)
        bank, bank_set, _ = self.ram.line_place(line)
        self.ram.flip_entry(bank, bank_set, way, list(bits))
        self.env.model.inject_tag(line, way)
        await self.planted()
        assert self.ram.judge_entry(bank, bank_set, way) == "uncorrectable", f"entry of {line:#x} not made bad"

    def entry_of(self, line, way):
        """(verdict, state) of the line's tag entry as the RAM holds it."""
        bank, bank_set, _ = self.ram.line_place(line)
        entry = self.ram.read_entry(bank, bank_set, way)
        return self.ram.judge_entry(bank, bank_set, way), entry >> self.ram.tag_bits & 0x7

    def entry_rewritten(self, lines, way, state):
        found = {line: self.entry_of(line, way) for line in lines}
        wrong = {hex(line): seen for line, seen in found.items() if seen != ("clean", state)}
        assert not wrong, f"entries not rewritten good in state {state}: {wrong}"

    async def probe(self, lines):
        """Loads of each bad line fail and are logged as ECC_UNCORRECTED, first at the first line's address."""
        for line in lines:
            answer = await self.read(line, 32)
            assert answer.resp == SLVERR, f"load of {line:#x} over a bad entry answered {answer.resp}"
        await self.check_error_log(ERR_ECC_UNCORRECTED, addr=lines[0], count=len(lines))

    async def bad_counter(self, line, way, value):
        """A COUNTER line holding value whose entry is then made uncorrectable and met by a load."""
        await self.counter(line, value)
        await self.bad_entry(line, way)
        await self.probe([line])

    # ERROR LOG

    async def clear_log(self):
        regs = self.env.regs
        await regs.write(reg.ERR_STATUS, (1 << NUM_ERR_CLASSES) - 1)
        for cls in range(NUM_ERR_CLASSES):
            await regs.write(reg.err_count(cls), 0)

    async def walk_reports(self):
        """Whether a walk's op reports the bad entry it rewrites is left open, so ECC_UNCORRECTED is only
        logged here. Every other class must be as the model has it. The log is then cleared."""
        env = self.env
        status = await env.regs.read(reg.ERR_STATUS, check=False)
        expected, _ = env.registers.read(reg.ERR_STATUS)
        others = ~(1 << ERR_ECC_UNCORRECTED)
        assert status & others == expected & others, f"ERR_STATUS {status:#x} after the walk, model {expected:#x}"
        count, first, source = await self.log_of(ERR_ECC_UNCORRECTED)
        env.log.info("ECC_UNCORRECTED after the walk: count %d, first %#x, source %#x", count, first, source)
        await self.clear_log()
        return count

    # WALKS

    async def start_walk(self, index, unlock):
        regs = self.env.regs
        await regs.write(reg.RECONF_CONTROL, index << 8 | int(unlock) << 1 | 1)
        for _ in range(WALK_POLLS):
            if not await regs.read(reg.RECONF_STATUS, check=False) & reg.COMMAND_BUSY:
                break
        status = await regs.read(reg.RECONF_STATUS)
        assert status == reg.COMMAND_DONE, f"walk of entry {index} ended with RECONF_STATUS {status:#x}"
        await regs.write(reg.ART_INDEX, index)
        await regs.read(reg.ART_ACTIVE_CTL)

    async def lock(self, index, region):
        await self.env.make_scratchpad(index, region)
        self.env.require_locked(region)

    # COUNTER SLOTS

    async def counter(self, line, value=0, domain=DOMAIN):
        answer = await self.store_word(line | ALIAS, ST_COUNTER, domain=domain)
        assert answer.resp == OKAY, f"COUNTER store to {line:#x} answered {answer.resp}"
        if value:
            await self.store_word(line + 8, value, domain=domain)

    async def claim_all(self, lines, held=0, domain=DOMAIN):
        """Lines made COUNTER in turn until every slot not held by another line is taken; each claim must
        succeed and the next one is refused, logged as SLOTS_EXHAUSTED at its beat. Returns the claimed lines."""
        free = NUM_COUNTER_SLOTS - held
        assert len(lines) > free
        claimed = lines[:free]
        refused = []
        for index, line in enumerate(claimed):
            beat = line | ALIAS | 8 * (index % 8)
            answer = await self.store_word(beat, ST_COUNTER, ident=index % 8, domain=domain)
            if answer.resp != OKAY:
                refused.append(line)
        assert not refused, f"{len(refused)} of {free} free slots refused, first at {refused[0]:#x}"
        await self.refused_claim(lines[free], domain)
        return claimed

    async def refused_claim(self, line, domain=DOMAIN):
        beat = line | ALIAS | 0x18
        answer = await self.store_word(beat, ST_COUNTER, domain=domain)
        assert answer.resp == SLVERR, f"COUNTER store with every slot held answered {answer.resp}"
        await self.check_error_log(ERR_SLOTS_EXHAUSTED, addr=beat, count=1)

    async def slot_of(self, line, domain=DOMAIN):
        word, resp = await self.load_word(line | ALIAS, domain=domain)
        assert resp == OKAY and word >> self.env.model.geometry.tag_bits & 0x7 == ST_COUNTER, (
            f"{line:#x} is not a COUNTER line: {word:#x}")
        return word & SLOT_MASK

    async def one_slot(self, dropped, claimed, domain=DOMAIN):
        """With every slot held, one claimed line leaves COUNTER, and the dropped line made COUNTER again takes
        that slot, the only free one; the freed line's claim is then refused."""
        freed = claimed[-1]
        slot = await self.slot_of(freed, domain)
        answer = await self.store_word(freed | ALIAS, ST_SCRATCHPAD, domain=domain)
        assert answer.resp == OKAY
        await self.counter(dropped, domain=domain)
        taken = await self.slot_of(dropped, domain)
        assert taken == slot, f"the dropped line took slot {taken}, the only free slot is {slot}"
        await self.refused_claim(freed, domain)


    async def relock_and_claim(self, index, region, dropped):
        """The way locked again: every slot is free for other lines, and the dropped line takes the last."""
        await self.lock(index, region)
        claimed = await self.claim_all(lines_of(region, skip=[dropped]))
        await self.one_slot(dropped, claimed)
        await self.env.settle()

    # RESET

    async def reset_in_traffic(self, first_addr, cycles):
        """A reset while the issued traffic runs; a read of first_addr offered in the first open cycle finds no
        region."""
        env = self.env
        dut = env.dut
        await ClockCycles(dut.clk_i, cycles)
        env.drive_reset(True)
        await ClockCycles(dut.clk_i, 4)
        env.reset_models()
        for peer in getattr(env, "peers", {}).values():
            peer.received.clear()
            peer.outbox.clear()
        await ClockCycles(dut.clk_i, 2)
        env.no_backpressure()
        env.drive_reset(False)
        first = self.issue_read(first_addr, 32, ident=3)
        await env.wait_for(first, "read offered in the first cycle after reset")
        assert first.data.resp == SLVERR, "a read after reset found a region"
        await env.settle()
        assert not env.monitor.reset_violations


class SlotDropTest(SlotDrops, CoreTest):
    """Scratchpad regions of single ways over the core port."""

    async def setup(self, way=5):
        """Reset, then a region over the whole way at entry 0."""
        await self.env.reset()
        self.ram = RamInjector(self.env.dut, SETS)
        region = way_region(way)
        await self.lock(0, region)
        return region


@pyuvm.test()
class DropByUnlock(SlotDropTest):
    """Interface specification, Where requests meet and Reconfiguration and maintenance: a COUNTER line whose
    entry is uncorrectable fails its ops and keeps its slot until an unlock walk rewrites the entry INVALID and
    drops the line with its slot. After the way is locked again, 64 other lines take every slot, a 65th claim
    is refused, and the dropped line made COUNTER again takes the one slot freed for it."""

    async def body(self):
        env = self.env
        region = await self.setup()
        line = region.base + 0x280
        await self.bad_counter(line, 5, 5)

        # every op on the line fails, control alias stores included
        answer = await self.store_word(line | ALIAS, ST_COUNTER)
        assert answer.resp == SLVERR
        answer = await self.store_word(line, 3)
        assert answer.resp == SLVERR
        count, _, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count == 2, f"{count} ECC_UNCORRECTED reports for two ops over the bad entry"
        await self.clear_log()

        await self.start_walk(0, unlock=True)
        await self.walk_reports()
        self.entry_rewritten([line], 5, ST_INVALID)
        await self.lock(0, region)
        self.entry_rewritten([line], 5, ST_SCRATCHPAD)
        await self.read(line, 64)
        claimed = await self.claim_all(lines_of(region, skip=[line]))
        await self.one_slot(line, claimed)
        await env.settle()


@pyuvm.test()
class WalkReportAtLine(SlotDropTest):
    """Interface specification, Error log: a tag error is logged at the address of its line. An unlock walk over
    a SCRATCHPAD line whose entry is uncorrectable rewrites it INVALID, and its op reports the entry at that
    line's address, here in a region placed five way spans into the window. How often a refused and retried op
    reports is not checked, only that the entry is reported and where."""

    async def body(self):
        env = self.env
        region = await self.setup()
        line = region.base + 0x280
        await self.write(line, bytes(range(64)))
        await self.bad_entry(line, 5)
        await self.probe([line])

        await self.start_walk(0, unlock=True)
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count >= 1, "the unlock walk's op over the bad entry made no ECC_UNCORRECTED report"
        assert first == line, f"the walk logged the bad entry at {first:#x}, not at its line {line:#x}"
        await self.walk_reports()
        self.entry_rewritten([line], 5, ST_INVALID)
        await env.settle()


@pyuvm.test()
class LockWalkReportAtLine(SlotDropTest):
    """Interface specification, Error log: a lock walk of a half-way region placed nine and a half way spans
    into the window, whose sets start mid-way, meets an uncorrectable entry of a line of its way and reports it
    at the address of the line it locks there. The line is then a zeroed SCRATCHPAD line."""

    async def body(self):
        env = self.env
        first_region = await self.setup()
        await self.start_walk(0, unlock=True)
        await self.clear_log()
        half = WAY_BYTES // 2
        region = region_for(window() + 9 * WAY_BYTES + half, WAY_LOG2 - 1, 5, DOMAIN, 1, 1, 0, 0)
        line = region.base + 0x1C0
        await self.bad_entry(line, 5)

        await self.lock(1, region)
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        assert count >= 1, "the lock walk's op over the bad entry made no ECC_UNCORRECTED report"
        assert first == line, f"the walk logged the bad entry at {first:#x}, not at its line {line:#x}"
        await self.walk_reports()
        self.entry_rewritten([line], 5, ST_SCRATCHPAD)
        answer = await self.read(line, 64)
        assert answer.resp == OKAY, f"load of the locked line answered {answer.resp}"
        answer = await self.read(first_region.base + 0x1C0, 32)
        assert answer.resp == SLVERR, "a line of the unlocked region still answered"
        await env.settle()


@pyuvm.test()
class DropByLockOver(SlotDropTest):
    """A lock walk of a second entry over the same way and sets rewrites the bad entry SCRATCHPAD and drops its
    COUNTER line, with two good COUNTER lines of the way, so every slot is free again."""

    async def body(self):
        env = self.env
        region = await self.setup()
        line = region.base + 0x1C0
        good = [region.base + 0x040, region.base + 0x300]
        for index, other in enumerate(good):
            await self.counter(other, 7 + index)
        await self.bad_counter(line, 5, 11)

        over = way_region(5, OVER_OFFSET)
        await self.lock(2, over)
        await self.walk_reports()
        self.entry_rewritten([line, *good], 5, ST_SCRATCHPAD)
        # both entries reach the same zeroed lines
        await self.read(line, 64)
        await self.read(over.base + 0x1C0, 64)
        await self.read(good[0] | ALIAS, 8, size=3)
        skip = [over.base + (line - region.base)]
        claimed = await self.claim_all(lines_of(over, skip=skip))
        await self.one_slot(line, claimed)
        await env.settle()


@pyuvm.test()
class DropByShrink(SlotDropTest):
    """An unlock of one of two regions shrinks the scratchpad: the bad COUNTER line and a good one of the
    unlocked way free their slots, and the counters of the other way keep their slots and values."""

    async def body(self):
        env = self.env
        dropped_region = await self.setup()
        kept_region = way_region(6)
        await self.lock(1, kept_region)
        line = dropped_region.base + 0x0C0
        good = dropped_region.base + 0x200
        kept = [kept_region.base + offset for offset in (0x000, 0x140, 0x380)]
        await self.counter(good, 21)
        for index, other in enumerate(kept):
            await self.counter(other, 100 + index)
        await self.bad_counter(line, 5, 9)

        await self.start_walk(0, unlock=True)
        await self.walk_reports()
        self.entry_rewritten([line, good], 5, ST_INVALID)
        answer = await self.read(line, 32)
        assert answer.resp == SLVERR, "a line of the unlocked region still answered"
        await self.clear_log()
        for other in kept:
            await self.read(other, 32)
            await self.read(other | ALIAS, 8, size=3)
        claimed = await self.claim_all(lines_of(kept_region, skip=kept), held=len(kept))

        # the way locked again: the dropped line takes the one slot freed for it
        await self.lock(0, dropped_region)
        await self.one_slot(line, claimed)
        await env.settle()


@pyuvm.test()
class ManyBadCountersOneWalk(SlotDropTest):
    """Random on the seed: several bad COUNTER lines and good ones of one way are dropped by one walk, an unlock
    with the way locked again on odd seeds and a lock of a second entry over the way on even ones, while the
    counters of another way keep their slots and values. Claims run under random B backpressure."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 71)
        ways = rng.sample(range(1, 16), 2)
        region = await self.setup(ways[0])
        kept_region = way_region(ways[1])
        await self.lock(1, kept_region)
        chosen = rng.sample(lines_of(region), rng.randint(2, 6) + rng.randint(1, 4))
        bad_count = rng.randint(2, min(6, len(chosen) - 1))
        bad, good = chosen[:bad_count], chosen[bad_count:]
        kept = rng.sample(lines_of(kept_region), rng.randint(1, 8))
        for line in good + kept:
            await self.counter(line, rng.getrandbits(64))
        for line in bad:
            await self.counter(line, rng.getrandbits(64))
            bits = rng.sample(range(3 + self.ram.tag_bits), 2)
            await self.bad_entry(line, ways[0], bits)
        await self.probe(bad)

        unlock = env.seed % 2 == 1
        env.log.info("ways %s, %d bad and %d good COUNTER lines, %d kept, %s", ways, len(bad), len(good), len(kept),
                     "unlock" if unlock else "lock over")
        if unlock:
            await self.start_walk(0, unlock=True)
            await self.walk_reports()
            self.entry_rewritten(chosen, ways[0], ST_INVALID)
            await self.lock(0, region)
        else:
            await self.lock(2, way_region(ways[0], OVER_OFFSET))
            await self.walk_reports()
        self.entry_rewritten(chosen, ways[0], ST_SCRATCHPAD)
        for line in kept:
            await self.read(line, 32)
        env.backpressure(0.3)
        claimed = await self.claim_all(lines_of(region, skip=bad), held=len(kept))
        env.no_backpressure()
        await self.one_slot(bad[0], claimed)
        await env.settle()


@pyuvm.test()
class ResetAfterDrop(SlotDropTest):
    """After an unlock has dropped a bad COUNTER line and every slot is claimed, a claimed line's entry turns
    bad and the tile is reset under core traffic on the counters. The reset walk rewrites every entry INVALID
    and frees every slot: a read offered in the first open cycle faults, and after the way is locked again 64
    lines take every slot."""

    async def body(self):
        env = self.env
        region = await self.setup()
        rng = random.Random(env.seed + 83)
        line = region.base + 0x280
        await self.bad_counter(line, 5, 5)
        await self.start_walk(0, unlock=True)
        await self.walk_reports()
        await self.lock(0, region)
        claimed = await self.claim_all(lines_of(region, skip=[line]))

        # a claimed line turns bad, then traffic over counters and plain lines, and the reset in its midst
        second = claimed[7]
        await self.bad_entry(second, 5)
        plain = lines_of(region, skip=claimed)
        env.backpressure(0.3)
        for _ in range(40):
            choice = rng.random()
            target = rng.choice(claimed)
            ident = rng.randrange(8)
            if choice < 0.4:
                self.issue_write(target, rng.randrange(1, 1000).to_bytes(8, "little"), ident=ident, size=3)
            elif choice < 0.6:
                self.issue_read(target, 32, ident=ident)
            elif choice < 0.7:
                self.issue_read(target | ALIAS, 8, ident=ident, size=3)
            else:
                self.issue_write(rng.choice(plain), rng.randbytes(64), ident=ident)
        await self.reset_in_traffic(second, rng.randrange(20, 80))
        self.entry_rewritten([line, second], 5, ST_INVALID)
        await self.clear_log()
        await self.relock_and_claim(0, region, second)


# MAINTENANCE


@pyuvm.test()
class MaintenanceLeavesBadCounter(SlotDrops, CacheTest):
    """Maintenance never touches a locked line or an uncorrectable entry: clean, invalidate and both by set and
    way, and a command by the line's address, end DONE and leave the bad COUNTER line with its entry and its
    slot, so 63 lines of another way take slots and the 64th is refused. Unlocking the bad line's way then
    frees its slot for one more claim."""

    async def body(self):
        env = self.env
        await env.reset()
        self.ram = RamInjector(env.dut, SETS)
        region = way_region(5)
        other_region = way_region(6)
        await self.lock(0, region)
        await self.lock(1, other_region)
        line = region.base + 0x340
        await self.bad_counter(line, 5, 13)

        for clean, invalidate in ((True, False), (False, True), (True, True)):
            status = await self.maintain(line, clean, invalidate, set_way=True, way=5)
            assert status == reg.COMMAND_DONE, f"maintenance by set and way ended {status:#x}"
        status = await self.maintain(line, True, True)
        assert status == reg.COMMAND_DONE, f"maintenance by address ended {status:#x}"
        assert self.entry_of(line, 5)[0] == "uncorrectable", "maintenance rewrote the bad entry"
        await self.clear_log()
        await self.probe([line])

        others = lines_of(other_region)
        claimed = await self.claim_all(others, held=1)
        await self.start_walk(0, unlock=True)
        await self.walk_reports()
        self.entry_rewritten([line], 5, ST_INVALID)
        await self.counter(others[len(claimed)])
        await self.refused_claim(others[len(claimed) + 1])
        claimed.append(others[len(claimed)])
        await self.lock(0, region)
        await self.one_slot(line, claimed)
        await env.settle()


@pyuvm.test()
class MaintSetWayReportAtLine(SlotDrops, CacheTest):
    """Interface specification, Error log and Reconfiguration and maintenance: a clean and invalidate by set and
    way, with only the set bits in MAINT_ADDR as the form asks, names a SCRATCHPAD line of a region five way
    spans into the window whose entry is uncorrectable. It leaves the line alone, and a report of the entry
    names the line's address."""

    async def body(self):
        env = self.env
        await env.reset()
        self.ram = RamInjector(env.dut, SETS)
        region = way_region(5)
        await self.lock(0, region)
        line = region.base + 0x340
        await self.write(line, bytes(range(64)))
        await self.bad_entry(line, 5)
        await self.probe([line])
        await self.clear_log()

        status = await self.maintain(line & (WAY_BYTES - 1), True, True, set_way=True, way=5)
        assert status == reg.COMMAND_DONE, f"maintenance by set and way ended {status:#x}"
        count, first, _ = await self.log_of(ERR_ECC_UNCORRECTED)
        env.log.info("ECC_UNCORRECTED after the maintenance: count %d, first %#x", count, first)
        assert count == 0 or first == line, f"the maintenance logged the bad entry at {first:#x}, not at {line:#x}"
        assert self.entry_of(line, 5)[0] == "uncorrectable", "maintenance rewrote the bad entry"
        await self.clear_log()
        await env.settle()


# BUSY COUNTERS


class BusyDropTest(SlotDrops, BusySlotTest):
    def take_some_notifications(self):
        """Notifications that reached the peers, each one the model sends; fewer may arrive, because a drain
        that reads a line over a bad entry is not specified. Both lists are then cleared."""
        env = self.env
        expected = Counter(sent.key() for sent in env.model.sent)
        seen = Counter((packet.header.pack(), packet.payload()[0]) for packet in env.received())
        extra = seen - expected
        assert not extra, f"{sum(extra.values())} notifications the model does not send"
        env.log.info("%d of %d notifications arrived", sum(seen.values()), sum(expected.values()))
        env.model.sent.clear()
        for peer in env.peers.values():
            peer.received.clear()


@pyuvm.test()
class DropWithPendingFires(BusyDropTest):
    """A bad COUNTER line whose slot holds twelve fires the network does not take: the unlock's op on it waits
    until the slot is idle, so the walk stays BUSY while the output is held. Once it flows the walk ends DONE,
    and every slot is free after the way is locked again."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_regions(way=8)
        line = region.base + 0x2C0
        await self.make_counter(line)
        self.hold_output()
        await self.fire(line, HELD_FIRES)
        await self.bad_entry(line, 8)
        await self.probe([line])

        env.registers.hold_walks = True
        await self.reconfigure(1, unlock=True)
        await self.hold_busy(1500)
        env.registers.hold_walks = False
        self.release_output()
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await ClockCycles(env.dut.clk_i, 500)
        self.take_some_notifications()
        await self.walk_reports()
        self.entry_rewritten([line], 8, ST_INVALID)
        await self.relock_and_claim(1, region, line)


@pyuvm.test()
class DropWithPendingAdd(BusyDropTest):
    """A peer's RDATA crediting a bad COUNTER line is held by the network after its head and two data flits, so
    its add was looked up before the unlock's removal and the walk waits for it. The add meets the bad entry,
    fails and is logged as ECC_UNCORRECTED with the network input's source, so nothing fires. The walk then
    drops the line and every slot is free after the way is locked again."""

    async def body(self):
        env = self.env
        await env.reset()
        region = await self.open_regions(way=6, remote_write=1)
        line = region.base + 0x240
        await self.make_counter(line)
        await self.store_word(line + 8, -RDATA_BYTES)
        await self.bad_entry(line, 6)
        await self.probe([line])

        # The model is not told of the RDATA: its rows land in lines that the walk makes cache, and its add fails
        header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_RDATA, length=RDATA_BYTES - 1,
                        domain=DOMAIN, target=region.base, ack_addr=line)
        pause = await send_held(env.dut.clk_i, env.network, env.inject, header, bytes(range(RDATA_BYTES)))
        env.registers.hold_walks = True
        await self.reconfigure(1, unlock=True)
        await ClockCycles(env.dut.clk_i, 20)
        await env.regs.read(reg.ART_ACTIVE_CTL)
        await self.hold_busy(1000)
        env.network.resume(pause)
        env.registers.hold_walks = False
        env.registers.finish_walk()
        assert await self.wait_walk() == reg.COMMAND_DONE
        await ClockCycles(env.dut.clk_i, 300)
        assert not env.received(), f"the failed add notified: {[str(packet) for packet in env.received()[:2]]}"

        count, first, source = await self.log_of(ERR_ECC_UNCORRECTED)
        expected_source = REQ_NI_IN << 11 | PEER << 4 | DOMAIN
        assert count >= 1 and (first, source) == (line, expected_source), (
            f"ECC_UNCORRECTED count {count}, first at {first:#x} from {source:#x}; the add's report at {line:#x} "
            f"from {expected_source:#x} expected")
        await self.clear_log()
        self.entry_rewritten([line], 6, ST_INVALID)
        await self.relock_and_claim(1, region, line)


# SPM BUILD


@pyuvm.test()
class SpmBadCounterUntilReset(SlotDrops, SpmTest):
    """The spm build has no walk, so a COUNTER line whose entry turns uncorrectable holds its slot until reset:
    walk and maintenance starts are refused, 63 other lines take slots and the 64th is refused. A reset under
    core traffic and peer packets rewrites the entry as a zeroed SCRATCHPAD line and frees every slot."""

    async def body(self):
        env = self.env
        await env.reset()
        rng = random.Random(env.seed + 89)
        way = 4
        (region,) = await self.open_ways([way])
        line = region.base + 0x30C0
        await self.bad_counter(line, way, 40)

        regs = env.regs
        await regs.write(reg.RECONF_CONTROL, way << 8 | 1 << 1 | 1)
        await regs.read(reg.RECONF_STATUS)
        await regs.write(reg.MAINT_CONTROL, 5 << 8 | 0b1111)
        await regs.read(reg.MAINT_STATUS)
        claimed = await self.claim_all(lines_of(region, skip=[line]), held=1)

        env.backpressure(0.3)
        for _ in range(32):
            target = rng.choice(claimed)
            ident = rng.randrange(8)
            if rng.random() < 0.5:
                self.issue_write(target, rng.randrange(1, 1000).to_bytes(8, "little"), ident=ident, size=3)
            else:
                self.issue_read(target, 64, ident=ident)
        # peer WRITEs without acknowledgment into plain lines that no core access reads
        for index in range(4):
            header = Header(dest_tile=TILE_ID, source_tile=PEER, opcode=OP_WRITE, length=255, domain=DOMAIN,
                            target=region.base + 0x4000 + 0x100 * index)
            env.inject(header, bytes(range(256)))
        await self.reset_in_traffic(line, rng.randrange(20, 60))
        self.entry_rewritten([line], way, ST_SCRATCHPAD)
        await self.clear_log()

        (region,) = await self.open_ways([way])
        await self.read(line, 64)
        claimed = await self.claim_all(lines_of(region, skip=[line]))
        await self.one_slot(line, claimed)
        await env.settle()
