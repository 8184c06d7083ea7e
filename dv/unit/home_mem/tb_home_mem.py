"""Memory unit and entry rows: DRAM bursts of the transaction entries against a slow, reordering and failing
AXI memory, checked against a model of the rows and of DRAM written from the memory tile interface."""

import cocotb
from cocotb.triggers import Event

from dv.unit.home_mem.memory_bench import (
    ALL_STROBES,
    BLOCK_BYTES,
    ENTRIES,
    ERR_DRAM_READ,
    ERR_DRAM_WRITE,
    LINE_BYTES,
    POOL_ENTRY,
    ROW_BYTES,
    Bench,
    EntryRows,
    rows_of_burst,
)

WATCHDOG_US = 2000
BASE = 0x40_0000


class EntryAgent:
    """The transaction entries' side: takes entries, writes their rows, asks for bursts, takes completions."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.requests = []
        self.takes = []
        self.offered = None
        self.take_offered = None
        self.waiting = {}  # (write, first entry) -> (event, result list)
        self.model = EntryRows()
        self.image = {}  # expected DRAM rows
        self.expected_errors = []
        self.free = list(range(ENTRIES))
        self.accepted = []  # cycles of accepted requests
        self.done_cycles = []
        bench.agents.append(self)

    def reset(self):
        self.requests.clear()
        self.takes.clear()
        self.waiting.clear()
        self.model = EntryRows()
        self.free = list(range(ENTRIES))

    # DRIVE AND SAMPLE
    def drive(self, cycle):
        dut = self.dut
        self.offered = self.requests[0] if self.requests else None
        if self.offered is not None:
            request = self.offered
            dut.dram_valid.value = 1
            dut.dram_write.value = request["write"]
            dut.dram_tile.value = request["tile"]
            dut.dram_first_line.value = request["first_line"]
            dut.dram_last_line.value = request["last_line"]
            dut.dram_entries.value = sum(entry << (5 * index) for index, entry in enumerate(request["entries"]))
            dut.dram_word_poison.value = sum(mask << (8 * index) for index, mask in enumerate(request["poison"]))
            dut.dram_over.value = request["over"]
        else:
            dut.dram_valid.value = 0
        self.take_offered = self.takes.pop(0) if self.takes else None
        if self.take_offered is not None:
            entries, taken = self.take_offered
            taken.set()
            dut.taken_valid.value = 1
            dut.taken_last_line.value = len(entries) - 1
            dut.taken_entries.value = sum(entry << (5 * index) for index, entry in enumerate(entries))
        else:
            dut.taken_valid.value = 0

    def sample(self, cycle):
        dut = self.dut
        if not int(dut.rst_ni.value):
            return
        if self.offered is not None and int(dut.dram_ready.value):
            self.requests.pop(0)
            self.accept(self.offered)
            self.accepted.append(cycle)
        if int(dut.dram_done.value):
            key = (int(dut.dram_done_write.value), int(dut.dram_done_entry.value))
            if key not in self.waiting:
                self.bench.fail(f"completion {key} that no burst waits for")
                return
            event, result = self.waiting.pop(key)
            poison = int(dut.dram_done_poison.value)
            result.extend([int(dut.dram_done_error.value), [poison >> (8 * line) & 0xFF for line in range(4)]])
            self.done_cycles.append(cycle)
            event.set()

    # REFERENCE EFFECT, in the order the bursts are taken
    def accept(self, request):
        rows = rows_of_burst(request["first_line"], request["last_line"])
        memory = self.bench.memory
        entry_rows = [2 * request["entries"][beat // 2] + beat % 2 for beat in range(len(rows))]
        if request["write"]:
            failed = any(row in memory.bad_writes for row in rows)
            request["expect_error"] = failed
            if failed:
                self.expected_errors.append((ERR_DRAM_WRITE, rows[0], request["tile"]))
                return
            for beat, (addr, entry_row) in enumerate(zip(rows, entry_rows)):
                words = request["poison"][beat // 2] >> (4 * (beat % 2)) & 0xF
                strobes = self.model.mask.get(entry_row, 0)
                for word in range(4):
                    if words >> word & 1:
                        strobes &= ~(0xFF << (8 * word))
                data = self.model.data.get(entry_row, bytes(ROW_BYTES))
                row = bytearray(self.image.get(addr, memory.read_row(addr)))
                for lane in range(ROW_BYTES):
                    if strobes >> lane & 1:
                        row[lane] = data[lane]
                self.image[addr] = bytes(row)
        else:
            failed_beats = [beat for beat, addr in enumerate(rows) if addr in memory.bad_reads]
            request["expect_error"] = bool(failed_beats)
            poison = [0, 0, 0, 0]
            for beat in failed_beats:
                poison[beat // 2] |= 0xF << (4 * (beat % 2))
            request["expect_poison"] = poison
            if failed_beats:
                self.expected_errors.append((ERR_DRAM_READ, rows[0], request["tile"]))
            request["snapshot"] = [self.image.get(addr, memory.read_row(addr)) for addr in rows]
            request["failed_beats"] = failed_beats

    # OPERATIONS
    async def take(self, count):
        while len(self.free) < count:
            await self.bench.cycles(1)
        entries = self.bench.rng.sample(self.free, count)
        for entry in entries:
            self.free.remove(entry)
            self.model.take(entry)
        taken = Event()
        self.takes.append((entries, taken))
        await taken.wait()
        await self.bench.cycles(1)
        return entries

    def release(self, entries):
        self.free.extend(entries)

    async def write_rows(self, writes):
        """writes: (entry row, data, strobes, over), in order through the input's row port."""
        done = Event()
        left = [len(writes)]

        def one():
            left[0] -= 1
            if left[0] == 0:
                done.set()

        for row, data, strobes, over in writes:
            self.model.write(row, data, strobes, over)
            self.bench.in_writes.append((POOL_ENTRY, row, data, strobes, over, one))
        if writes:
            await done.wait()

    async def read_rows(self, rows):
        done = Event()
        result = {}

        def catch(row):
            def callback(data, mask):
                result[row] = (data, mask)
                if len(result) == len(rows):
                    done.set()
            return callback

        for row in rows:
            self.bench.out_reads.append((POOL_ENTRY, row, catch(row)))
        await done.wait()
        return result

    async def burst(self, write, tile, first_line, last_line, entries, poison=(0, 0, 0, 0), over=False):
        event = Event()
        result = []
        request = dict(write=int(write), tile=tile, first_line=first_line, last_line=last_line,
                       entries=list(entries) + [0] * (4 - len(entries)), poison=list(poison), over=int(over))
        self.waiting[(int(write), entries[0])] = (event, result)
        self.requests.append(request)
        await event.wait()
        error, done_poison = result
        if error != int(request["expect_error"]):
            self.bench.fail(f"burst at line {first_line:#x} write {write}: error {error}, "
                            f"expected {int(request['expect_error'])}")
        if not write and done_poison != request["expect_poison"]:
            self.bench.fail(f"read at line {first_line:#x}: word poison {done_poison}, "
                            f"expected {request['expect_poison']}")
        return request

    async def check_read(self, request, entries):
        rows = [2 * entries[beat // 2] + beat % 2 for beat in range(2 * (request["last_line"] + 1))]
        got = await self.read_rows(rows)
        for beat, row in enumerate(rows):
            data, mask = got[row]
            before_mask = 0 if request["over"] else self.model.mask.get(row, 0)
            expected = bytearray(request["snapshot"][beat])
            written = self.model.data.get(row, bytes(ROW_BYTES))
            for lane in range(ROW_BYTES):
                if before_mask >> lane & 1:
                    expected[lane] = written[lane]
            lanes = range(ROW_BYTES)
            if beat in request["failed_beats"]:
                lanes = [lane for lane in lanes if before_mask >> lane & 1]
            if any(data[lane] != expected[lane] for lane in lanes):
                lanes_bad = [lane for lane in lanes if data[lane] != expected[lane]]
                memory_now = self.bench.memory.read_row(request["first_line"] * LINE_BYTES + ROW_BYTES * beat)
                self.bench.fail(f"entry row {row} (beat {beat} of line {request['first_line']:#x}): "
                                f"{data.hex()} expected {bytes(expected).hex()} lanes {lanes_bad} "
                                f"mask {before_mask:#x} memory now {memory_now.hex()}")
            if mask != ALL_STROBES:
                self.bench.fail(f"entry row {row}: mask {mask:#x} after a DRAM read, expected all bytes")
            self.model.write(row, data, ALL_STROBES, False)


def random_row(rng):
    return bytes(rng.randrange(256) for _ in range(ROW_BYTES))


def random_strobes(rng):
    choice = rng.random()
    if choice < 0.3:
        return ALL_STROBES
    if choice < 0.4:
        return 0
    return rng.getrandbits(ROW_BYTES)


async def write_op(bench, agent, block, first, count, tile, poison_rate=0.1):
    rng = bench.rng
    entries = await agent.take(count)
    writes = []
    for entry in entries:
        for row in (2 * entry, 2 * entry + 1):
            for _ in range(rng.randrange(3)):
                writes.append((row, random_row(rng), random_strobes(rng), rng.random() < 0.7))
    await agent.write_rows(writes)
    poison = [rng.getrandbits(8) if rng.random() < poison_rate else 0 for _ in range(count)]
    poison += [0] * (4 - count)
    await agent.burst(True, tile, block * 4 + first, count - 1, entries, poison)
    agent.release(entries)


async def read_op(bench, agent, block, first, count, tile):
    rng = bench.rng
    entries = await agent.take(count)
    writes = []
    for entry in entries:
        for row in (2 * entry, 2 * entry + 1):
            if rng.random() < 0.3:
                writes.append((row, random_row(rng), rng.getrandbits(ROW_BYTES), True))
    await agent.write_rows(writes)
    request = await agent.burst(False, tile, block * 4 + first, count - 1, entries, over=rng.random() < 0.2)
    await agent.check_read(request, entries)
    agent.release(entries)


def final_check(bench, agent):
    memory = bench.memory
    for addr, row in agent.image.items():
        if memory.read_row(addr) != row:
            bench.fail(f"DRAM row {addr:#x}: {memory.read_row(addr).hex()} expected {row.hex()}")
    if sorted(bench.errors) != sorted(agent.expected_errors):
        bench.fail(f"error reports {sorted(bench.errors)[:6]} expected {sorted(agent.expected_errors)[:6]}")
    bench.check()


async def run_random(dut, seed, ops, blocks, latency, jitter, busy, response_busy, out_busy, bad_rows):
    bench = Bench(dut, seed=seed, latency=latency, jitter=jitter, busy=busy, response_busy=response_busy)
    bench.out_busy = out_busy
    agent = EntryAgent(bench)
    rng = bench.rng
    memory = bench.memory
    for block in range(blocks):
        memory.fill(BASE + block * BLOCK_BYTES, bytes(rng.randrange(256) for _ in range(BLOCK_BYTES)))
    rows = [BASE + block * BLOCK_BYTES + ROW_BYTES * row for block in range(blocks) for row in range(8)]
    memory.bad_reads = set(rng.sample(rows, bad_rows))
    memory.bad_writes = set(rng.sample(rows, bad_rows))
    await bench.start()
    tasks = []
    for _ in range(ops):
        block = BASE // BLOCK_BYTES + rng.randrange(blocks)
        first = rng.randrange(4)
        count = rng.randrange(1, 5 - first)
        tile = rng.randrange(128)
        op = write_op if rng.random() < 0.5 else read_op
        tasks.append(cocotb.start_soon(op(bench, agent, block, first, count, tile)))
        while len(agent.free) < 4:
            await bench.cycles(1)
        await bench.cycles(rng.randrange(3))
    for task in tasks:
        await task
    await bench.wait_for(lambda: memory.idle() and not int(dut.mem_outstanding.value), text="idle port")
    await bench.cycles(4)
    final_check(bench, agent)
    return bench, agent


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def EntryWriteRead(dut):
    """Directed: rows written over and under with strobes, a write burst with poisoned words, then a read
    of the same lines into other entries with some bytes already written."""
    bench = Bench(dut, seed=11, latency=150)
    agent = EntryAgent(bench)
    rng = bench.rng
    old = bytes(rng.randrange(256) for _ in range(BLOCK_BYTES))
    bench.memory.fill(BASE, old)
    await bench.start()
    entries = await agent.take(4)
    writes = []
    for entry in entries:
        writes.append((2 * entry, random_row(rng), 0x0000FFFF, True))
        writes.append((2 * entry, random_row(rng), ALL_STROBES, False))
        writes.append((2 * entry + 1, random_row(rng), 0xF0F0F0F0, True))
    await agent.write_rows(writes)
    await agent.burst(True, 5, BASE // LINE_BYTES, 3, entries, (0x01, 0, 0x80, 0))
    agent.release(entries)
    entries = await agent.take(2)
    await agent.write_rows([(2 * entries[0] + 1, random_row(rng), 0x000000FF, True)])
    request = await agent.burst(False, 6, BASE // LINE_BYTES + 1, 1, entries)
    await agent.check_read(request, entries)
    await bench.cycles(10)
    final_check(bench, agent)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def LineConflict(dut):
    """A write and then a read of one line, and a read of another line: the read of the same line leaves
    only after the write's response."""
    bench = Bench(dut, seed=12, latency=150)
    agent = EntryAgent(bench)
    await bench.start()
    write_entries = await agent.take(1)
    await agent.write_rows([(2 * write_entries[0], random_row(bench.rng), ALL_STROBES, True)])
    read_entries = await agent.take(1)
    other_entries = await agent.take(1)
    line = BASE // LINE_BYTES + 2
    finished = []

    async def op(*args):
        request = await agent.burst(*args)
        finished.append(request["first_line"] if not request["write"] else "write")
        return request

    first = cocotb.start_soon(op(True, 1, line, 0, write_entries))
    await bench.cycles(1)
    second = cocotb.start_soon(op(False, 2, line, 0, read_entries))
    third = cocotb.start_soon(op(False, 3, line + 8, 0, other_entries))
    await first
    await third
    request = await second
    await agent.check_read(request, read_entries)
    assert finished.index("write") < finished.index(line), finished
    assert bench.memory.read_bursts == 2 and not bench.memory.violations, bench.memory.violations
    final_check(bench, agent)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def RandomEntryBursts(dut):
    """Random reads and writes of one to four lines over four blocks, so bursts often share lines, with
    reordered responses, failing rows, backpressure on every memory channel and on the row reads."""
    await run_random(dut, seed=13, ops=300, blocks=4, latency=40, jitter=60, busy=0.3, response_busy=0.3,
                     out_busy=0.3, bad_rows=3)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def EntryBurstRate(dut):
    """Reads of four lines into every entry against a 150-cycle memory: the entries bound the rate, and the
    memory unit adds no wait of its own beyond its pipeline."""
    bench, agent = await run_random(dut, seed=14, ops=0, blocks=1, latency=150, jitter=0, busy=0.0,
                                    response_busy=0.0, out_busy=0.0, bad_rows=0)
    rng = bench.rng
    start = bench.cycle
    beats_before = bench.memory.r_beats
    tasks = []
    for index in range(64):
        block = BASE // BLOCK_BYTES + 16 + index
        entries = await agent.take(4)

        async def op(entries=entries, block=block):
            request = await agent.burst(False, 1, block * 4, 3, entries)
            agent.release(entries)
            return request

        tasks.append(cocotb.start_soon(op()))
    for task in tasks:
        await task
    cycles = bench.cycle - start
    rate = (bench.memory.r_beats - beats_before) * ROW_BYTES / cycles
    print(f"entry reads: {64 * 256} bytes in {cycles} cycles, {rate:.1f} B/cycle (32 entries, 150-cycle memory)")
    assert rng is not None
    # 32 entries hold eight 256-byte reads for the memory latency, the eight beats and the round trip
    # through the bench and the unit, about 190 cycles: 8 * 256 / 190 is 10.8 B/cycle.
    assert rate > 10.0, rate
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ResetUnderBursts(dut):
    """A reset of the memory tile alone in the middle of entry bursts: the memory side finishes the old
    accesses behind the isolator, the masks start empty, and bursts asked for from the first cycle after
    the reset complete with the right data."""
    bench = Bench(dut, seed=15, latency=80, jitter=40, busy=0.2, response_busy=0.2)
    agent = EntryAgent(bench)
    rng = bench.rng
    memory = bench.memory
    memory.fill(BASE, bytes(rng.randrange(256) for _ in range(16 * BLOCK_BYTES)))
    await bench.start()
    for round_index in range(3):
        tasks = []
        for _ in range(40):
            block = BASE // BLOCK_BYTES + 8 + rng.randrange(8)
            op = write_op if rng.random() < 0.5 else read_op
            tasks.append(cocotb.start_soon(op(bench, agent, block, 0, 4, 1)))
            await bench.cycles(rng.randrange(1, 6))
        for task in tasks:
            task.cancel()
        await bench.tile_reset()
        agent.image = {addr: row for addr, row in agent.image.items() if addr < BASE + 8 * BLOCK_BYTES}
        tasks = []
        for index in range(24):
            block = BASE // BLOCK_BYTES + index % 8
            first = rng.randrange(4)
            count = rng.randrange(1, 5 - first)
            op = write_op if rng.random() < 0.5 else read_op
            tasks.append(cocotb.start_soon(op(bench, agent, block, first, count, 2 + round_index)))
        for task in tasks:
            await task
    await bench.wait_for(lambda: memory.idle() and not int(dut.mem_outstanding.value), text="idle port")
    final_check(bench, agent)
