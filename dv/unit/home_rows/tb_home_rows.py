"""Row buffers of the home: byte masks of the entry rows, the slot pools, and the arbitration of two writers
and two readers over three RAMs, against a model written from the row interfaces."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

ROW_BYTES = 32
ALL = (1 << ROW_BYTES) - 1
ENTRY, READ_POOL, WRITE_POOL = 0, 1, 2
POOL_ROWS = {ENTRY: 64, READ_POOL: 192, WRITE_POOL: 192}
SLOT_ROWS = 8
WATCHDOG_US = 1000


class RowsModel:
    """Rows as the interfaces define them: an entry row's mask holds the bytes written since its entry was
    taken, and an under write keeps those bytes. A WRITE slot row's mask is the strobes of its last write
    since its slot was taken, and none when no flit of the slot's packet wrote it, so a DRAM write never
    names a byte that the packet did not carry. A READ slot row, which DRAM beats fill whole, reads all
    bytes. A write in the cycle that takes its entry counts as one from before the take."""

    def __init__(self):
        self.data = {}  # (pool, index) -> bytearray
        self.known = {}  # (pool, index) -> bytes whose value is known
        self.mask = {(ENTRY, index): 0 for index in range(POOL_ROWS[ENTRY])}
        self.mask.update({(WRITE_POOL, index): 0 for index in range(POOL_ROWS[WRITE_POOL])})

    def read(self, pool, index):
        mask = ALL if pool == READ_POOL else self.mask.get((pool, index))
        return bytes(self.data.get((pool, index), bytes(ROW_BYTES))), self.known.get((pool, index), 0), mask

    def write(self, pool, index, data, strobes, over):
        key = (pool, index)
        row = self.data.setdefault(key, bytearray(ROW_BYTES))
        if pool == ENTRY:
            effective = strobes if over else strobes & ~self.mask[key]
            self.mask[key] |= strobes
        else:
            effective = strobes
            self.mask[key] = strobes
        for lane in range(ROW_BYTES):
            if effective >> lane & 1:
                row[lane] = data[lane]
        self.known[key] = self.known.get(key, 0) | effective

    def take(self, entries):
        for entry in entries:
            self.mask[(ENTRY, 2 * entry)] = 0
            self.mask[(ENTRY, 2 * entry + 1)] = 0

    def take_slot(self, slot):
        for row in range(SLOT_ROWS):
            self.mask[(WRITE_POOL, SLOT_ROWS * slot + row)] = 0


class RowsBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RowsModel()
        self.cycle = 0
        self.offers = {"in": None, "mw": None, "out": None, "mr": None}
        self.queues = {name: [] for name in self.offers}
        self.takes = []
        self.slot_takes = []
        self.out_first = {pool: True for pool in POOL_ROWS}
        self.pending = {"out": None, "mr": None}
        self.failures = []
        self.log = []  # (cycle, port) of each handshake
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for name in ("in_valid", "mw_valid", "out_valid", "mr_valid", "taken_valid", "slot_taken_valid"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0

    def fail(self, text):
        if len(self.failures) < 20:
            self.failures.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        for _ in range(4):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            for name in self.offers:
                if self.offers[name] is None and self.queues[name]:
                    self.offers[name] = self.queues[name].pop(0)
                offer = self.offers[name]
                getattr(dut, f"{name}_valid").value = int(offer is not None)
                if offer is not None:
                    getattr(dut, f"{name}_pool").value = offer["pool"]
                    getattr(dut, f"{name}_index").value = offer["index"]
                    if name in ("in", "mw"):
                        getattr(dut, f"{name}_data").value = int.from_bytes(offer["data"], "little")
                        getattr(dut, f"{name}_strb").value = offer["strobes"]
                        getattr(dut, f"{name}_over").value = offer["over"]
            take = self.takes.pop(0) if self.takes else None
            dut.taken_valid.value = int(take is not None)
            if take is not None:
                dut.taken_last_line.value = len(take) - 1
                dut.taken_entries.value = sum(entry << (5 * line) for line, entry in enumerate(take))
            slot_take = self.slot_takes.pop(0) if self.slot_takes else None
            dut.slot_taken_valid.value = int(slot_take is not None)
            if slot_take is not None:
                dut.slot_taken.value = slot_take
            await ReadOnly()
            self.check_cycle(take, slot_take)

    def check_cycle(self, take, slot_take):
        dut = self.dut
        # read data of the handshakes of the cycle before
        for name in ("out", "mr"):
            rvalid = int(getattr(dut, f"{name}_rvalid").value)
            expected = self.pending[name]
            if bool(rvalid) != (expected is not None):
                self.fail(f"{name} rvalid {rvalid}, expected {int(expected is not None)}")
            if rvalid and expected is not None:
                data = int(getattr(dut, f"{name}_rdata").value).to_bytes(ROW_BYTES, "little")
                mask = int(getattr(dut, f"{name}_rmask").value)
                want, known, want_mask = expected["result"]
                if any(data[lane] != want[lane] for lane in range(ROW_BYTES) if known >> lane & 1):
                    self.fail(f"{name} read of pool {expected['pool']} row {expected['index']}: {data.hex()} "
                              f"expected {want.hex()} on lanes {known:#x}")
                if want_mask is not None and mask != want_mask:
                    self.fail(f"{name} read of pool {expected['pool']} row {expected['index']}: mask {mask:#x} "
                              f"expected {want_mask:#x}")
                if expected.get("callback"):
                    expected["callback"](data, mask)
            self.pending[name] = None

        ready = {name: int(getattr(dut, f"{name}_ready").value) for name in self.offers}
        offers = self.offers

        # writers: the memory unit first on a shared RAM
        if offers["mw"] is not None and not ready["mw"]:
            self.fail("memory unit's write refused")
        if offers["in"] is not None:
            shared = offers["mw"] is not None and offers["mw"]["pool"] == offers["in"]["pool"]
            if ready["in"] == shared:
                self.fail(f"input's write ready {ready['in']} with the memory unit's write on "
                          f"{'the same' if shared else 'another'} RAM")

        # readers: round robin on a shared RAM
        if offers["out"] is not None and offers["mr"] is not None and offers["out"]["pool"] == offers["mr"]["pool"]:
            pool = offers["out"]["pool"]
            winner = "out" if self.out_first[pool] else "mr"
            loser = "mr" if winner == "out" else "out"
            if not ready[winner] or ready[loser]:
                self.fail(f"readers on pool {pool}: ready out {ready['out']} mr {ready['mr']}, expected {winner}")
            self.out_first[pool] = not self.out_first[pool]
        else:
            for name in ("out", "mr"):
                if offers[name] is not None and not ready[name]:
                    self.fail(f"{name} read refused with its RAM free")

        # reads see the rows before this cycle's writes
        for name in ("out", "mr"):
            if offers[name] is not None and ready[name]:
                offer = offers[name]
                self.pending[name] = dict(offer, result=self.model.read(offer["pool"], offer["index"]))
                self.log.append((self.cycle, name))
                offers[name] = None
        for name in ("mw", "in"):
            if offers[name] is not None and ready[name]:
                offer = offers[name]
                self.model.write(offer["pool"], offer["index"], offer["data"], offer["strobes"], offer["over"])
                self.log.append((self.cycle, name))
                if offer.get("callback"):
                    offer["callback"]()
                offers[name] = None
        # a take in the cycle of a write to its rows empties them after the write
        if take is not None:
            self.model.take(take)
        if slot_take is not None:
            self.model.take_slot(slot_take)

    def write(self, port, pool, index, data, strobes, over=1):
        self.queues[port].append(dict(pool=pool, index=index, data=data, strobes=strobes, over=over))

    def read(self, port, pool, index):
        self.queues[port].append(dict(pool=pool, index=index))

    async def drain(self, extra=4):
        while (any(self.queues.values()) or any(offer is not None for offer in self.offers.values()) or self.takes
               or self.slot_takes):
            await FallingEdge(self.dut.clk_i)
        for _ in range(extra):
            await FallingEdge(self.dut.clk_i)

    def check(self):
        assert not self.failures, self.failures[:6]


def row(rng):
    return bytes(rng.randrange(256) for _ in range(ROW_BYTES))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def MaskSemantics(dut):
    """Over and under writes of entry rows, the mask read back with the data, a take that empties the masks
    of the lines of a request, and slot rows that return the strobes of their last write."""
    bench = RowsBench(dut, seed=31)
    rng = bench.rng
    await bench.start()
    bench.takes.append([5, 9])
    await bench.drain()
    bench.write("in", ENTRY, 10, row(rng), 0x0000FFFF, over=1)
    bench.write("mw", ENTRY, 10, row(rng), ALL, over=0)
    bench.write("in", ENTRY, 10, row(rng), 0x000000F0, over=1)
    bench.read("out", ENTRY, 10)
    bench.write("mw", ENTRY, 11, row(rng), 0x0F0F0F0F, over=0)
    bench.write("mw", ENTRY, 11, row(rng), ALL, over=0)
    bench.read("mr", ENTRY, 11)
    bench.read("out", ENTRY, 18)
    await bench.drain()
    bench.takes.append([5, 6, 7, 8])
    await bench.drain()
    bench.read("out", ENTRY, 10)
    bench.read("out", ENTRY, 11)
    bench.read("out", ENTRY, 17)
    bench.write("mw", ENTRY, 10, row(rng), ALL, over=0)
    bench.read("mr", ENTRY, 10)
    bench.write("in", WRITE_POOL, 8 * 23 + 7, row(rng), 0xFFFF0000, over=1)
    bench.write("mw", READ_POOL, 8 * 3, row(rng), ALL, over=1)
    bench.read("mr", WRITE_POOL, 8 * 23 + 7)
    bench.read("out", READ_POOL, 8 * 3)
    await bench.drain()
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def SlotRowsUnwritten(dut):
    """A WRITE slot reused by a packet that writes only some of its rows, as one cut by its sender's reset
    or one whose tail comes early does: the rows it did not write read with no strobes, whatever the slot's
    earlier packet left there, so the DRAM write leaves those bytes alone."""
    bench = RowsBench(dut, seed=34)
    rng = bench.rng
    await bench.start()
    slot = 5
    bench.slot_takes.append(slot)
    await bench.drain()
    for k in range(SLOT_ROWS):
        bench.write("in", WRITE_POOL, SLOT_ROWS * slot + k, row(rng), ALL)
    await bench.drain()
    bench.slot_takes.append(slot)
    await bench.drain()
    seen = {}
    bench.write("in", WRITE_POOL, SLOT_ROWS * slot, row(rng), 0xFFFFFF00)
    bench.write("in", WRITE_POOL, SLOT_ROWS * slot + 1, row(rng), ALL)
    bench.write("in", WRITE_POOL, SLOT_ROWS * slot + 2, row(rng), 0)
    await bench.drain()
    for k in range(SLOT_ROWS):
        bench.queues["mr"].append(dict(pool=WRITE_POOL, index=SLOT_ROWS * slot + k,
                                       callback=lambda data, mask, k=k: seen.__setitem__(k, mask)))
    await bench.drain()
    want = {0: 0xFFFFFF00, 1: ALL, 2: 0, **{k: 0 for k in range(3, SLOT_ROWS)}}
    assert seen == want, {k: hex(mask) for k, mask in seen.items()}
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def Arbitration(dut):
    """Both writers on one RAM: the memory unit's beat goes first and the input's waits a cycle. Both
    readers on one RAM take turns; on different RAMs every port goes in the same cycle."""
    bench = RowsBench(dut, seed=32)
    rng = bench.rng
    await bench.start()
    bench.write("in", ENTRY, 3, row(rng), ALL)
    bench.write("mw", ENTRY, 4, row(rng), ALL)
    await bench.drain()
    assert [name for _, name in bench.log] == ["mw", "in"] and bench.log[1][0] == bench.log[0][0] + 1, bench.log
    bench.log.clear()
    bench.write("in", WRITE_POOL, 9, row(rng), ALL)
    bench.write("mw", READ_POOL, 9, row(rng), ALL)
    bench.read("out", READ_POOL, 17)
    bench.read("mr", WRITE_POOL, 17)
    await bench.drain()
    assert len({cycle for cycle, _ in bench.log}) == 1, bench.log
    bench.log.clear()
    for index in range(6):
        bench.read("out", ENTRY, index)
        bench.read("mr", ENTRY, 10 + index)
    await bench.drain()
    order = [name for _, name in bench.log]
    assert order == ["out", "mr"] * 6, order
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def RandomPorts(dut):
    """Random writes and reads on all four ports over a few rows of each RAM, with takes in between."""
    bench = RowsBench(dut, seed=33)
    rng = bench.rng
    await bench.start()
    for _ in range(3000):
        for port in ("in", "mw", "out", "mr"):
            if len(bench.queues[port]) < 2 and rng.random() < 0.6:
                # DRAM read beats never fill a WRITE slot
                pool = rng.choice((ENTRY, READ_POOL) if port == "mw" else (ENTRY, READ_POOL, WRITE_POOL))
                index = rng.randrange(6) if pool == ENTRY else rng.choice((0, 1, 8 * 23 + 7, 100))
                if port in ("in", "mw"):
                    strobes = rng.choice((ALL, 0, rng.getrandbits(ROW_BYTES)))
                    bench.write(port, pool, index, row(rng), strobes, over=rng.randrange(2))
                else:
                    bench.read(port, pool, index)
        if rng.random() < 0.05:
            bench.takes.append(rng.sample(range(3), rng.randrange(1, 4)))
        if rng.random() < 0.03:
            bench.slot_takes.append(rng.choice((0, 12, 23)))
        await FallingEdge(dut.clk_i)
    await bench.drain()
    print(f"row port handshakes: {len(bench.log)} in {bench.cycle} cycles")
    bench.check()
