"""Operation kinds of the random four-tile traffic whose memory transactions the memory side answers with
SLVERR or DECERR."""

import functools

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import registers as reg
from dv.model.params import DECERR, ERR_LOCAL_ACCESS, ERR_POISON
from dv.net.packet import window

from .env import WatchdogExpired
from .software import (
    COUNTER_STICKY,
    OKAY,
    SLVERR,
    ST_COMMAND,
    ST_SCRATCHPAD,
    command,
    counter,
    counter_value,
    line_state,
    make_state,
)

LINE = 64
ROW = 32
PACKET = 256
SOURCE_BURST = 512
MEMORY_ERROR_KINDS = ("refill_error", "writeback_error", "dram_error", "uncached_error")
WRITEBACK_PATHS = ("clean", "clean_then_invalidate", "evict", "walk")
# a failure ACK that loops back inside a tile is not seen on the network, so we give it this long to land
ACK_GRACE = 1500


def _rows(addr, nbytes):
    return range(addr - addr % ROW, addr + nbytes, ROW)


def _lines(addr, nbytes):
    return range(addr - addr % LINE, addr + nbytes, LINE)


def _cut(addr, nbytes, boundary):
    """(address, bytes) pieces of a range cut at multiples of boundary, such as the beats of a core burst."""
    pieces = []
    end = addr + nbytes
    while addr < end:
        stop = min(addr - addr % boundary + boundary, end)
        pieces.append((addr, stop - addr))
        addr = stop
    return pieces


async def _all(op, coroutines):
    """Results of coroutines run at once, as subtasks that a reset of the op's tile cancels."""
    tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]
    op.subtasks += tasks
    return [await task for task in tasks]


def _counted(generator):
    """With one worker per tile, a tile's local access errors come from its running op alone, so the errors
    of the op are counted as it ends."""

    @functools.wraps(generator)
    async def counted(self, op, rng, others):
        if self.workers != 1:
            return await generator(self, op, rng, others)
        agent = self.agent(op.origin)
        state = self.tiles[op.origin]
        before = await agent.read_reg(reg.err_count(ERR_LOCAL_ACCESS))
        mark = state.expected.get(ERR_LOCAL_ACCESS, 0), state.incarnation
        ran = await generator(self, op, rng, others)
        await ClockCycles(self.env.dut.clk_i, 50)
        if mark[1] == state.incarnation:
            logged = await agent.read_reg(reg.err_count(ERR_LOCAL_ACCESS)) - before
            predicted = state.expected.get(ERR_LOCAL_ACCESS, 0) - mark[0]
            self.check(logged == predicted, f"tile {op.origin} {op.kind}: {logged} local access errors logged, "
                       f"{predicted} predicted")
        return ran

    return counted


class MemoryErrorTraffic:
    """Kinds that give a cache tile's memory side an error map over DRAM the op owns, predict what the core,
    the counters, the network and memory must then show, and leave the tile working with the map cleared.
    Every failed memory transaction is logged once as a local access error of the tile."""

    def memory_parts(self, tile):
        return self.tiles[tile], self.tiles[tile].memory, self.monitors.get(tile)

    # NON-CACHEABLE BEATS

    @_counted
    async def op_uncached_error(self, op, rng, others):
        """Core loads and stores in a non-cacheable zone with failing rows: a beat of such a row answers
        SLVERR and changes nothing, the other beats of the burst take effect, and each failed beat is one
        failed transaction."""
        state, memory, _ = self.memory_parts(op.origin)
        zones = self.take_area(op, op.origin, "dma")
        if zones is None:
            return False
        agent = self.agent(op.origin)
        base = traffic.dma_addr(op.origin, zones[0])
        failing = {}
        for row in rng.sample(range(base, base + traffic.ZONE, ROW), rng.randrange(1, 4)):
            failing[row] = rng.choice([(True, False), (False, True), (True, True)])
            memory.set_errors(row, row + ROW, rng.choice([SLVERR, DECERR]), *failing[row])
        since = memory.cycle
        predicted = 0
        try:
            for _ in range(rng.randrange(3, 9)):
                offset, nbytes = traffic._span(rng, 0, traffic.ZONE, limit=96)
                addr = base + offset
                size = rng.choice([5, 5, 3, 2, 0]) if nbytes <= 8 else 5
                store = rng.random() < 0.5
                beats = _cut(addr, nbytes, 1 << size)
                bad = [beat for beat in beats if failing.get(beat[0] - beat[0] % ROW, (False, False))[int(store)]]
                expected = SLVERR if bad else OKAY
                where = f"tile {op.origin} non-cacheable {'store' if store else 'load'} {addr:#x}+{nbytes} size {size}"
                if store:
                    data = bytes(rng.randrange(256) for _ in range(nbytes))
                    resp = await agent.write(addr, data, ident=rng.randrange(8), size=size)
                    for low, count in beats:
                        if (low, count) not in bad:
                            state.dma.write(low, data[low - addr : low - addr + count])
                    self.check(bytes(memory.read(base, traffic.ZONE)) == state.dma.read(base, traffic.ZONE),
                               f"{where}: memory differs after the store's answer")
                else:
                    data, resp = await agent.read(addr, nbytes, ident=rng.randrange(8), size=size)
                    for low, count in beats:
                        got = bytes(data[low - addr : low - addr + count])
                        if (low, count) not in bad and got != state.dma.read(low, count):
                            self.fail(f"{where}: beat at {low:#x} reads {got.hex()}, expected "
                                      f"{state.dma.read(low, count).hex()}")
                self.check(resp == expected, f"{where} answered {resp}, expected {expected}")
                self.expect_error(op.origin, ERR_LOCAL_ACCESS, len(bad))
                predicted += len(bad)
        finally:
            memory.clear_errors(base, base + traffic.ZONE)
        failed = memory.failures(base, base + traffic.ZONE, since)
        self.log("tile %d non-cacheable errors in %#x: %d failed beats", op.origin, base, predicted)
        self.check(len(failed) == predicted, f"tile {op.origin} non-cacheable zone {base:#x}: {len(failed)} "
                   f"transactions failed in memory, {predicted} beats predicted to fail")
        data, resp = await agent.read(base, traffic.ZONE, ident=rng.randrange(8))
        self.check(resp == OKAY and bytes(data) == state.dma.read(base, traffic.ZONE),
                   f"tile {op.origin} non-cacheable zone {base:#x} after its errors: answered {resp} or differs")
        return True

    # REFILLS

    async def cached_lines(self, op, count):
        """count consecutive cached zones of the origin, their lines out of the cache and memory holding them
        as the model has them; None when taken."""
        state = self.tiles[op.origin]
        zones = self.take_area(op, op.origin, "cached", count)
        if zones is None:
            return None
        state.cached_written.update(zones)
        lines = [traffic.cached_addr(op.origin, zone) + LINE * index for zone in zones
                 for index in range(traffic.ZONE // LINE)]
        for line in lines:
            await self.maintain(op.origin, line, invalidate=True)
        return lines

    @_counted
    async def op_refill_error(self, op, rng, others):
        """Cached loads and stores on lines whose refill reads fail: loads answer SLVERR, also when they wait
        with others in one MSHR; stores answer OKAY and reach memory under their strobes, unless the line's
        writes fail too, which loses them. Nothing is installed, and the line refills again later."""
        state, memory, monitor = self.memory_parts(op.origin)
        lines = await self.cached_lines(op, rng.randrange(1, 3))
        if lines is None:
            return False
        agent = self.agent(op.origin)
        failing = rng.sample(lines, rng.randrange(1, 4))
        lost = {line for line in failing if rng.random() < 0.3}
        before = {line: state.dram.read(line, LINE) for line in lost}
        since = memory.cycle
        touched = set()
        stored = set()
        what = f"tile {op.origin} refill errors on {[hex(line) for line in failing]}, writes lost on " \
               f"{[hex(line) for line in lost]}"
        try:
            for line in failing:
                for row in rng.choice([(0,), (1,), (0, 1)]):
                    low = line + ROW * row
                    memory.set_errors(low, low + ROW, rng.choice([SLVERR, DECERR]), reads=True, writes=line in lost)
            for _ in range(rng.randrange(4, 10)):
                if rng.random() < 0.3:
                    await self.loads_in_one_refill(op, rng, rng.choice(failing), touched, stored)
                    continue
                zone_base = rng.choice(lines[:: traffic.ZONE // LINE])
                offset, nbytes = traffic._span(rng, 0, traffic.ZONE, limit=96)
                addr = zone_base + offset
                hits = set(_lines(addr, nbytes)) & set(failing)
                touched |= hits
                ident = rng.randrange(8)
                where = f"{what}: {{}} {addr:#x}+{nbytes}"
                if rng.random() < 0.5:
                    data = bytes(rng.randrange(256) for _ in range(nbytes))
                    resp = await agent.write(addr, data, ident=ident)
                    self.check(resp == OKAY, where.format("store") + f" answered {resp}")
                    state.dram.write(addr, data)
                    stored |= hits
                else:
                    data, resp = await agent.read(addr, nbytes, ident=ident)
                    self.check(resp == (SLVERR if hits else OKAY), where.format("load") + f" answered {resp}")
                    for line in _lines(addr, nbytes):
                        if line in hits:
                            continue
                        low, high = max(line, addr), min(line + LINE, addr + nbytes)
                        got = bytes(data[low - addr : high - addr])
                        self.check(got == state.dram.read(low, high - low),
                                   where.format("load") + f": line {line:#x} reads {got.hex()}")
            for line in lost:
                state.dram.write(line, before[line])
            # a clean by address waits for the MSHR, and so for the write of the merged stores
            for line in lines:
                await self.maintain(op.origin, line, invalidate=True)
            failed = [item for line in failing for item in memory.failures(line, line + LINE, since)]
        finally:
            for line in failing:
                memory.clear_errors(line, line + LINE)
        for line in touched:
            reads = [item for item in failed if not item.write and item.addr == line]
            self.check(reads, f"{what}: no refill of {line:#x} failed")
        for line in stored & lost:
            writes = [item for item in failed if item.write and item.addr == line]
            self.check(writes, f"{what}: the stores merged into {line:#x} were not written")
        self.expect_error(op.origin, ERR_LOCAL_ACCESS, len(failed))
        for line in failing:
            refills = len(monitor.refills_of(line)) if monitor else 0
            data, resp = await agent.read(line, LINE, ident=rng.randrange(8))
            self.check(resp == OKAY and bytes(data) == state.dram.read(line, LINE),
                       f"{what}: {line:#x} after the errors answered {resp}, {bytes(data).hex()}")
            if monitor:
                self.check(len(monitor.refills_of(line)) > refills, f"{what}: {line:#x} hit without a refill")
        self.log("%s: %d failed transactions", what, len(failed))
        return True

    async def loads_in_one_refill(self, op, rng, line, touched, stored):
        """Loads of one failing line at once, maybe with a store: every load answers SLVERR, the store OKAY."""
        agent = self.agent(op.origin)
        state = self.tiles[op.origin]
        spans = [traffic._span(rng, 0, LINE) for _ in range(rng.randrange(2, 4))]
        idents = rng.sample(range(8), len(spans) + 1)
        accesses = [agent.read(line + offset, nbytes, ident=ident) for (offset, nbytes), ident in zip(spans, idents)]
        data = None
        if rng.random() < 0.5:
            start, nbytes = traffic._span(rng, 0, LINE)
            data = bytes(rng.randrange(256) for _ in range(nbytes))
            accesses.append(agent.write(line + start, data, ident=idents[-1]))
        answers = await _all(op, accesses)
        touched.add(line)
        for (_, resp), (offset, nbytes) in zip(answers, spans):
            self.check(resp == SLVERR, f"tile {op.origin} load {line + offset:#x}+{nbytes} waiting on a failing "
                       f"refill answered {resp}")
        if data is not None:
            self.check(answers[-1] == OKAY, f"tile {op.origin} store to {line:#x} beside failing loads answered "
                       f"{answers[-1]}")
            state.dram.write(line + start, data)
            stored.add(line)

    # WRITE-BACKS

    @_counted
    async def op_writeback_error(self, op, rng, others):
        """Stores make lines DIRTY whose writes fail, then an eviction, a clean by address or a lock walk
        writes them back: the data is lost, memory keeps its older copy, and the line is read from it again
        once the error is gone. Loads of those lines would see either copy, so the op only stores to them."""
        state, memory, _ = self.memory_parts(op.origin)
        path = rng.choice(WRITEBACK_PATHS)
        if path == "walk" and state.walking:
            path = "clean"
        # the walk region is reserved from here, as op_walk does
        state.walking |= path == "walk"
        try:
            return await self.failing_writebacks(op, rng, path)
        finally:
            if path == "walk":
                state.walking = False

    async def failing_writebacks(self, op, rng, path):
        state, memory, _ = self.memory_parts(op.origin)
        lines = await self.cached_lines(op, rng.randrange(1, 3))
        if lines is None:
            return False
        agent = self.agent(op.origin)
        failing = rng.sample(lines, rng.randrange(1, len(lines) + 1))
        good = [line for line in lines if line not in failing]
        before = {line: state.dram.read(line, LINE) for line in failing}
        what = f"tile {op.origin} write-back errors ({path}) on {[hex(line) for line in failing]}"
        since = memory.cycle
        try:
            for line in failing:
                memory.set_errors(line, line + LINE, rng.choice([SLVERR, DECERR]), reads=False, writes=True)
            for line in failing + rng.sample(good, min(len(good), 2)):
                for _ in range(rng.randrange(1, 4)):
                    offset, nbytes = traffic._span(rng, 0, LINE)
                    data = bytes(rng.randrange(256) for _ in range(nbytes))
                    resp = await agent.write(line + offset, data, ident=rng.randrange(8))
                    self.check(resp == OKAY, f"{what}: store to {line + offset:#x}+{nbytes} answered {resp}")
                    state.dram.write(line + offset, data)
                if line in good:
                    data, resp = await agent.read(line, LINE, ident=rng.randrange(8))
                    self.check(resp == OKAY and bytes(data) == state.dram.read(line, LINE),
                               f"{what}: good line {line:#x} answered {resp}, {bytes(data).hex()}")
            for line in failing:
                state.dram.write(line, before[line])
            if path == "clean_then_invalidate":
                # the failed clean leaves the line CLEAN with the lost bytes, so nothing loads it here
                for line in failing:
                    await self.maintain(op.origin, line, invalidate=False)
            elif path == "evict":
                await self.evict_sets(op, rng)
            elif path == "walk":
                await self.walk(op, rng)
            cleaning = memory.cycle
            for line in lines:
                await self.maintain(op.origin, line, invalidate=True)
            failed = [item for line in failing for item in memory.failures(line, line + LINE, since)]
            if path == "clean_then_invalidate":
                again = [hex(item.addr) for item in failed if item.cycle >= cleaning]
                self.check(not again, f"{what}: lines written again after their failed clean, so not CLEAN: {again}")
        finally:
            for line in failing:
                memory.clear_errors(line, line + LINE)
        self.check(all(item.write for item in failed), f"{what}: a read failed")
        for line in failing:
            self.check(any(item.addr == line for item in failed), f"{what}: {line:#x} was never written back")
        self.expect_error(op.origin, ERR_LOCAL_ACCESS, len(failed))
        for line in failing:
            data, resp = await agent.read(line, LINE, ident=rng.randrange(8))
            self.check(resp == OKAY and bytes(data) == before[line],
                       f"{what}: {line:#x} after the lost write-back answered {resp}, {bytes(data).hex()}, "
                       f"expected memory's older {before[line].hex()}")
        early = sum(1 for item in failed if item.cycle < cleaning)
        self.log("%s: %d failed write-backs, %d before the final clean", what, len(failed), early)
        return True

    async def evict_sets(self, op, rng):
        """Loads of further cached zones of the origin, whose lines share the sets of every cached zone, so
        that victims are chosen there; zones that other ops hold are left alone."""
        state = self.tiles[op.origin]
        zones = []
        for _ in range(rng.randrange(4, 9)):
            taken = self.take_area(op, op.origin, "cached")
            if taken is None:
                break
            zones += taken
        agent = self.agent(op.origin)
        for zone in zones:
            base = traffic.cached_addr(op.origin, zone)
            loads = [agent.read(base + LINE * index, LINE, ident=index) for index in range(traffic.ZONE // LINE)]
            answers = await _all(op, loads)
            for index, (data, resp) in enumerate(answers):
                line = base + LINE * index
                self.check(resp == OKAY and bytes(data) == state.dram.read(line, LINE),
                           f"tile {op.origin} load of {line:#x} to evict answered {resp}, {bytes(data).hex()}")

    # DRAM TRANSFERS

    @_counted
    async def op_dram_error(self, op, rng, others):
        if rng.random() < 0.5:
            return await self.failing_dram_source(op, rng, others)
        return await self.failing_dram_destination(op, rng)

    async def failing_dram_source(self, op, rng, others):
        """A transfer from own non-cacheable zones with failing source rows into a zone of the own or another
        tile. Toward another tile a failed beat poisons every packet holding a byte of its row: the receiver
        answers it with a failure ACK and logs poison, and its destination bytes are old or new. Into the own
        tile a failed burst writes its other rows and credits none of its bytes. Each failed burst is logged
        once, and the counter gains the other bytes and keeps its sticky error."""
        state, memory, _ = self.memory_parts(op.origin)
        dest = rng.choice(others + [op.origin])
        ack = rng.choice([dest, op.origin])
        if not self.involve(op, dest, ack):
            return False
        count = rng.randrange(1, 5)
        sources = self.take_area(op, op.origin, "dma", count)
        size = rng.randrange(1, count * traffic.ZONE + 1)
        dest_offset = rng.randrange(traffic.ZONE)
        zones = self.take_zones(op, dest, -(-(dest_offset + size) // traffic.ZONE))
        command_line = self.take_line(op, op.origin)
        ack_line = self.take_line(op, ack)
        if sources is None or zones is None or command_line is None or ack_line is None:
            return False
        source = traffic.dma_addr(op.origin, sources[0]) + rng.randrange(count * traffic.ZONE - size + 1)
        dest_addr = traffic.zone_addr(dest, zones[0]) + dest_offset
        data = state.dma.read(source, size)
        dest_agent = self.agent(dest)
        old = dest_agent.reference.read(dest_addr, size)
        rows = list(_rows(source, size))
        bad = set(rng.sample(rows, min(len(rows), rng.randrange(1, 3))))
        # bursts end at 512-byte boundaries of the source, packets at 256-byte boundaries of the destination
        bursts = [piece for piece in _cut(source, size, SOURCE_BURST) if set(_rows(*piece)) & bad]
        packets = _cut(dest_addr, size, PACKET)
        poisoned = [(low, nbytes) for low, nbytes in packets if set(_rows(source + low - dest_addr, nbytes)) & bad]
        failing = poisoned
        if dest == op.origin:
            # Own-tile data is written by NI-out with no packet, and a failed burst credits none of its bytes
            failing = [(low - source + dest_addr, nbytes) for low, nbytes in bursts]
            poisoned = []
        failed_bytes = sum(nbytes for _, nbytes in failing)
        what = (f"tile {op.origin} DRAM transfer {source:#x} -> {dest_addr:#x}+{size}, ack on {ack}, failing rows "
                f"{sorted(hex(row) for row in bad)}")
        poison_before = await dest_agent.read_reg(reg.err_count(ERR_POISON))
        # a reset that cuts the op leaves the receiver's count of its poisoned packets open
        if dest != op.origin:
            op.may_log.extend([(dest, ERR_POISON)] * len(poisoned))
        since = memory.cycle
        for row in bad:
            memory.set_errors(row, row + ROW, rng.choice([SLVERR, DECERR]))
        try:
            await make_state(self.agent(op.origin), command_line, ST_COMMAND)
            await counter(self.agent(ack), ack_line, -size)
            entry = self.ledger.start(dest_addr, size, ack_line)
            try:
                answers = await command(self.agent(op.origin), command_line, size, source, dest_addr, ack_line,
                                        order=rng.sample(range(4), 4), ident=rng.randrange(8))
                self.check(answers == [OKAY] * 4, f"{what}: argument stores answered {answers}")
                await self.settle_counter(ack, ack_line, -failed_bytes, what)
                if ack != dest:
                    await self.failure_acks(ack_line, len(poisoned), what)
                else:
                    await ClockCycles(self.env.dut.clk_i, ACK_GRACE)
                await self.sticky(ack, ack_line, what)
            finally:
                self.ledger.finish(entry)
        finally:
            for row in bad:
                memory.clear_errors(row, row + ROW)
        failed = memory.failures(source, source + size, since)
        self.check(len(failed) == len(bursts), f"{what}: {len(failed)} bursts failed in memory, "
                   f"{len(bursts)} predicted")
        self.expect_error(op.origin, ERR_LOCAL_ACCESS, len(bursts))
        self.log("%s: %d failed bursts, %d poisoned packets", what, len(bursts), len(poisoned))
        if dest != op.origin:
            self.check(all(landed == 1 for landed in entry.landed),
                       f"{what}: landings per byte {sorted(set(entry.landed))}")
            self.check(entry.poisoned == len(poisoned), f"{what}: {entry.poisoned} packets poisoned, "
                       f"{len(poisoned)} predicted")
            if ack != dest:
                self.check(entry.acked == size - failed_bytes, f"{what}: {entry.acked} bytes acked")
        poison = await dest_agent.read_reg(reg.err_count(ERR_POISON))
        self.check(poison - poison_before >= len(poisoned), f"{what}: tile {dest} logged "
                   f"{poison - poison_before} poisoned packets, {len(poisoned)} predicted")
        # one POISON per poisoned packet at its receiver, compared exactly at the end of the run
        op.may_log.clear()
        self.expect_error(dest, ERR_POISON, len(poisoned))
        await self.failed_bytes_landed(dest, dest_addr, data, old, failing, what)
        await self.free_counter(ack, ack_line, what)
        return True

    async def settle_counter(self, tile, line, expected, what, limit=40000):
        """The ack counter reaches expected and stays there."""
        agent = self.agent(tile)
        value = None
        for _ in range(limit // 64):
            value = await counter_value(agent, line)
            if value == expected:
                break
            await ClockCycles(self.env.dut.clk_i, 64)
        else:
            raise WatchdogExpired(f"{what}: counter {line:#x} reads {value}, expected {expected}")
        await ClockCycles(self.env.dut.clk_i, 200)
        value = await counter_value(agent, line)
        self.check(value == expected, f"{what}: counter {line:#x} went on to {value} from {expected}")

    async def sticky(self, tile, line, what):
        """Once every failure has come in, the counter's sticky error is set."""
        _, meta = await line_state(self.agent(tile), line)
        self.check(meta & COUNTER_STICKY, f"{what}: counter {line:#x} has no sticky error")

    async def failure_acks(self, line, count, what, limit=6000):
        """Failure ACKs that cross the network to the counter: exactly count, taken off the scoreboard."""
        acks = self.env.acks
        for _ in range(limit // 16):
            if acks.failed_acks[line] >= count:
                break
            await ClockCycles(self.env.dut.clk_i, 16)
        await ClockCycles(self.env.dut.clk_i, 200)
        seen = acks.failed_acks.pop(line, 0)
        self.check(seen == count, f"{what}: {seen} failure ACKs to {line:#x}, {count} predicted")

    async def failed_bytes_landed(self, dest, dest_addr, data, old, poisoned, what):
        """Bytes of unpoisoned packets are the source's, each byte of a poisoned one old or new; then the
        destination's core writes the poisoned packets' bytes, so the zone is known again."""
        agent = self.agent(dest)
        size = len(data)
        landed, resp = await agent.read(dest_addr, size)
        landed = bytes(landed)
        self.check(resp == OKAY, f"{what}: destination read answered {resp}")
        inside = [False] * size
        for low, nbytes in poisoned:
            for index in range(low - dest_addr, low - dest_addr + nbytes):
                inside[index] = True
        wrong = [index for index in range(size)
                 if landed[index] != data[index] and (not inside[index] or landed[index] != old[index])]
        if wrong:
            index = wrong[0]
            self.fail(f"{what}: {len(wrong)} destination bytes wrong, first at {dest_addr + index:#x}: "
                      f"{landed[index]:#04x}, source {data[index]:#04x}, old {old[index]:#04x}")
        for low, nbytes in poisoned:
            piece = data[low - dest_addr : low - dest_addr + nbytes]
            resp = await agent.write(low, piece)
            self.check(resp == OKAY, f"{what}: store over the poisoned packet at {low:#x} answered {resp}")
        agent.reference.write(dest_addr, data)

    async def free_counter(self, tile, line, what):
        """The line leaves COUNTER, which frees its slot and, at its next use as a counter, the sticky error."""
        agent = self.agent(tile)
        await make_state(agent, line, ST_SCRATCHPAD)
        state, _ = await line_state(agent, line)
        self.check(state == ST_SCRATCHPAD, f"{what}: counter {line:#x} did not leave COUNTER")

    async def failing_dram_destination(self, op, rng):
        """A transfer from the own scratchpad into own non-cacheable zones with failing rows. Each packet is
        one write burst, and a burst over a failing row is answered with an error: it stores nothing (the
        memory side's choice), adds nothing to the counter, sets its sticky error and is logged once."""
        state, memory, _ = self.memory_parts(op.origin)
        agent = self.agent(op.origin)
        count = rng.randrange(1, 5)
        dest_offset = rng.randrange(traffic.ZONE)
        size = rng.randrange(1, count * traffic.ZONE - dest_offset + 1)
        zones = self.take_area(op, op.origin, "dma", count)
        command_line = self.take_line(op, op.origin)
        ack_line = self.take_line(op, op.origin)
        if zones is None or command_line is None or ack_line is None:
            return False
        source = window(op.origin) + rng.randrange(traffic.SOURCE_ZONES * traffic.ZONE - size + 1)
        dest_addr = traffic.dma_addr(op.origin, zones[0]) + dest_offset
        data = agent.reference.read(source, size)
        rows = list(_rows(dest_addr, size))
        bad = set(rng.sample(rows, min(len(rows), rng.randrange(1, 3))))
        packets = _cut(dest_addr, size, PACKET)
        failing = [(low, nbytes) for low, nbytes in packets if set(_rows(low, nbytes)) & bad]
        failed_bytes = sum(nbytes for _, nbytes in failing)
        what = (f"tile {op.origin} transfer {source:#x} -> DRAM {dest_addr:#x}+{size}, failing rows "
                f"{sorted(hex(row) for row in bad)}")
        since = memory.cycle
        for row in bad:
            memory.set_errors(row, row + ROW, rng.choice([SLVERR, DECERR]), reads=False, writes=True)
        try:
            await make_state(agent, command_line, ST_COMMAND)
            await counter(agent, ack_line, -size)
            answers = await command(agent, command_line, size, source, dest_addr, ack_line,
                                    order=rng.sample(range(4), 4), ident=rng.randrange(8))
            self.check(answers == [OKAY] * 4, f"{what}: argument stores answered {answers}")
            await self.settle_counter(op.origin, ack_line, -failed_bytes, what)
            for _ in range(ACK_GRACE // 16):
                if len(memory.failures(dest_addr, dest_addr + size, since)) >= len(failing):
                    break
                await ClockCycles(self.env.dut.clk_i, 16)
            # the failed bursts' answers come 150 cycles after their data
            await ClockCycles(self.env.dut.clk_i, 400)
            await self.sticky(op.origin, ack_line, what)
        finally:
            for row in bad:
                memory.clear_errors(row, row + ROW)
        failed = memory.failures(dest_addr, dest_addr + size, since)
        self.check(len(failed) == len(failing), f"{what}: {len(failed)} bursts failed in memory, {len(failing)} "
                   "predicted")
        self.expect_error(op.origin, ERR_LOCAL_ACCESS, len(failing))
        self.log("%s: %d failed bursts", what, len(failing))
        for low, nbytes in packets:
            if (low, nbytes) not in failing:
                state.dma.write(low, data[low - dest_addr : low - dest_addr + nbytes])
        low = traffic.dma_addr(op.origin, zones[0])
        high = traffic.dma_addr(op.origin, zones[-1] + 1)
        held = bytes(memory.read(low, high - low))
        expected = state.dma.read(low, high - low)
        if held != expected:
            first = next(index for index in range(high - low) if held[index] != expected[index])
            self.fail(f"{what}: memory differs from byte {low + first:#x} on")
        await self.free_counter(op.origin, ack_line, what)
        return True


# The traffic module imports this one for its class bases, so its zone layout is imported last, and read
# when an op runs.
from . import traffic  # noqa: E402
