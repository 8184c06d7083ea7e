"""Region table: random lookups, commit atomicity and reset against the model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.model.art import (
    KIND_SCRATCHPAD,
    NUM_REGIONS,
    PADDR_W,
    REGION_MIN_LOG2,
    Region,
    RegionTable,
    pack_hit,
)

PERIOD_NS = 10
PORTS = ("core", "ni_in", "ni_out")


def random_region(rng, anchors):
    """Region of random size and kind, often placed over an anchor so regions overlap."""
    size = rng.choice([rng.randint(10, 16), rng.randint(10, 39), rng.randint(0, 63)])
    if anchors and rng.random() < 0.7:
        addr = rng.choice(anchors)
    else:
        addr = rng.getrandbits(PADDR_W)
    return Region(
        valid=int(rng.random() < 0.85),
        kind=rng.randint(0, 3),
        size_log2=size,
        base=(addr >> REGION_MIN_LOG2) ^ rng.choice([0, 0, rng.getrandbits(PADDR_W - REGION_MIN_LOG2)]),
        way=rng.randint(0, 15),
        owner=rng.randint(0, 15),
        local_read=rng.randint(0, 1),
        local_write=rng.randint(0, 1),
        remote_read=rng.randint(0, 1),
        remote_write=rng.randint(0, 1),
    )


def random_addr(rng, table, anchors):
    choice = rng.random()
    if choice < 0.5:
        region = rng.choice(table.active)
        shift = max(region.size_log2, REGION_MIN_LOG2)
        if shift >= PADDR_W:
            return rng.getrandbits(PADDR_W)
        high = (region.base << REGION_MIN_LOG2) >> shift
        return ((high << shift) | rng.getrandbits(shift)) & ((1 << PADDR_W) - 1)
    if choice < 0.8 and anchors:
        return rng.choice(anchors) ^ (rng.getrandbits(12) << rng.randint(0, 28))
    return rng.getrandbits(PADDR_W)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RegionTable()
        self.anchors = [self.rng.getrandbits(PADDR_W) for _ in range(6)]
        self.last_read = 0
        self.last_write = None
        self.removed = None  # (index, entry) of the last unlock while drains may match it
        self.idle()

    def idle(self):
        dut = self.dut
        dut.shadow_write.value = 0
        dut.shadow_index.value = 0
        dut.shadow_entry.value = 0
        dut.commit.value = 0
        dut.commit_index.value = 0
        dut.read_index.value = 0
        for port in PORTS:
            getattr(dut, f"{port}_addr").value = 0
            getattr(dut, f"{port}_unlanded").value = 0
            getattr(dut, f"{port}_counter_drain").value = 0
        dut.fence.value = 0
        self.set_removed(None)

    def set_removed(self, removed):
        """Entry of the last unlock as the reconfiguration unit presents it, or None."""
        self.removed = removed
        self.dut.removed_valid.value = int(removed is not None)
        self.dut.removed_index.value = removed[0] if removed else 0
        self.dut.removed_entry.value = removed[1].pack() if removed else 0

    def expected(self, port, addr, drain):
        """A counter drain on NI-out that finds no active entry takes the entry of the last unlock."""
        hit, _, _ = self.model.lookup(addr)
        if port != "ni_out" or not drain or hit or self.removed is None or not self.removed[1].covers(addr):
            return self.model.lookup_packed(addr)
        index, region = self.removed
        shift = min(max(region.size_log2, REGION_MIN_LOG2), PADDR_W)
        return pack_hit(1, index, replace(region, base=((addr >> shift) << shift) >> REGION_MIN_LOG2))

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_NS, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.model.reset()
        self.last_read = 0
        self.last_write = None
        self.dut.rst_ni.value = 1
        self.set_removed(None)

    def commit_choice(self):
        """A commit names the entry read or written in the cycle before."""
        if self.last_write is not None and self.rng.random() < 0.5:
            return self.last_write
        return self.last_read

    async def cycle(self, shadow_write=None, commit=None, addrs=None, read_index=0, drains=(0, 0, 0)):
        """Drive one cycle, check the lookups and the readback of the last read index."""
        dut = self.dut
        if commit is not None:
            assert commit in (self.last_read, self.last_write), "test breaks the commit rule"
        dut.shadow_write.value = int(shadow_write is not None)
        if shadow_write is not None:
            dut.shadow_index.value = shadow_write[0]
            dut.shadow_entry.value = shadow_write[1].pack()
        dut.commit.value = int(commit is not None)
        dut.commit_index.value = commit if commit is not None else 0
        dut.read_index.value = read_index
        if addrs is None:
            addrs = [random_addr(self.rng, self.model, self.anchors) for _ in PORTS]
        for port, addr, drain in zip(PORTS, addrs, drains):
            getattr(dut, f"{port}_addr").value = addr
            getattr(dut, f"{port}_counter_drain").value = drain
        await ReadOnly()
        for port, addr, drain in zip(PORTS, addrs, drains):
            got = int(getattr(dut, f"{port}_result").value)
            expected = self.expected(port, addr, drain)
            assert got == expected, (
                f"{port} lookup {addr:#012x} (drain {drain}): got {got:#x}, expected {expected:#x} "
                f"({self.model.lookup(addr)}, removed {self.removed})"
            )
        assert int(dut.read_shadow.value) == self.model.shadow[self.last_read].pack(), "shadow readback"
        assert int(dut.read_active.value) == self.model.active[self.last_read].pack(), "active readback"
        await RisingEdge(dut.clk_i)
        self.model.step(shadow_write, commit)
        self.last_read = read_index
        self.last_write = shadow_write[0] if shadow_write is not None else None

    async def fill(self):
        for index in range(NUM_REGIONS):
            region = random_region(self.rng, self.anchors)
            await self.cycle(shadow_write=(index, region), read_index=index)
            await self.cycle(commit=index, read_index=index)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_lookups(dut):
    """Random entries, overlapping regions, lowest index wins on all three ports."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.fill()
    rng = bench.rng
    for _ in range(6000):
        shadow_write = None
        commit = None
        if rng.random() < 0.2:
            index = rng.randrange(NUM_REGIONS) if rng.random() < 0.5 else rng.randrange(8)
            shadow_write = (index, random_region(rng, bench.anchors))
        if rng.random() < 0.2:
            commit = bench.commit_choice()
        read_index = rng.randrange(NUM_REGIONS) if rng.random() < 0.5 else rng.randrange(8)
        await bench.cycle(shadow_write, commit, read_index=read_index)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def commit_atomicity(dut):
    """Lookups into an entry in the cycles around its commit see the old or the new entry whole."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.fill()
    rng = bench.rng
    for _ in range(1500):
        index = rng.randrange(4)
        old = bench.model.active[index]
        new = random_region(rng, bench.anchors)
        # Both regions' addresses on every port, and the commit together with the next shadow write
        probes = []
        for region in (old, new):
            shift = min(max(region.size_log2, REGION_MIN_LOG2), PADDR_W)
            probes.append(((region.base << REGION_MIN_LOG2) | rng.getrandbits(shift)) & ((1 << PADDR_W) - 1))
        await bench.cycle(shadow_write=(index, new), addrs=[probes[0], probes[1], probes[0]], read_index=index)
        await bench.cycle(commit=index, addrs=[probes[1], probes[0], probes[1]], read_index=index)
        await bench.cycle(
            shadow_write=(index, random_region(rng, bench.anchors)),
            commit=index,
            addrs=[probes[0], probes[1], probes[1]],
            read_index=index,
        )
        await bench.cycle(addrs=[probes[1], probes[0], probes[0]], read_index=index)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset under traffic clears every entry; the first cycle after reset already writes and commits."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = bench.rng
    for _ in range(3):
        await bench.fill()
        for _ in range(200):
            await bench.cycle(
                (rng.randrange(NUM_REGIONS), random_region(rng, bench.anchors)),
                bench.commit_choice(),
                read_index=rng.randrange(NUM_REGIONS),
            )
        # Traffic keeps running while reset is low
        dut.rst_ni.value = 0
        dut.shadow_write.value = 1
        dut.commit.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        bench.model.reset()
        bench.last_read = 0
        bench.last_write = None
        dut.rst_ni.value = 1
        region = Region(valid=1, kind=1, size_log2=12, base=rng.getrandbits(30), way=3)
        await bench.cycle(shadow_write=(5, region), read_index=5)
        for index in range(NUM_REGIONS):
            await bench.cycle(commit=5 if index == 0 else None, read_index=index)
        addr = region.base << REGION_MIN_LOG2
        await bench.cycle(addrs=[addr, addr | 0xFFF, addr ^ 0x1000], read_index=5)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def fence_epochs(dut):
    """Every port takes the table's epoch. A fence or a commit flips it for the next cycle while no port reports
    an unanswered access of the other epoch, and otherwise leaves a flip pending until no port does. The table
    is busy while a flip is pending or such an access is reported; reset returns to epoch 0 with none pending."""
    bench = Bench(dut, 14)
    await bench.start()
    rng = bench.rng
    epoch = 0
    pending = False
    flips = 0
    held = 0
    busy_cycles = 0
    for step in range(3000):
        if step == 1500:
            dut.rst_ni.value = 0
            dut.fence.value = 1
            dut.commit.value = 1
            for _ in range(2):
                await RisingEdge(dut.clk_i)
            dut.rst_ni.value = 1
            epoch = 0
            pending = False
        fence = int(rng.random() < 0.04)
        commit = int(rng.random() < 0.04)
        unlanded = {port: rng.getrandbits(2) if rng.random() < 0.3 else 0 for port in PORTS}
        dut.fence.value = fence
        dut.commit.value = commit
        for port in PORTS:
            getattr(dut, f"{port}_unlanded").value = unlanded[port]
        await ReadOnly()
        for port in PORTS:
            assert int(getattr(dut, f"{port}_epoch").value) == epoch, f"{port} epoch at step {step}"
        earlier = any(value >> (1 - epoch) & 1 for value in unlanded.values())
        busy = pending or earlier
        assert int(dut.fence_busy.value) == int(busy), f"fence_busy at step {step}"
        busy_cycles += busy
        await RisingEdge(dut.clk_i)
        wanted = fence or commit or pending
        if wanted and not earlier:
            epoch ^= 1
            flips += 1
        held += wanted and earlier and not pending
        pending = wanted and earlier
    assert flips > 50 and held > 20 and busy_cycles > 100


class Access:
    def __init__(self, port, epoch, cycle):
        self.port = port
        self.epoch = epoch
        self.cycle = cycle


@cocotb.test(timeout_time=400, timeout_unit="us")
async def commit_drain(dut):
    """Accesses are looked up on the three ports in the epoch they see and answered after random delays, and
    commits and fences come at random, often while accesses of both epochs are unanswered. Once a commit is
    made, the table is busy in the next cycle if any access looked up up to the commit's cycle is unanswered,
    and whenever it is not busy, every access looked up up to the last commit or fence has been answered."""
    bench = Bench(dut, 15)
    await bench.start()
    rng = bench.rng
    open_accesses = []
    last_request = None
    busy_after_commit = 0
    drains = 0
    for cycle in range(8000):
        # bursts of lookups, then quiet stretches, so that drains end
        rate = 0.5 if (cycle // 400) % 2 == 0 else 0.02
        request = rng.random() < 0.03
        commit = request and rng.random() < 0.7
        dut.commit.value = int(commit)
        dut.fence.value = int(request and not commit)
        for port in PORTS:
            bits = 0
            for access in open_accesses:
                if access.port == port:
                    bits |= 1 << access.epoch
            getattr(dut, f"{port}_unlanded").value = bits
        await ReadOnly()
        busy = int(dut.fence_busy.value)
        epoch = int(dut.core_epoch.value)
        if not busy and last_request is not None:
            early = [access for access in open_accesses if access.cycle <= last_request]
            assert not early, (f"cycle {cycle}: not busy while {len(early)} accesses looked up by the request of "
                               f"cycle {last_request} are unanswered")
            drains += 1
        if last_request == cycle - 1 and any(access.cycle <= last_request for access in open_accesses):
            assert busy, f"cycle {cycle}: not busy after the request of cycle {last_request}"
            busy_after_commit += 1
        await RisingEdge(dut.clk_i)
        if request:
            last_request = cycle
        open_accesses = [access for access in open_accesses if rng.random() > 0.08]
        for port in PORTS:
            if rng.random() < rate:
                open_accesses.append(Access(port, epoch, cycle))
    assert busy_after_commit > 50 and drains > 50, (busy_after_commit, drains)


def region_addr(rng, region):
    """Random address inside a region."""
    shift = min(max(region.size_log2, REGION_MIN_LOG2), PADDR_W)
    return ((region.base << REGION_MIN_LOG2) | rng.getrandbits(shift)) & ((1 << PADDR_W) - 1)


def scratchpad_entry(rng, size_log2, way, owner):
    addr = (1 << 39) | rng.randrange(0, 1 << 38, 1 << size_log2)
    return Region(valid=1, kind=KIND_SCRATCHPAD, size_log2=size_log2, base=addr >> REGION_MIN_LOG2, way=way,
                  owner=owner, local_read=1, local_write=1, remote_read=1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def removed_entry_drains(dut):
    """After an unlock removes its entry, a counter drain on NI-out into the region takes the removed entry with
    its owner and way, while a lookup that is not a drain, on any port, misses. An active entry still wins over
    it, an address outside it misses, and once the reconfiguration unit drops it the drain misses too."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = bench.rng
    empty = Region()
    removed = scratchpad_entry(rng, 14, way=9, owner=5)
    await bench.cycle(shadow_write=(3, removed), read_index=3)
    await bench.cycle(commit=3, read_index=3)
    inside = region_addr(rng, removed)
    outside = inside ^ (1 << 20)
    assert bench.model.lookup(inside)[:2] == (1, 3)

    # the removal, with the entry presented from the next edge on
    await bench.cycle(shadow_write=(3, empty), read_index=3)
    await bench.cycle(commit=3, addrs=[inside] * 3, drains=(1, 1, 1), read_index=3)
    bench.set_removed((3, removed))
    for _ in range(40):
        addr = region_addr(rng, removed)
        await bench.cycle(addrs=[addr, addr, addr], drains=(0, 0, 1))
        got = int(dut.ni_out_result.value)
        expected = bench.expected("ni_out", addr, 1)
        assert got == expected and expected >> 57 & 1, "drain missed the removed entry"
        assert bench.model.lookup(addr)[0] == 0
    await bench.cycle(addrs=[inside, inside, inside], drains=(1, 1, 0))
    assert int(dut.ni_out_result.value) == 0 and int(dut.core_result.value) == 0, "lookup other than a drain hit"
    await bench.cycle(addrs=[outside, outside, outside], drains=(1, 1, 1))
    assert int(dut.ni_out_result.value) == 0, "drain outside the removed region hit"

    # an active entry over part of the region wins
    over = Region(valid=1, kind=KIND_SCRATCHPAD, size_log2=10, base=inside >> REGION_MIN_LOG2, way=4, owner=2)
    await bench.cycle(shadow_write=(1, over), read_index=1)
    await bench.cycle(commit=1, read_index=1)
    await bench.cycle(addrs=[inside, inside, inside], drains=(1, 1, 1))
    assert (int(dut.ni_out_result.value) >> 51) & 0x3F == 1, "removed entry won over an active one"
    await bench.cycle(addrs=[inside, inside, inside ^ (1 << 11)], drains=(1, 1, 1))
    assert (int(dut.ni_out_result.value) >> 51) & 0x3F == 3

    # the next walk's start drops the entry
    bench.set_removed(None)
    for _ in range(10):
        addr = region_addr(rng, removed) | (1 << 13)
        await bench.cycle(addrs=[addr, addr, addr], drains=(1, 1, 1))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def random_drains_over_removed(dut):
    """Random lookups, commits and drains while removed entries come and go. Commits that remove an entry hand
    it to the table as the entry of the last unlock, often under addresses of other active entries."""
    bench = Bench(dut, 17)
    await bench.start()
    await bench.fill()
    rng = bench.rng
    removals = 0
    for _ in range(4000):
        shadow_write = None
        commit = None
        if rng.random() < 0.1:
            index = rng.randrange(8)
            entry = Region() if rng.random() < 0.5 else random_region(rng, bench.anchors)
            shadow_write = (index, entry)
        if rng.random() < 0.1:
            commit = bench.commit_choice()
        addrs = [random_addr(rng, bench.model, bench.anchors) for _ in PORTS]
        if bench.removed is not None and rng.random() < 0.6:
            addrs[2] = region_addr(rng, bench.removed[1])
        drains = tuple(int(rng.random() < 0.5) for _ in PORTS)
        before = bench.model.active[commit] if commit is not None else None
        await bench.cycle(shadow_write, commit, addrs=addrs, read_index=rng.randrange(8), drains=drains)
        if commit is not None and before.valid and not bench.model.active[commit].valid:
            bench.set_removed((commit, before))
            removals += 1
        elif rng.random() < 0.01:
            bench.set_removed(None)
    assert removals > 20, removals
