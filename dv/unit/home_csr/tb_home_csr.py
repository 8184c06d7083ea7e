"""cocotb tests of scn_home_csr against the register model: every register, the write rules, log, counters, resets."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from home_csr_model import CACHING_TILES, CLASSES, COUNTER_NAMES, NAME, REG, HomeCsrModel

PERIOD_NS = 10
TILE_ID = 0x2B
REPORTERS = 4
REPORT_W = 4 + 40 + 7 + 4
CONFIG = [("enable", 1), ("recovery", 1), ("first_tile", 7), ("count_log2", 2), ("index", 3),
          ("probe_timeout", 32), ("unblock_timeout", 32), ("incarnation", 8), ("tile_valid", 16),
          ("tile_number", 112)]
MAPPED = sorted(REG.values())


def unpack_config(word):
    fields, position = {}, 0
    for name, width in reversed(CONFIG):
        fields[name] = word >> position & ((1 << width) - 1)
        position += width
    return fields


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = HomeCsrModel(TILE_ID)
        self.errors = []
        self.event_rate = 0.0
        self.report_rate = 0.0
        self.report_classes = list(range(CLASSES))
        self.reports = 0
        self.reset = True
        self.init_done = False
        self.synced = False
        self.transfers = 0
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.tile_id_i.value = TILE_ID
        dut.idle_i.value = 0
        dut.counts_i.value = 0
        dut.err_valid.value = 0
        dut.err_report.value = 0
        self.master = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_NS, unit="ns").start())
        self.master = ApbMaster(Apb4Bus.from_prefix(self.dut, "apb"), self.dut.clk_i, seednum=1)
        self.master.log.setLevel("WARNING")
        cocotb.start_soon(self.stimulus())
        cocotb.start_soon(self.monitor())
        await self.bring_up()

    async def bring_up(self, walk=12):
        self.reset, self.init_done = True, False
        await self.cycles(3)
        self.reset = False
        await self.cycles(walk)
        self.init_done = True
        await self.cycles(1)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # STIMULUS
    async def stimulus(self):
        dut, rng = self.dut, self.rng
        while True:
            await RisingEdge(dut.clk_i)
            dut.rst_ni.value = int(not self.reset)
            dut.init_done_i.value = int(self.init_done)
            dut.idle_i.value = int(rng.random() < 0.5)
            counts = 0
            for bit in range(8):
                if rng.random() < self.event_rate:
                    counts |= 1 << bit
            dut.counts_i.value = counts
            valid, packed = 0, 0
            for reporter in range(REPORTERS):
                if rng.random() < self.report_rate:
                    valid |= 1 << reporter
                    cls = rng.choice(self.report_classes)
                    word = cls << 51 | rng.getrandbits(40) << 11 | rng.getrandbits(7) << 4 | rng.getrandbits(4)
                    packed |= word << (REPORT_W * reporter)
            dut.err_valid.value = valid
            dut.err_report.value = packed

    # SCOREBOARD
    async def monitor(self):
        """Sample mid-cycle, compare with the model, then step the model as the next edge will."""
        dut, model = self.dut, self.model
        while True:
            await FallingEdge(dut.clk_i)
            rst_n = int(dut.rst_ni.value)
            init_done = int(dut.init_done_i.value)
            pready = int(dut.apb_pready.value)
            if not rst_n or not init_done:
                if pready or int(dut.irq_o.value):
                    self.errors.append("PREADY or the interrupt high in reset or before the walk ended")
                if not rst_n:
                    model.reset()
                    self.synced = True
                    continue
            if not self.synced:
                continue
            if init_done and int(dut.irq_o.value) != model.irq():
                self.errors.append(f"irq_o {int(dut.irq_o.value)}, expected {model.irq()}")
            self.check_config()
            write = None
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and pready:
                self.transfers += 1
                addr = int(dut.apb_paddr.value)
                name = NAME.get(addr)
                slverr = int(dut.apb_pslverr.value)
                if int(dut.apb_pwrite.value):
                    data, strb = int(dut.apb_pwdata.value), int(dut.apb_pstrb.value)
                    expected = int(model.write_error(addr, data, strb))
                    if slverr != expected:
                        self.errors.append(f"write {addr:#05x} {data:#x}/{strb:x}: PSLVERR {slverr}, "
                                           f"expected {expected}")
                    write = (addr, data, strb)
                else:
                    expected = int(name is None)
                    if slverr != expected:
                        self.errors.append(f"read {addr:#05x}: PSLVERR {slverr}, expected {expected}")
                    if name is not None:
                        value = int(dut.apb_prdata.value)
                        options = model.read_options(name, 1, int(dut.idle_i.value))
                        if value not in options:
                            self.errors.append(f"read {name}: {value:#x}, expected one of "
                                               f"{[hex(option) for option in sorted(options)[:4]]}")
                        else:
                            model.seen(name, value)
            counts = int(dut.counts_i.value)
            events = {name for bit, name in enumerate(reversed(COUNTER_NAMES)) if counts >> bit & 1}
            valid, packed = int(dut.err_valid.value), int(dut.err_report.value)
            reports = []
            for reporter in range(REPORTERS):
                if valid >> reporter & 1:
                    word = packed >> (REPORT_W * reporter)
                    reports.append((word >> 51 & 0xF, word >> 11 & ((1 << 40) - 1), word >> 4 & 0x7F, word & 0xF))
                    self.reports += 1
            model.step(write, events, reports)

    def check_config(self):
        got = unpack_config(int(self.dut.config_o.value))
        model = self.model
        numbers = sum(number << (7 * entry) for entry, number in enumerate(model.tile_number))
        want = dict(enable=model.enable, recovery=model.recovery, first_tile=model.first_tile,
                    count_log2=model.count_log2, index=model.index, probe_timeout=model.probe_timeout,
                    unblock_timeout=model.unblock_timeout, incarnation=model.incarnation,
                    tile_valid=sum(valid << entry for entry, valid in enumerate(model.tile_valid)),
                    tile_number=numbers)
        if got != want:
            self.errors.append(f"config {got} differs from {want}")

    # ACCESSES
    async def read(self, name_or_addr):
        addr = REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        value = await self.master.read(addr, error_expected=addr not in NAME)
        return int.from_bytes(value, byteorder="little")

    async def write(self, name_or_addr, data, strb=0xF, refused=False):
        addr = REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        await self.master.write(addr, data, strb=strb, error_expected=refused)

    async def write_checked(self, name, data, strb=0xF):
        """A write whose refusal the model decides, run when nothing else changes the model."""
        refused = self.model.write_error(REG[name], data, strb)
        await self.write(name, data, strb, refused)
        return refused

    def done(self):
        assert not self.errors, "\n".join(self.errors[:20])


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value after reset, and unlisted or unaligned offsets answer PSLVERR."""
    bench = Bench(dut, 1)
    await bench.start()
    for addr in MAPPED:
        await bench.read(addr)
    for addr in (0x018, 0x01C, 0x08C, 0x0B0, 0x0C4, 0x0E8, 0x1C0, 0xFFC, 0x011, 0x102, 0x043):
        await bench.read(addr)
        await bench.write(addr, 0xFFFF_FFFF, refused=True)
    bench.done()


@cocotb.test()
async def test_write_rules(dut):
    """Control, geometry, timeout and caching-tile rules, each refused case and each allowed one."""
    bench = Bench(dut, 2)
    await bench.start()
    model = bench.model
    # Read-only registers refuse writes.
    for name in ("ID", "TILE", "STATUS", "HOME_SIZES", "ERR_FIRST_CLASS", "IRQ_STATUS", "ERR_ADDR_LO3",
                 "ERR_ADDR_HI5", "ERR_SOURCE11"):
        assert await bench.write_checked(name, 0x1234_5678)
    # Geometry: the index must fit the count and name this tile.
    assert await bench.write_checked("HOME_GEOMETRY", TILE_ID | 1 << 8 | 2 << 16)
    assert await bench.write_checked("HOME_GEOMETRY", (TILE_ID - 1) | 1 << 8 | 0 << 16)
    assert not await bench.write_checked("HOME_GEOMETRY", (TILE_ID - 3) | 2 << 8 | 3 << 16)
    assert not await bench.write_checked("HOME_GEOMETRY", (TILE_ID - 5) % 128 | 3 << 8 | 5 << 16)
    assert (await bench.read("HOME_GEOMETRY")) == (TILE_ID - 5) % 128 | 3 << 8 | 5 << 16
    # Normal mode needs both timeouts.
    assert await bench.write_checked("HOME_CONTROL", 0x1)
    assert not await bench.write_checked("HOME_CONTROL", 0x3)  # ENABLE in recovery mode is allowed
    assert await bench.write_checked("HOME_GEOMETRY", TILE_ID)  # refused while ENABLE is set
    assert not await bench.write_checked("PROBE_TIMEOUT", 0)  # zero allowed in recovery mode
    assert not await bench.write_checked("PROBE_TIMEOUT", 5000)
    assert await bench.write_checked("HOME_CONTROL", 0x1)
    assert not await bench.write_checked("UNBLOCK_TIMEOUT", 0x0001_0000, strb=0x4)
    # Caching tiles: any entry while in recovery, no duplicates.
    assert not await bench.write_checked("CACHING_TILE0", 1 << 31 | 7)
    assert not await bench.write_checked("CACHING_TILE1", 1 << 31 | 9)
    assert await bench.write_checked("CACHING_TILE2", 1 << 31 | 7)
    assert not await bench.write_checked("CACHING_TILE1", 1 << 31 | 10)  # valid entry in recovery mode
    assert not await bench.write_checked("HOME_CONTROL", 0x1)  # ENABLE set, RECOVERY cleared
    assert model.recovery == 0 and model.enable == 1
    assert not await bench.write_checked("HOME_CONTROL", 0x3)  # a 1 leaves RECOVERY clear
    assert model.recovery == 0
    assert await bench.write_checked("PROBE_TIMEOUT", 0)
    assert await bench.write_checked("UNBLOCK_TIMEOUT", 0x0, strb=0xF)
    assert not await bench.write_checked("UNBLOCK_TIMEOUT", 0x0, strb=0x2)  # byte 1 was already 0
    assert await bench.write_checked("CACHING_TILE1", 0)  # valid entry outside recovery mode
    assert not await bench.write_checked("CACHING_TILE5", 1 << 31 | 12)  # a tile joins while running
    assert await bench.write_checked("CACHING_TILE6", 1 << 31 | 12)
    assert not await bench.write_checked("CACHING_TILE6", 12)  # an invalid copy is not a duplicate
    assert await bench.write_checked("HOME_GEOMETRY", model.first_tile | model.count_log2 << 8 | model.index << 16)
    assert not await bench.write_checked("HOME_CONTROL", 0x0)
    assert not await bench.write_checked("HOME_GEOMETRY", TILE_ID)
    # Strobes: bytes with a clear strobe keep their value.
    assert not await bench.write_checked("PROBE_TIMEOUT", 0xAABB_CCDD, strb=0x5)
    assert not await bench.write_checked("INCARNATION", 0x0000_0077, strb=0x2)
    assert not await bench.write_checked("INCARNATION", 0x0000_0077, strb=0x1)
    for name in ("PROBE_TIMEOUT", "UNBLOCK_TIMEOUT", "INCARNATION", "HOME_CONTROL", "HOME_GEOMETRY",
                 *(f"CACHING_TILE{entry}" for entry in range(CACHING_TILES))):
        await bench.read(name)
    bench.done()


@cocotb.test()
async def test_error_log(dut):
    """Reports of all reporters and classes: status, counts, first capture, first class, interrupt, W1C."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.write("ERR_IRQ_ENABLE", 0x0F0)
    await bench.write("IRQ_ENABLE", 1)
    rng = bench.rng
    for _ in range(6):
        bench.report_rate = rng.choice([0.05, 0.3, 0.8])
        bench.report_classes = rng.sample(range(16), rng.randint(1, 5))
        await bench.cycles(rng.randint(5, 60))
        bench.report_rate = 0.0
        await bench.cycles(2)
        for name in ("ERR_STATUS", "ERR_FIRST_CLASS", "IRQ_STATUS"):
            await bench.read(name)
        for cls in range(CLASSES):
            for name in ("ERR_COUNT", "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_SOURCE"):
                await bench.read(f"{name}{cls}")
        await bench.write("ERR_STATUS", rng.getrandbits(12), strb=rng.choice([0x1, 0x2, 0x3]))
        await bench.read("ERR_FIRST_CLASS")
        await bench.write(f"ERR_COUNT{rng.randrange(CLASSES)}", 0)
    await bench.write("ERR_STATUS", 0xFFF)
    await bench.read("ERR_FIRST_CLASS")
    await bench.read("IRQ_STATUS")
    bench.done()


@cocotb.test()
async def test_random_accesses(dut):
    """Random reads and writes, mapped or not, with random strobes, while events and reports arrive."""
    bench = Bench(dut, 4)
    await bench.start()
    bench.event_rate = 0.2
    bench.report_rate = 0.05
    rng = bench.rng
    addresses = MAPPED + [0x018, 0x08C, 0x0B0, 0x0C8, 0x1C0, 0x013]
    for _ in range(600):
        addr = rng.choice(addresses)
        if rng.random() < 0.4:
            await bench.read(addr)
        else:
            name = NAME.get(addr)
            data = rng.getrandbits(32)
            if name == "HOME_CONTROL":
                data &= 0x3
            elif name == "HOME_GEOMETRY" and rng.random() < 0.7:
                count = rng.randrange(4)
                index = rng.randrange(1 << count)
                data = (TILE_ID - index) % 128 | count << 8 | index << 16
            elif name is not None and name.startswith("CACHING_TILE"):
                data = (data & 1 << 31) | rng.choice([3, 9, 20, 33, 40, 41])
            strb = rng.choice([0xF, 0xF, 0x1, 0x3, 0x8, 0x0])
            # The refusal is checked cycle by cycle in the monitor; the master only needs to know it.
            refused = bench.model.write_error(addr, data, strb)
            await bench.write(addr, data, strb, refused)
    bench.event_rate = 0.0
    bench.report_rate = 0.0
    await bench.cycles(2)
    for addr in MAPPED:
        await bench.read(addr)
    assert bench.transfers > 600
    bench.done()


@cocotb.test()
async def test_error_count_saturates(dut):
    """ERR_COUNT of one class stops at 65,535 under four reports a cycle."""
    bench = Bench(dut, 5)
    await bench.start()
    bench.report_classes = [6]
    bench.report_rate = 1.0
    await bench.cycles(65536 // 4 + 50)
    bench.report_rate = 0.0
    await bench.cycles(2)
    assert await bench.read("ERR_COUNT6") == 0xFFFF
    await bench.write("ERR_COUNT6", 0, strb=0x1)
    assert await bench.read("ERR_COUNT6") == 0
    bench.done()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic returns every register to its reset value; an access started in reset waits."""
    bench = Bench(dut, 6)
    await bench.start()
    bench.event_rate = 0.3
    bench.report_rate = 0.1
    await bench.write_checked("PROBE_TIMEOUT", 77)
    await bench.write_checked("CACHING_TILE3", 1 << 31 | 44)
    await bench.write("HOME_CONTROL", 0x3)
    await bench.cycles(50)
    bench.reset, bench.init_done = True, False
    await bench.cycles(2)
    # Started in reset, this read completes in the first cycle PREADY is high, with the reset values.
    read = cocotb.start_soon(bench.read("HOME_CONTROL"))
    await bench.cycles(3)
    bench.reset = False
    await bench.cycles(10)
    bench.init_done = True
    value = await read
    assert value == 0x2, f"HOME_CONTROL {value:#x} after reset"
    bench.event_rate = 0.0
    bench.report_rate = 0.0
    await bench.cycles(2)
    for addr in MAPPED:
        await bench.read(addr)
    bench.done()
