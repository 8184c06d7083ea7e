"""Reconfiguration unit: line walks against a bank line-state model and a region-table model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.model.art import KIND_SCRATCHPAD, NUM_REGIONS, Region, RegionTable

PERIOD_NS = 10
LINE_BYTES = 64
NUM_BANKS = 8
REGION_MIN_LOG2 = 10
TILE = 0x2B

BOP_MAINT = 7
MAINT_LOCK = 0
MAINT_UNLOCK = 1
BRSP_OKAY = 0
BRSP_ERROR = 1

ST_INVALID = 0
ST_CLEAN = 1
ST_DIRTY = 2
ST_EVICTING = 3
ST_SCRATCHPAD = 4
ST_COMMAND = 5
ST_COUNTER = 6
ST_QUEUE = 7


def region_sets(region, sets):
    """Sets covered by a scratchpad region, in address order."""
    base_addr = region.base << REGION_MIN_LOG2
    first = (base_addr // LINE_BYTES) % sets
    return [first + line for line in range((1 << region.size_log2) // LINE_BYTES)]


def lockable(region, tile, way_bytes):
    """Start rule: a valid scratchpad entry of one way, aligned, inside the own window."""
    addr = region.base << REGION_MIN_LOG2
    if not region.valid or region.kind != KIND_SCRATCHPAD or region.way == 0:
        return False
    if not REGION_MIN_LOG2 <= region.size_log2 <= way_bytes.bit_length() - 1:
        return False
    if addr % (1 << region.size_log2):
        return False
    return (addr >> 39) == 1 and ((addr >> 32) & 0x7F) == tile and ((addr >> 31) & 1) == 0


def scratchpad_region(rng, sets, size_log2=None, way=None, owner=None):
    way_bytes = sets * LINE_BYTES
    if size_log2 is None:
        size_log2 = rng.randint(REGION_MIN_LOG2, way_bytes.bit_length() - 1)
    offset = rng.randrange(0, 1 << 31, 1 << size_log2)
    addr = (1 << 39) | (TILE << 32) | offset
    return Region(
        valid=1,
        kind=KIND_SCRATCHPAD,
        size_log2=size_log2,
        base=addr >> REGION_MIN_LOG2,
        way=rng.randint(1, 15) if way is None else way,
        owner=rng.randint(0, 15) if owner is None else owner,
        local_read=1,
        local_write=1,
        remote_read=rng.randint(0, 1),
        remote_write=rng.randint(0, 1),
    )


class Line:
    def __init__(self, state=ST_INVALID, busy=0):
        self.state = state
        self.busy = busy  # attempts still refused (counter slot busy, line being written back)


class BankModel:
    """Line states answering maintenance ops, with random refusals, delays and reordering."""

    def __init__(self, rng):
        self.rng = rng
        self.p_refuse = 0.0
        self.delay = (1, 4)
        self.reset()

    def reset(self):
        self.lines = {}
        self.pending = []
        self.presented = None
        self.slots_freed = 0
        self.most_pending = 0

    def line(self, set_index, way):
        return self.lines.setdefault((set_index, way), Line())

    def accept(self, now, set_index, way, code, rtag):
        assert all(op[2] != rtag for op in self.pending), f"rtag {rtag} reused while outstanding"
        assert self.presented is None or self.presented[0] != rtag, f"rtag {rtag} reused"
        due = now + self.rng.randint(*self.delay)
        self.pending.append((due, set_index, rtag, way, code))
        self.most_pending = max(self.most_pending, len(self.pending))

    def execute(self, set_index, way, code):
        line = self.line(set_index, way)
        if line.busy or self.rng.random() < self.p_refuse:
            line.busy = max(line.busy - 1, 0)
            return BRSP_ERROR
        if code == MAINT_LOCK:
            if line.state in (ST_DIRTY, ST_EVICTING):
                return BRSP_ERROR
            if line.state == ST_COUNTER:
                self.slots_freed += 1
            line.state = ST_SCRATCHPAD
            return BRSP_OKAY
        assert code == MAINT_UNLOCK, f"unknown maintenance code {code}"
        if line.state >= ST_SCRATCHPAD:
            if line.state == ST_COUNTER:
                self.slots_freed += 1
            line.state = ST_INVALID
        return BRSP_OKAY

    def present(self, now):
        """Response for this cycle: (rtag, resp, set, way, code) or None."""
        if self.presented is None:
            due = [op for op in self.pending if op[0] <= now]
            if due:
                op = self.rng.choice(due)
                self.pending.remove(op)
                _, set_index, rtag, way, code = op
                self.presented = (rtag, self.execute(set_index, way, code), set_index, way, code)
        return self.presented


class Walk:
    def __init__(self, unlock, index, entry, sets, start):
        self.unlock = unlock
        self.index = index
        self.entry = entry
        self.sets = region_sets(entry, sets)
        self.start = start
        self.phase = "clear" if unlock else "walk"
        self.own_write = None
        self.own_commit = None
        self.fence = None
        self.must_land = 0  # cycle by which every write looked up before the fence is answered
        self.first_request = None
        self.last_ok = None
        self.ok = {}
        self.errors = 0
        self.done = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sets = 1 << len(dut.block_set_o)
        self.way_bytes = self.sets * LINE_BYTES
        self.table = RegionTable()
        self.bank = BankModel(self.rng)
        self.now = 0
        self.limit = 0
        self.walk = None
        self.finished = []
        self.in_reset = False
        self.reset_left = 0
        self.reset_run = 0
        self.table_keep = 0
        # Traffic knobs
        self.p_ready = 1.0
        self.p_soft = 0.0
        self.soft_indices = list(range(NUM_REGIONS))
        # Register bus
        self.last_bus = -10
        self.start_request = None
        self.start_pulse = None
        self.soft_write_plan = []
        self.soft_commit_plan = []
        self.held_commit = None
        self.held_seen = 0
        self.own_commit_seen = 0
        self.refused = 0
        self.read_index = 0
        self.abort_request = False
        self.aborted = []
        # Writes looked up in the region table and not yet answered by their bank
        self.epoch = 0
        self.writes = []  # (lookup cycle, epoch, answer cycle)
        self.write_plan = []
        self.p_write = 0.0
        self.write_delay = (1, 40)
        self.held_walks = 0
        # Entry of the last unlock, matched by counter drains from its removal until the next walk starts
        self.removed = None
        self.removed_cycles = 0
        dut.rst_ni.value = 0
        self.idle()

    def idle(self):
        dut = self.dut
        dut.tile_id_i.value = TILE
        dut.table_keep.value = 0
        dut.start_i.value = 0
        dut.abort_i.value = 0
        dut.unlock_i.value = 0
        dut.index_i.value = 0
        dut.soft_shadow_write.value = 0
        dut.soft_shadow_index.value = 0
        dut.soft_shadow_entry.value = 0
        dut.soft_commit.value = 0
        dut.soft_commit_index.value = 0
        dut.soft_read_index.value = 0
        dut.req_ready.value = 0
        dut.rsp_valid.value = 0
        dut.rsp_rtag.value = 0
        dut.rsp_resp.value = 0
        dut.rsp_junk.value = 0
        dut.art_fence_busy.value = 0

    async def begin(self, limit):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_NS, unit="ns").start())
        self.limit = limit
        await self.reset(3)

    # RESET
    async def reset(self, cycles, keep_table=False):
        """Reset for some cycles; the next cycle is the first after reset."""
        self.reset_left = cycles
        self.table_keep = int(keep_table)
        for _ in range(cycles):
            await self.cycle()

    # REGISTER-SIDE ACTIONS
    def request_start(self, unlock, index):
        self.start_request = (unlock, index)

    def write_shadow(self, index, region):
        self.soft_write_plan.append((index, region.pack()))

    def commit(self, index):
        self.soft_commit_plan.append(index)

    def look_up_write(self, delay):
        """A write looks up in the next cycle and is answered by its bank delay cycles later."""
        self.write_plan.append(delay)

    def _drive_writes(self):
        """Writes of other units: the table's epoch at their lookup, pending until answered."""
        now = self.now
        self.writes = [write for write in self.writes if write[2] > now]
        delays = self.write_plan
        self.write_plan = []
        if self.rng.random() < self.p_write:
            delays.append(self.rng.randint(*self.write_delay))
        for delay in delays:
            self.writes.append((now, self.epoch, now + delay))
        busy = any(write[1] != self.epoch for write in self.writes)
        self.dut.art_fence_busy.value = int(busy)

    def _drive_bus(self):
        """One register access at most every other cycle; a start pulse follows its write by one."""
        dut = self.dut
        soft_write = None
        soft_commit = None
        start = None
        if self.start_pulse is not None:
            start = self.start_pulse
            self.start_pulse = None
        elif self.now >= self.last_bus + 2 and not self.in_reset:
            if self.start_request is not None:
                self.start_pulse = self.start_request
                self.start_request = None
                self.last_bus = self.now
            elif self.soft_write_plan:
                soft_write = self.soft_write_plan.pop(0)
                self.last_bus = self.now
            elif self.soft_commit_plan:
                soft_commit = self.soft_commit_plan.pop(0)
                self.last_bus = self.now
            elif self.rng.random() < self.p_soft:
                index = self.rng.choice(self.soft_indices)
                if self.rng.random() < 0.5:
                    soft_write = (index, self.rng.getrandbits(51))
                else:
                    soft_commit = index
                self.last_bus = self.now
        dut.start_i.value = int(start is not None)
        dut.unlock_i.value = start[0] if start else self.rng.randint(0, 1)
        dut.index_i.value = start[1] if start else self.rng.randrange(NUM_REGIONS)
        dut.soft_shadow_write.value = int(soft_write is not None)
        dut.soft_shadow_index.value = soft_write[0] if soft_write else self.rng.randrange(NUM_REGIONS)
        dut.soft_shadow_entry.value = soft_write[1] if soft_write else self.rng.getrandbits(51)
        dut.soft_commit.value = int(soft_commit is not None)
        dut.soft_commit_index.value = (
            soft_commit if soft_commit is not None else self.rng.randrange(NUM_REGIONS)
        )
        self.read_index = self.rng.randrange(NUM_REGIONS)
        dut.soft_read_index.value = self.read_index
        return start, soft_write, soft_commit

    # CYCLE
    async def cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.now += 1
        assert self.now < self.limit, f"watchdog: {self.limit} cycles"
        if self.reset_left:
            self.reset_left -= 1
            self.in_reset = True
            self.reset_run += 1
        else:
            self.in_reset = False
            self.reset_run = 0
        dut.rst_ni.value = int(not self.in_reset)

        if self.in_reset:
            self.idle()
            dut.table_keep.value = self.table_keep
            start = soft_write = soft_commit = None
            presented = None
            ready = 0
        else:
            dut.table_keep.value = 0
            start, soft_write, soft_commit = self._drive_bus()
            dut.abort_i.value = int(self.abort_request)
            self.abort_request = False
            self._drive_writes()
            ready = int(self.rng.random() < self.p_ready)
            presented = self.bank.present(self.now)
        dut.req_ready.value = ready
        dut.rsp_valid.value = int(presented is not None)
        dut.rsp_rtag.value = presented[0] if presented else self.rng.getrandbits(8)
        dut.rsp_resp.value = presented[1] if presented else self.rng.getrandbits(2)
        dut.rsp_junk.value = self.rng.getrandbits(32)

        await ReadOnly()
        if self.in_reset:
            self._sample_reset()
        else:
            self._sample(start, soft_write, soft_commit, ready, presented)

    def _sample_reset(self):
        dut = self.dut
        if not self.table_keep:
            self.table.reset()
        self.bank.reset()
        self.walk = None
        # A reset cuts the writers too, and the table starts again in epoch 0.
        self.writes = []
        self.write_plan = []
        self.epoch = 0
        self.held_commit = None
        self.start_pulse = None
        self.start_request = None
        self.soft_write_plan = []
        self.soft_commit_plan = []
        self.removed = None
        # Outputs are flops reset by the first edge of the reset.
        if self.reset_run >= 2:
            assert int(dut.req_valid.value) == 0
            assert int(dut.busy_o.value) == 0
            assert int(dut.art_removed_valid.value) == 0

    def _sample(self, start, soft_write, soft_commit, ready, presented):
        dut = self.dut
        now = self.now
        walk = self.walk

        # Status
        busy = int(dut.busy_o.value)
        done = int(dut.done_o.value)
        refused = int(dut.refused_o.value)
        assert busy == int(walk is not None and now > walk.start), f"busy {busy} at {now}"
        assert int(dut.rsp_ready.value) == 1

        # Allocation block
        assert int(dut.block_valid_o.value) == busy
        if busy:
            mask = ~(len(walk.sets) - 1) & (self.sets - 1)
            assert int(dut.block_way_o.value) == walk.entry.way
            assert int(dut.block_set_o.value) == walk.sets[0]
            assert int(dut.block_set_mask_o.value) == mask

        # Read path
        if start is not None:
            assert int(dut.art_read_index.value) == start[1]
        else:
            assert int(dut.art_read_index.value) == self.read_index
            assert int(dut.soft_read_shadow.value) == self.table.shadow[self.read_index].pack()
            assert int(dut.soft_read_active.value) == self.table.active[self.read_index].pack()

        # Removed entry, as left by the edges before this cycle
        assert int(dut.art_removed_valid.value) == int(self.removed is not None), f"removed entry at {now}"
        if self.removed is not None:
            self.removed_cycles += 1
            assert int(dut.art_removed_index.value) == self.removed[0], "removed index"
            assert int(dut.art_removed_entry.value) == self.removed[1].pack(), "removed entry"

        # Start answer
        if start is not None:
            unlock, index = start
            entry = self.table.active[index] if unlock else self.table.shadow[index]
            accept = walk is None and lockable(entry, TILE, self.way_bytes)
            assert refused == int(not accept), f"start {start} refused={refused}, expected {not accept}"
            if accept:
                self.walk = Walk(unlock, index, entry, self.sets, now)
                self.removed = None
            else:
                self.refused += 1
        else:
            assert refused == 0

        # Region table port
        art_write = None
        if int(dut.art_shadow_write.value):
            art_write = (int(dut.art_shadow_index.value), int(dut.art_shadow_entry.value))
        art_commit = int(dut.art_commit_index.value) if int(dut.art_commit.value) else None

        if soft_write is not None:
            assert art_write == soft_write, "register shadow write not forwarded"
        elif art_write is not None:
            assert walk is not None and walk.phase in ("clear", "install"), f"own write at {now}"
            expected = 0 if walk.phase == "clear" else walk.entry.pack()
            assert art_write == (walk.index, expected), "own shadow write"
            walk.own_write = now

        own_commit_due = walk is not None and walk.own_write == now - 1
        if own_commit_due:
            assert art_commit == walk.index, f"own commit missing at {now}"
            walk.own_commit = now
            self.own_commit_seen += 1
            if walk.phase == "clear":
                self.removed = (walk.index, walk.entry)
            walk.phase = "walk" if walk.phase == "clear" else "committed"
            assert self.held_commit is None
            if soft_commit is not None:
                self.held_commit = soft_commit
                self.held_seen += 1
        elif self.held_commit is not None:
            assert art_commit == self.held_commit, "held register commit"
            self.held_commit = soft_commit
        else:
            assert art_commit == soft_commit, f"commit {art_commit} vs register {soft_commit}"

        self.table.step(
            shadow_write=(art_write[0], Region.unpack(art_write[1])) if art_write else None,
            commit=art_commit,
        )

        # Write fence: one per walk, with the removal of an unlock, before the first op of a lock.
        # Lookups of this cycle still belong to the epoch before it.
        if int(dut.art_fence.value):
            assert walk is not None and walk.fence is None, f"fence outside a walk at {now}"
            assert walk.first_request is None, "fence after the first op"
            if walk.unlock:
                assert walk.own_commit == now, "unlock fence apart from the removal"
            walk.fence = now
            walk.must_land = max((write[2] for write in self.writes), default=0)
            self.epoch ^= 1

        # Requests
        if int(dut.req_valid.value):
            assert walk is not None and walk.phase == "walk", f"request outside the walk at {now}"
            if walk.first_request is None:
                walk.first_request = now
                assert walk.fence is not None and walk.fence < now, f"first op at {now} without a fence"
                assert now > walk.must_land, (
                    f"first op at {now}, a write looked up before the fence at {walk.fence} "
                    f"is answered at {walk.must_land}"
                )
                if walk.must_land > walk.fence:
                    self.held_walks += 1
            assert int(dut.req_op.value) == BOP_MAINT
            assert int(dut.req_cached.value) == 0
            assert int(dut.req_way.value) == walk.entry.way
            assert int(dut.req_owner.value) == walk.entry.owner
            assert int(dut.req_code.value) == (MAINT_UNLOCK if walk.unlock else MAINT_LOCK)
            assert int(dut.req_data_high_zero.value) == 1
            assert int(dut.req_rest_zero.value) == 1
            set_index = int(dut.req_bank_set.value) * NUM_BANKS + int(dut.req_bank.value)
            assert set_index in walk.sets, f"set {set_index} outside the region"
            # The op carries its line's address bits above the set, those of the region's base
            tag_lsb = (LINE_BYTES * self.sets).bit_length() - 1
            want_tag = ((walk.entry.base << REGION_MIN_LOG2) >> tag_lsb) & ((1 << (39 - tag_lsb)) - 1)
            assert int(dut.req_tag.value) == want_tag, (
                f"op of set {set_index} carries tag {int(dut.req_tag.value):#x}, the line's is {want_tag:#x}"
            )
            assert set_index not in walk.ok, f"set {set_index} issued after its OK"
            if ready:
                self.bank.accept(now, set_index, walk.entry.way, int(dut.req_code.value),
                                 int(dut.req_rtag.value))

        # Responses
        if presented is not None:
            rtag, resp, set_index, way, code = presented
            self.bank.presented = None
            assert walk is not None and walk.phase == "walk"
            if resp == BRSP_OKAY:
                assert set_index not in walk.ok, f"second OK for set {set_index}"
                walk.ok[set_index] = now
                walk.last_ok = now
                if len(walk.ok) == len(walk.sets):
                    walk.phase = "finish" if walk.unlock else "install"
            else:
                walk.errors += 1

        # Aborted: every op answered, no commit of a lock, busy drops next cycle
        if int(dut.aborted_o.value):
            assert walk is not None and busy and not done, "aborted outside a walk"
            assert walk.phase == "walk", f"aborted in phase {walk.phase}"
            assert not self.bank.pending and self.bank.presented is None, "aborted with ops in flight"
            self.aborted.append(walk)
            self.walk = None

        # Done
        if done:
            assert walk is not None and busy, "done outside a walk"
            assert len(walk.ok) == len(walk.sets), "done before every line answered"
            assert walk.last_ok < now
            if walk.unlock:
                assert walk.own_commit is not None and walk.own_commit < walk.first_request, (
                    "entry not removed before the first op"
                )
                assert walk.phase == "finish"
            else:
                assert walk.phase == "committed", "lock done without its commit"
                assert walk.own_commit > walk.last_ok, "commit before the last line"
            walk.done = now
            self.finished.append(walk)
            self.walk = None

    async def run_until_done(self, count=1):
        target = len(self.finished) + count
        while len(self.finished) < target:
            await self.cycle()
        await self.cycle()

    async def idle_cycles(self, cycles):
        for _ in range(cycles):
            await self.cycle()


async def make_region(bench, index, region):
    """Shadow write and, for an active entry, commit through the register side."""
    bench.write_shadow(index, region)
    while bench.soft_write_plan:
        await bench.cycle()
    await bench.idle_cycles(2)


async def lock(bench, index, region):
    await make_region(bench, index, region)
    bench.request_start(0, index)
    await bench.run_until_done()
    walk = bench.finished[-1]
    assert bench.table.active[index] == region, "lock did not commit the checked entry"
    for set_index in walk.sets:
        assert bench.bank.line(set_index, region.way).state == ST_SCRATCHPAD
    return walk


async def unlock(bench, index):
    region = bench.table.active[index]
    bench.request_start(1, index)
    await bench.run_until_done()
    walk = bench.finished[-1]
    assert not bench.table.active[index].valid and not bench.table.shadow[index].valid
    for set_index in walk.sets:
        assert bench.bank.line(set_index, region.way).state == ST_INVALID
    return walk


@cocotb.test()
async def lock_unlock_random(dut):
    """Random regions locked and unlocked under backpressure, delays, refusals and register traffic."""
    bench = Bench(dut, 11)
    await bench.begin(60000)
    rng = bench.rng
    for round_index in range(8):
        index = rng.randrange(NUM_REGIONS)
        bench.soft_indices = [entry for entry in range(NUM_REGIONS) if entry != index]
        bench.p_ready = rng.choice([1.0, 0.7, 0.3])
        bench.p_soft = rng.choice([0.0, 0.3, 0.6])
        bench.bank.p_refuse = rng.choice([0.0, 0.1, 0.3])
        bench.bank.delay = rng.choice([(1, 2), (1, 8), (3, 20)])
        region = scratchpad_region(rng, bench.sets, size_log2=12 if round_index == 0 else None)
        # Lines left locked by earlier use, and counters with busy slots
        for set_index in region_sets(region, bench.sets):
            line = bench.bank.line(set_index, region.way)
            line.state = rng.choice([ST_INVALID] * 6 + [ST_CLEAN, ST_SCRATCHPAD, ST_COUNTER])
            line.busy = rng.choice([0] * 8 + [1, 3])
        walk = await lock(bench, index, region)
        dut._log.info("lock %d lines, %d refusals", len(walk.sets), walk.errors)
        for set_index in region_sets(region, bench.sets):
            line = bench.bank.line(set_index, region.way)
            line.state = rng.choice([ST_SCRATCHPAD, ST_COMMAND, ST_COUNTER, ST_QUEUE])
            line.busy = rng.choice([0] * 6 + [2, 5]) if line.state == ST_COUNTER else 0
        walk = await unlock(bench, index)
        dut._log.info("unlock %d lines, %d refusals", len(walk.sets), walk.errors)
    assert bench.own_commit_seen == 16


@cocotb.test()
async def refused_starts(dut):
    """Entries that break the start rules, and a start while a walk runs."""
    bench = Bench(dut, 12)
    await bench.begin(20000)
    rng = bench.rng
    good = scratchpad_region(rng, bench.sets, size_log2=13, way=5)
    tile_addr = (1 << 39) | (TILE << 32)
    bad = [
        replace(good, valid=0),
        replace(good, kind=0),
        replace(good, kind=2),
        replace(good, kind=3),
        replace(good, way=0),
        replace(good, size_log2=9),
        replace(good, size_log2=(bench.way_bytes.bit_length())),
        replace(good, base=(tile_addr | 0x400) >> REGION_MIN_LOG2),
        replace(good, base=((1 << 39) | ((TILE ^ 1) << 32)) >> 10),
        replace(good, base=(tile_addr | (1 << 31)) >> REGION_MIN_LOG2),
        replace(good, base=(0x12_3456_0000) >> REGION_MIN_LOG2),
    ]
    for region in bad:
        assert not lockable(region, TILE, bench.way_bytes), region
        await make_region(bench, 7, region)
        bench.request_start(0, 7)
        await bench.idle_cycles(6)
    assert bench.refused == len(bad)

    # Unlock checks the active entry: none is active at 9, and 8 holds a shadow entry only
    await make_region(bench, 8, good)
    bench.request_start(1, 8)
    await bench.idle_cycles(4)
    bench.request_start(1, 9)
    await bench.idle_cycles(4)
    assert bench.refused == len(bad) + 2

    # A start while busy is refused and the walk completes
    bench.p_ready = 0.5
    bench.request_start(0, 8)
    await bench.idle_cycles(5)
    assert bench.walk is not None
    bench.request_start(0, 8)
    await bench.idle_cycles(3)
    bench.request_start(1, 8)
    await bench.run_until_done()
    assert bench.refused == len(bad) + 4
    assert bench.table.active[8] == good

    # Unlock of an active cacheable entry is refused
    cacheable = Region(valid=1, kind=0, size_log2=20, base=0x40000, way=3)
    await make_region(bench, 10, cacheable)
    bench.commit(10)
    await bench.idle_cycles(4)
    bench.request_start(1, 10)
    await bench.idle_cycles(4)
    assert bench.refused == len(bad) + 5


@cocotb.test()
async def unlock_order_and_retry(dut):
    """The entry is gone before the first unlock op; busy counter lines are retried until free."""
    bench = Bench(dut, 13)
    await bench.begin(20000)
    rng = bench.rng
    region = scratchpad_region(rng, bench.sets, size_log2=11, way=9)
    await lock(bench, 3, region)
    sets = region_sets(region, bench.sets)
    for set_index in sets:
        line = bench.bank.line(set_index, region.way)
        line.state = ST_COUNTER
        line.busy = rng.randint(1, 6)
    bench.bank.delay = (1, 1)
    walk = await unlock(bench, 3)
    assert walk.own_commit < walk.first_request
    assert walk.errors >= len(sets)
    assert bench.bank.slots_freed == len(sets)

    # Lock over lines that stay refused for a while (dirty lines being written back)
    region = scratchpad_region(rng, bench.sets, size_log2=10, way=2)
    for set_index in region_sets(region, bench.sets):
        bench.bank.line(set_index, region.way).busy = rng.randint(0, 4)
    walk = await lock(bench, 4, region)
    assert walk.errors > 0


@cocotb.test()
async def commit_collision(dut):
    """Register commits every other cycle meet the walk's own commits and are held one cycle."""
    bench = Bench(dut, 14)
    await bench.begin(40000)
    rng = bench.rng
    for round_index in range(12):
        index = rng.randrange(NUM_REGIONS)
        bench.soft_indices = [entry for entry in range(NUM_REGIONS) if entry != index]
        region = scratchpad_region(rng, bench.sets, size_log2=10)
        await make_region(bench, index, region)
        bench.p_soft = 0.0
        bench.request_start(0, index)
        await bench.idle_cycles(3 + round_index % 2)
        bench.p_soft = 1.0
        await bench.run_until_done()
        bench.p_soft = 0.0
        await bench.idle_cycles(3)
        bench.request_start(1, index)
        await bench.idle_cycles(2 + round_index % 2)
        bench.p_soft = 1.0
        await bench.run_until_done()
        bench.p_soft = 0.0
    dut._log.info("held register commits: %d", bench.held_seen)
    assert bench.held_seen > 0, "no register commit met an own commit"


@cocotb.test()
async def shadow_written_during_walk(dut):
    """A register shadow write to the walked index during a lock does not reach the commit."""
    bench = Bench(dut, 15)
    await bench.begin(20000)
    rng = bench.rng
    region = scratchpad_region(rng, bench.sets, size_log2=bench.way_bytes.bit_length() - 2, way=4)
    await make_region(bench, 20, region)
    bench.request_start(0, 20)
    await bench.idle_cycles(10)
    other = scratchpad_region(rng, bench.sets, size_log2=10, way=7)
    bench.write_shadow(20, other)
    await bench.run_until_done()
    assert bench.table.active[20] == region
    assert bench.table.shadow[20] == region


@cocotb.test()
async def reset_in_walk(dut):
    """Reset in mid-walk, then a start in the first cycle after reset, with the table reset and kept."""
    bench = Bench(dut, 16)
    await bench.begin(60000)
    rng = bench.rng
    for round_index in range(8):
        bench.p_ready = rng.choice([1.0, 0.5])
        bench.bank.p_refuse = 0.2
        bench.bank.delay = (1, 10)
        index = rng.randrange(NUM_REGIONS)
        region = scratchpad_region(rng, bench.sets)
        unlock_walk = round_index % 2 == 1
        if unlock_walk:
            await lock(bench, index, region)
        else:
            await make_region(bench, index, region)
        bench.request_start(int(unlock_walk), index)
        await bench.idle_cycles(rng.randint(2, 40))
        keep = round_index % 4 >= 2
        await bench.reset(rng.randint(1, 3), keep_table=keep)
        # Start pulse in the first cycle after reset. A kept table still holds the shadow entry
        # unless the interrupted unlock had already removed it; a reset table refuses.
        bench.start_pulse = (0, index)
        refused = bench.refused
        await bench.cycle()
        if bench.walk is not None:
            assert keep
            await bench.run_until_done()
            assert bench.table.active[index] == region
        else:
            assert bench.refused == refused + 1
            assert not keep or unlock_walk
            await lock(bench, index, region)
        await bench.idle_cycles(3)


@cocotb.test()
async def walk_slots_exhausted(dut):
    """Answers slower than the walk issues: it waits for a free slot, never reusing an rtag in flight."""
    bench = Bench(dut, 18)
    await bench.begin(10000)
    bench.bank.delay = (90, 120)
    bench.bank.p_refuse = 0.1
    region = scratchpad_region(bench.rng, bench.sets, size_log2=13, way=6)
    walk = await lock(bench, 2, region)
    dut._log.info("lock of %d lines, at most %d ops in flight, %d refusals",
                  len(walk.sets), bench.bank.most_pending, walk.errors)
    assert bench.bank.most_pending < bench.bank.delay[0], "the walk never ran out of slots"
    assert walk.errors > 0


@cocotb.test()
async def walk_throughput(dut):
    """With the bank always ready, one op leaves per cycle: a walk of N lines takes about N cycles."""
    bench = Bench(dut, 17)
    await bench.begin(10000)
    bench.bank.delay = (4, 12)
    region = scratchpad_region(bench.rng, bench.sets, size_log2=bench.way_bytes.bit_length() - 1)
    walk = await lock(bench, 1, region)
    cycles = walk.done - walk.start
    dut._log.info("lock of %d lines in %d cycles", len(walk.sets), cycles)
    assert cycles <= len(walk.sets) + 24, f"{cycles} cycles for {len(walk.sets)} lines"
    walk = await unlock(bench, 1)
    cycles = walk.done - walk.start
    dut._log.info("unlock of %d lines in %d cycles", len(walk.sets), cycles)
    assert cycles <= len(walk.sets) + 24, f"{cycles} cycles for {len(walk.sets)} lines"


@cocotb.test()
async def abort_stuck_walk(dut):
    """A line refused for good: an abort ends the walk after its ops in flight, the entry stays uncommitted."""
    bench = Bench(dut, 15)
    await bench.begin(20000)
    rng = bench.rng
    bench.bank.delay = (1, 8)
    region = scratchpad_region(rng, bench.sets, size_log2=12, way=7)
    stuck = region_sets(region, bench.sets)[5]
    bench.bank.line(stuck, region.way).busy = 1 << 30
    await make_region(bench, 3, region)
    before = bench.table.active[3]
    bench.request_start(0, 3)
    await bench.idle_cycles(400)
    assert bench.walk is not None, "walk ended while a line is refused"
    bench.abort_request = True
    while bench.walk is not None:
        await bench.cycle()
    await bench.idle_cycles(2)
    assert len(bench.aborted) == 1 and not bench.finished
    assert bench.table.active[3] == before, "aborted lock committed its entry"
    # the unit takes a new walk afterwards
    bench.bank.line(stuck, region.way).busy = 0
    walk = await lock(bench, 3, region)
    assert walk.done is not None


@cocotb.test()
async def walk_waits_for_looked_up_writes(dut):
    """Writes looked up before the fence are answered before the first line op; later ones are not waited for."""
    bench = Bench(dut, 19)
    await bench.begin(80000)
    rng = bench.rng
    for round_index in range(8):
        index = rng.randrange(NUM_REGIONS)
        bench.p_ready = rng.choice([1.0, 0.6])
        bench.bank.delay = rng.choice([(1, 4), (2, 16)])
        bench.p_write = rng.choice([0.05, 0.3, 0.9])
        bench.write_delay = rng.choice([(1, 8), (1, 60), (100, 400)])
        region = scratchpad_region(rng, bench.sets, size_log2=rng.randint(10, 12))
        walk = await lock(bench, index, region)
        walk = await unlock(bench, index)
        dut._log.info("round %d: unlock fence at +%d, first op at +%d",
                      round_index, walk.fence - walk.start, walk.first_request - walk.start)
    bench.p_write = 0.0
    assert bench.held_walks >= 4, f"only {bench.held_walks} walks waited for a write"

    # One long write before an unlock: no op, busy high, until it is answered
    region = scratchpad_region(rng, bench.sets, size_log2=10, way=3)
    await lock(bench, 5, region)
    bench.look_up_write(900)
    await bench.cycle()
    bench.request_start(1, 5)
    await bench.idle_cycles(800)
    assert bench.walk is not None and bench.walk.first_request is None
    assert not bench.table.active[5].valid, "entry not removed while the walk waits"
    await bench.run_until_done()
    assert bench.finished[-1].first_request > bench.finished[-1].must_land


@cocotb.test()
async def abort_while_writes_pending(dut):
    """Abort in the wait ends the walk with no op; the next walk still waits for those writes."""
    bench = Bench(dut, 20)
    await bench.begin(20000)
    rng = bench.rng
    region = scratchpad_region(rng, bench.sets, size_log2=11, way=6)
    await lock(bench, 9, region)
    sets = region_sets(region, bench.sets)
    bench.look_up_write(3000)
    await bench.cycle()
    old_write = bench.writes[-1][2]
    bench.request_start(1, 9)
    await bench.idle_cycles(200)
    walk = bench.walk
    assert walk is not None and walk.fence is not None and walk.first_request is None
    bench.abort_request = True
    while bench.walk is not None:
        await bench.cycle()
    assert bench.aborted == [walk] and walk.first_request is None
    assert not bench.table.active[9].valid, "aborted unlock put its entry back"
    for set_index in sets:
        assert bench.bank.line(set_index, region.way).state == ST_SCRATCHPAD

    # A lock of another region started at once waits for the old write as well
    other = scratchpad_region(rng, bench.sets, size_log2=10, way=4)
    walk = await lock(bench, 11, other)
    assert walk.first_request > old_write, "lock went ahead of a write left by the aborted wait"

    # Abort of a lock while its own writes are pending, before any op
    bench.look_up_write(500)
    await bench.cycle()
    third = scratchpad_region(rng, bench.sets, size_log2=10, way=8)
    await make_region(bench, 12, third)
    bench.request_start(0, 12)
    await bench.idle_cycles(100)
    walk = bench.walk
    assert walk is not None and walk.first_request is None
    bench.abort_request = True
    while bench.walk is not None:
        await bench.cycle()
    assert bench.aborted[-1] is walk and not bench.table.active[12].valid


@cocotb.test()
async def removed_entry_for_drains(dut):
    """The table gets the entry an unlock removes, from the removal until the next walk starts. It stays
    through an abort of that unlock and a refused start, the next lock's start drops it, and reset clears it."""
    bench = Bench(dut, 23)
    await bench.begin(30000)
    rng = bench.rng
    region = scratchpad_region(rng, bench.sets, size_log2=11, way=7, owner=6)
    await lock(bench, 5, region)
    assert bench.removed is None
    walk = await unlock(bench, 5)
    assert bench.removed == (5, region) and walk.own_commit < walk.first_request
    await bench.idle_cycles(20)
    assert int(dut.art_removed_valid.value) == 1

    # An unlock aborted while its counter lines stay busy keeps its entry for their drains
    second = scratchpad_region(rng, bench.sets, size_log2=10, way=3, owner=2)
    await lock(bench, 8, second)
    assert bench.removed is None, "lock start kept the removed entry"
    for set_index in region_sets(second, bench.sets):
        bench.bank.line(set_index, second.way).busy = 10000
    bench.request_start(1, 8)
    while bench.walk is None or bench.walk.first_request is None:
        await bench.cycle()
    assert bench.removed == (8, second)
    bench.abort_request = True
    while bench.walk is not None:
        await bench.cycle()
    assert bench.aborted[-1].index == 8
    await bench.idle_cycles(30)
    assert bench.removed == (8, second), "abort dropped the removed entry"

    # A refused start is no walk
    bench.request_start(1, 8)
    await bench.idle_cycles(6)
    assert bench.refused > 0 and bench.removed == (8, second)

    # The next walk's start drops it
    for set_index in region_sets(second, bench.sets):
        bench.bank.line(set_index, second.way).busy = 0
    third = scratchpad_region(rng, bench.sets, size_log2=10, way=11, owner=1)
    await make_region(bench, 20, third)
    bench.request_start(0, 20)
    while bench.walk is None:
        await bench.cycle()
    await bench.cycle()
    assert bench.removed is None
    await bench.run_until_done()

    # Reset clears it
    walk = await unlock(bench, 20)
    assert bench.removed == (20, third)
    await bench.reset(3, keep_table=True)
    await bench.idle_cycles(3)
    assert bench.removed is None and bench.removed_cycles > 100
