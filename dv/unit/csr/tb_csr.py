"""Register block: every register, strobes, errors, error log, incarnation table and resets against the model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from dv.model.art import PADDR_W, REGION_MIN_LOG2, Region
from dv.model.csr import (
    COUNT_MAX,
    ERR_CLASS_BASE,
    ERR_CLASS_STRIDE,
    ID_VALUE,
    NUM_ERR_CLASSES,
    NUM_REPORTERS,
    REG,
    REPORTER_CLASSES,
    REPORT_W,
    SOURCE_W,
    CsrModel,
    Inputs,
    Report,
    control_word,
    decode,
    expect_error,
)

DRAINING = 1 << 1
PERIOD_NS = 10
TILE_ID = 0x2A
OUTPUTS = (
    "irq_o",
    "config_o",
    "reconf_start_o",
    "reconf_unlock_o",
    "reconf_index_o",
    "maint_start_o",
    "maint_clean_o",
    "maint_invalidate_o",
    "maint_set_way_o",
    "maint_way_o",
    "maint_addr_o",
    "scrub_enable_o",
    "scrub_interval_o",
    "scrub_resume_o",
    "lookup_epoch",
)
SCRUB_INPUTS = (
    "scrub_parked_i",
    "scrub_checked_i",
    "scrub_tag_corrected_i",
    "scrub_tag_uncorrectable_i",
    "scrub_data_corrected_i",
    "scrub_data_uncorrectable_i",
)
CLASS_ADDRS = [ERR_CLASS_BASE + ERR_CLASS_STRIDE * cls + 4 * word for cls in range(NUM_ERR_CLASSES) for word in range(4)]
MAPPED = list(REG.values()) + CLASS_ADDRS


def unpack_reports(valid, packed):
    reports = []
    for reporter in range(NUM_REPORTERS):
        if valid >> reporter & 1:
            word = packed >> (REPORT_W * reporter)
            reports.append(Report(cls=(word >> (PADDR_W + SOURCE_W)) & 0xF, addr=(word >> SOURCE_W) & ((1 << PADDR_W) - 1),
                                  source=word & ((1 << SOURCE_W) - 1)))
        else:
            reports.append(None)
    return reports


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.model = CsrModel()
        self.cycles = 0
        self.transfers = 0
        self.ready_low_cycles = 0
        self.synced = False  # the model starts at the first reset edge
        self.lookup_anchor = []
        self.tasks = []
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.tile_id_i.value = TILE_ID
        dut.reconf_busy_i.value = 0
        dut.reconf_done_i.value = 0
        dut.maint_busy_i.value = 0
        dut.maint_done_i.value = 0
        dut.err_valid.value = 0
        dut.err_report.value = 0
        dut.inc_read_i.value = 0
        dut.inc_read_tile_i.value = 0
        dut.inc_follow_read_i.value = 0
        dut.inc_follow_tile_i.value = 0
        dut.inc_core_read_i.value = 0
        dut.inc_core_tile_i.value = 0
        dut.lookup_addr.value = 0
        dut.lookup_unlanded.value = 0
        for name in SCRUB_INPUTS:
            getattr(dut, name).value = 0
        self.master = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_NS, unit="ns").start())
        self.master = ApbMaster(Apb4Bus.from_entity(self.dut), self.dut.clk_i, seednum=self.seed)
        self.master.log.setLevel("WARNING")
        cocotb.start_soon(self.monitor())
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.dut.init_done_i.value = 1

    # SCOREBOARD
    async def monitor(self):
        """Sample mid-cycle, compare with the model, then clock the model as the next edge will."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycles += 1
            rst_n = int(dut.rst_ni.value)
            init_done = int(dut.init_done_i.value)
            pready = int(dut.pready.value)
            access = int(dut.psel.value) and int(dut.penable.value)
            transfer = None
            if access and pready:
                transfer = (int(dut.pwrite.value), int(dut.paddr.value), int(dut.pwdata.value), int(dut.pstrb.value))
            inputs = Inputs(
                rst_n=rst_n,
                init_done=init_done,
                tile_id=int(dut.tile_id_i.value),
                transfer=transfer,
                reports=unpack_reports(int(dut.err_valid.value), int(dut.err_report.value)),
                inc_read=int(dut.inc_read_tile_i.value) if int(dut.inc_read_i.value) else None,
                inc_follow_read=int(dut.inc_follow_tile_i.value) if int(dut.inc_follow_read_i.value) else None,
                inc_core_read=int(dut.inc_core_tile_i.value) if int(dut.inc_core_read_i.value) else None,
                reconf_busy=int(dut.reconf_busy_i.value),
                reconf_done=int(dut.reconf_done_i.value),
                maint_busy=int(dut.maint_busy_i.value),
                maint_done=int(dut.maint_done_i.value),
                scrub_parked=int(dut.scrub_parked_i.value),
                scrub_checked=bin(int(dut.scrub_checked_i.value)).count("1"),
                scrub_corrected=sum(bin(int(getattr(dut, name).value)).count("1")
                                    for name in ("scrub_tag_corrected_i", "scrub_data_corrected_i")),
                scrub_uncorrected=sum(bin(int(getattr(dut, name).value)).count("1")
                                      for name in ("scrub_tag_uncorrectable_i", "scrub_data_uncorrectable_i")),
                unlanded=int(dut.lookup_unlanded.value),
            )
            if not (rst_n and init_done):
                assert not pready, "PREADY high in reset or before init done"
            if not self.synced:
                if not rst_n:
                    self.synced = True
                    self.model.clock(inputs)
                continue
            if access and not pready:
                self.ready_low_cycles += 1
            if transfer is not None:
                self.transfers += 1
                write, addr, _, _ = transfer
                error = expect_error(addr, write)
                assert int(dut.pslverr.value) == error, f"PSLVERR at {addr:#05x} write={write}"
                if not write and not error:
                    expected = self.model.read(addr, inputs)
                    if expected is not None:
                        got = int(dut.prdata.value)
                        assert got == expected, f"read {addr:#05x} ({decode(addr)}): got {got:#x}, expected {expected:#x}"
            else:
                assert int(dut.pslverr.value) == 0, "PSLVERR outside a completing access"
            for name, expected in self.model.outputs(inputs).items():
                got = int(getattr(dut, name).value)
                assert got == expected, f"{name}: got {got:#x}, expected {expected:#x}"
            if self.model.inc_pending is not None:
                got = int(dut.inc_read_data_o.value)
                assert got == self.model.inc_pending, f"NI-out incarnation: got {got:#x}, expected {self.model.inc_pending:#x}"
            if self.model.inc_follow_pending is not None:
                got = int(dut.inc_follow_data_o.value)
                expected = self.model.inc_follow_pending
                assert got == expected, f"NI-in stamp incarnation: got {got:#x}, expected {expected:#x}"
            if self.model.inc_core_pending is not None:
                got = int(dut.inc_core_data_o.value)
                expected = self.model.inc_core_pending
                assert got == expected, f"core port stamp incarnation: got {got:#x}, expected {expected:#x}"
            lookup_addr = int(dut.lookup_addr.value)
            got = int(dut.lookup_result.value)
            expected = self.model.art.lookup_packed(lookup_addr)
            assert got == expected, f"lookup {lookup_addr:#012x}: got {got:#x}, expected {expected:#x}"
            self.model.clock(inputs)

    # STIMULUS
    async def read(self, name_or_addr, expected=None):
        addr = REG.get(name_or_addr, name_or_addr)
        value = await self.master.read(addr, error_expected=expect_error(addr, False))
        value = int.from_bytes(value, "little")
        if expected is not None:
            assert value == expected, f"read {addr:#05x}: got {value:#x}, expected {expected:#x}"
        return value

    async def write(self, name_or_addr, data, strb=0xF):
        addr = REG.get(name_or_addr, name_or_addr)
        await self.master.write(addr, data, strb=strb, error_expected=expect_error(addr, True))

    def spawn(self, coro):
        task = cocotb.start_soon(coro)
        self.tasks.append(task)
        return task

    def stop_tasks(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []

    async def reporters(self, rate, classes=None):
        """Random reports of each reporter's own classes, several per cycle and often into one class."""
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk_i)
            valid = 0
            packed = 0
            hot = rng.randrange(NUM_ERR_CLASSES + 2)
            for reporter, own in enumerate(REPORTER_CLASSES):
                allowed = own if classes is None else [cls for cls in own if cls in classes]
                if allowed and rng.random() < rate:
                    valid |= 1 << reporter
                    if hot in allowed and rng.random() < 0.5:
                        cls = hot
                    else:
                        # Codes 12 to 15 name no class and are ignored
                        cls = rng.choice(allowed) if rng.random() < 0.9 else rng.randrange(NUM_ERR_CLASSES, 16)
                    if classes is not None:
                        cls = rng.choice(allowed)
                    report = Report(cls=cls, addr=rng.getrandbits(PADDR_W), source=rng.getrandbits(SOURCE_W))
                    packed |= report.pack() << (REPORT_W * reporter)
            dut.err_valid.value = valid
            dut.err_report.value = packed

    async def unit_status(self):
        """Busy and done inputs of the later units."""
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk_i)
            dut.reconf_busy_i.value = int(rng.random() < 0.3)
            dut.reconf_done_i.value = int(rng.random() < 0.05)
            dut.maint_busy_i.value = int(rng.random() < 0.3)
            dut.maint_done_i.value = int(rng.random() < 0.05)

    async def scrub_banks(self, rate):
        """Checks, findings and parked banks as eight scrubbers would report them."""
        dut = self.dut
        rng = self.rng
        parked = 0
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.scrub_resume_o.value):
                parked = 0
            elif rng.random() < rate:
                parked |= 1 << rng.randrange(8)
            dut.scrub_parked_i.value = parked
            for name in SCRUB_INPUTS[1:]:
                getattr(dut, name).value = sum(1 << bank for bank in range(8) if rng.random() < rate)

    async def ni_out_reads(self, rate):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk_i)
            dut.inc_read_i.value = int(rng.random() < rate)
            dut.inc_read_tile_i.value = rng.randrange(128)
            dut.inc_follow_read_i.value = int(rng.random() < rate)
            dut.inc_follow_tile_i.value = rng.randrange(128)
            dut.inc_core_read_i.value = int(rng.random() < rate)
            dut.inc_core_tile_i.value = rng.randrange(128)

    async def lookups(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk_i)
            region = rng.choice(self.model.art.active)
            base = region.base << REGION_MIN_LOG2
            dut.lookup_addr.value = (base ^ rng.getrandbits(rng.randint(0, 20))) & ((1 << PADDR_W) - 1)

    def random_access(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.85:
            addr = rng.choice(MAPPED)
        elif pick < 0.95:
            addr = rng.randrange(0, 0x400, 4)
        else:
            addr = rng.randrange(0x1000)
        write = rng.random() < 0.5
        data = rng.getrandbits(32)
        strb = 0xF if rng.random() < 0.6 else rng.randrange(16)
        if addr == REG["ART_INDEX"]:
            data &= rng.choice([0x3, 0x3F])
        return write, addr, data, strb

    async def traffic(self, count):
        for _ in range(count):
            write, addr, data, strb = self.random_access()
            if write:
                await self.write(addr, data, strb)
            else:
                await self.read(addr)

    async def reset(self, cycles, init_cycles=0):
        """Reset the block with the APB side idle, as the master is reset with it."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.stop_tasks()
        self.master._run_coroutine_obj.kill()
        self.master.clear()
        for signal in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(dut, signal).value = 0
        dut.err_valid.value = 0
        dut.inc_read_i.value = 0
        dut.init_done_i.value = 0
        for signal in ("reconf_busy_i", "reconf_done_i", "maint_busy_i", "maint_done_i"):
            getattr(dut, signal).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(init_cycles):
            await RisingEdge(dut.clk_i)
        dut.init_done_i.value = 1

    async def manual_transfer(self, write, addr, data=0, strb=0xF, limit=100):
        """One APB transfer driven by hand, starting in the current cycle."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = write
        dut.paddr.value = addr
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.clk_i)
        dut.penable.value = 1
        waited = 0
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.pready.value):
                result = int(dut.prdata.value), int(dut.pslverr.value)
                break
            waited += 1
            assert waited < limit, "manual transfer never completed"
        await RisingEdge(dut.clk_i)
        dut.psel.value = 0
        dut.penable.value = 0
        return result, waited


def reset_value(name):
    return {"ID": ID_VALUE, "TILE": TILE_ID, "STATUS": 0x9, "SCRUB_CONTROL": 256 << 16}.get(name, 0)


async def check_reset_values(bench):
    for name, addr in REG.items():
        await bench.read(addr, reset_value(name))
    for addr in CLASS_ADDRS:
        await bench.read(addr, 0)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def register_map(dut):
    """Reset values, every register written and read with random strobes, PSLVERR."""
    bench = Bench(dut, 21)
    await bench.start()
    await check_reset_values(bench)
    rng = bench.rng
    writable = [addr for addr in MAPPED if not expect_error(addr, True)]
    for _ in range(4):
        for addr in writable:
            await bench.write(addr, rng.getrandbits(32), 0xF if rng.random() < 0.5 else rng.randrange(16))
            await bench.read(addr)
    for addr in MAPPED:
        if expect_error(addr, True):
            await bench.write(addr, rng.getrandbits(32))
            await bench.read(addr)
    unmapped = [addr for addr in range(0x1000) if decode(addr)[0] is None]
    for addr in rng.sample(unmapped, 200):
        await bench.write(addr, rng.getrandbits(32))
        await bench.read(addr)
    # Known values through the named fields
    await bench.write("REMOTE_TIMEOUT", 0x12345678)
    await bench.write("REMOTE_TIMEOUT", 0xAABBCCDD, strb=0b0101)
    await bench.read("REMOTE_TIMEOUT", 0x12BB56DD)
    await bench.write("MEMORY_TILE", 0xFFFFFFFF)
    await bench.read("MEMORY_TILE", 0x7F)
    await bench.write("ID", 0)
    await bench.read("ID", ID_VALUE)
    bench.spawn(bench.unit_status())
    await bench.traffic(1500)
    assert bench.transfers > 2000


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def region_table(dut):
    """Shadow fields by read-modify-write, commit, active readback and lookups through the table."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = bench.rng
    bench.spawn(bench.lookups())
    for index in range(64):
        region = Region(
            valid=int(rng.random() < 0.9),
            kind=rng.randint(0, 3),
            size_log2=rng.choice([10, 12, 14, 15, rng.randint(10, 39)]),
            base=rng.getrandbits(30) if rng.random() < 0.5 else rng.getrandbits(8) << 2,
            way=rng.randint(0, 15),
            owner=rng.randint(0, 15),
            local_read=1,
            local_write=rng.randint(0, 1),
            remote_read=rng.randint(0, 1),
            remote_write=rng.randint(0, 1),
        )
        await bench.write("ART_INDEX", index)
        await bench.write("ART_BASE_LO", (region.base << REGION_MIN_LOG2) & 0xFFFFFFFF)
        await bench.write("ART_BASE_HI", region.base >> 22)
        await bench.write("ART_CONTROL", control_word(region))
        await bench.read("ART_BASE_LO", (region.base << REGION_MIN_LOG2) & 0xFFFFFFFF)
        await bench.read("ART_CONTROL", control_word(region))
        if rng.random() < 0.8:
            await bench.write("ART_COMMIT", 1)
            await bench.read("ART_ACTIVE_LO", (region.base << REGION_MIN_LOG2) & 0xFFFFFFFF)
            await bench.read("ART_ACTIVE_HI", region.base >> 22)
            await bench.read("ART_ACTIVE_CTL", control_word(region))
    # Partial strobes merge into the shadow record
    for _ in range(300):
        await bench.write("ART_INDEX", rng.randrange(64))
        name = rng.choice(["ART_BASE_LO", "ART_BASE_HI", "ART_CONTROL", "ART_COMMIT"])
        await bench.write(name, rng.getrandbits(32), rng.randrange(16))
        await bench.read(rng.choice(["ART_BASE_LO", "ART_BASE_HI", "ART_CONTROL", "ART_ACTIVE_CTL"]))
    # Commit without bit 0 or its strobe does nothing
    await bench.write("ART_COMMIT", 0xFFFFFFFE)
    await bench.write("ART_COMMIT", 0x1, strb=0b1110)
    for _ in range(50):
        await RisingEdge(dut.clk_i)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def commit_draining(dut):
    """ART_COMMIT.DRAINING after commits made while core accesses of one or both epochs are unanswered: it
    reads 1 from the commit until every access looked up before the commit is answered, a commit made while
    the earlier epoch still drains waits for it and then flips, and lookups take the model's epoch."""
    bench = Bench(dut, 28)
    await bench.start()
    rng = bench.rng
    counts = [0, 0]  # accesses looked up per epoch and not answered
    rate = [0.0]

    async def accesses():
        """Lookups counted from the cycle after their own, answers after random delays."""
        while True:
            await RisingEdge(dut.clk_i)
            await Timer(1, "ns")
            for epoch in (0, 1):
                counts[epoch] -= sum(rng.random() < 0.04 for _ in range(counts[epoch]))
            dut.lookup_unlanded.value = int(counts[0] > 0) | int(counts[1] > 0) << 1
            if rng.random() < rate[0]:
                counts[int(dut.lookup_epoch.value)] += 1

    bench.spawn(accesses())
    await bench.write("ART_INDEX", 5)
    seen = {"busy after commit": 0, "second commit while draining": 0, "drained": 0}
    for round_index in range(40):
        rate[0] = 0.6
        for _ in range(rng.randrange(5, 40)):
            await RisingEdge(dut.clk_i)
        await bench.write("ART_COMMIT", 1)
        seen["busy after commit"] += bool(await bench.read("ART_COMMIT") & DRAINING)
        if round_index % 3 == 0:
            await bench.write("ART_COMMIT", 1)
            seen["second commit while draining"] += bool(await bench.read("ART_COMMIT") & DRAINING)
        rate[0] = 0.0 if round_index % 2 else 0.3
        for _ in range(400):
            if not await bench.read("ART_COMMIT") & DRAINING:
                seen["drained"] += 1
                break
    # a read of the register compares DRAINING with the model in the monitor
    assert seen["busy after commit"] > 30 and seen["second commit while draining"] > 8 and seen["drained"] > 30, seen
    bench.stop_tasks()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def error_log(dut):
    """Simultaneous reports, first capture, W1C, count clears, first class and the interrupt."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = bench.rng
    bench.spawn(bench.reporters(0.15))
    for _ in range(600):
        pick = rng.random()
        if pick < 0.25:
            await bench.write("ERR_STATUS", rng.getrandbits(12) if rng.random() < 0.7 else 0xFFF, rng.randrange(16))
        elif pick < 0.35:
            await bench.write(ERR_CLASS_BASE + ERR_CLASS_STRIDE * rng.randrange(NUM_ERR_CLASSES), 0, rng.randrange(16))
        elif pick < 0.45:
            await bench.write(rng.choice(["ERR_IRQ_ENABLE", "IRQ_ENABLE"]), rng.getrandbits(32), rng.randrange(16))
        else:
            await bench.read(rng.choice(["ERR_STATUS", "ERR_FIRST_CLASS", "IRQ_STATUS"]) if rng.random() < 0.5 else rng.choice(CLASS_ADDRS))
    bench.stop_tasks()
    await RisingEdge(dut.clk_i)
    dut.err_valid.value = 0
    # First class: clear everything, then five reports of four classes in one cycle
    await bench.write("ERR_STATUS", 0xFFF)
    await bench.read("ERR_FIRST_CLASS", 0)
    await RisingEdge(dut.clk_i)
    classes = {1: 1, 9: 1, 17: 10, 18: 3, 19: 11}
    dut.err_valid.value = sum(1 << r for r in classes)
    dut.err_report.value = sum(
        Report(cls=c, addr=0x80_1234_5600 + r, source=r).pack() << (REPORT_W * r) for r, c in classes.items()
    )
    await RisingEdge(dut.clk_i)
    dut.err_valid.value = 0
    await bench.read("ERR_FIRST_CLASS", (1 << 31) | 1)
    await bench.read(ERR_CLASS_BASE + ERR_CLASS_STRIDE * 1 + 4, 0x1234_5601)
    await bench.read(ERR_CLASS_BASE + ERR_CLASS_STRIDE * 1 + 12, 1)
    await bench.read(ERR_CLASS_BASE + ERR_CLASS_STRIDE * 3 + 4, 0x1234_5612)
    await bench.write("ERR_IRQ_ENABLE", 1 << 11)
    await bench.write("IRQ_ENABLE", 1)
    await bench.read("IRQ_STATUS", 1)
    assert int(dut.irq_o.value) == 1
    await bench.write("ERR_STATUS", 1 << 11)
    await bench.read("IRQ_STATUS", 0)
    assert int(dut.irq_o.value) == 0
    # Saturation: all sixteen bank reporters into one class
    bench.spawn(bench.reporters(1.0, classes=[0]))
    while bench.model.err_count[0] < COUNT_MAX:
        await RisingEdge(dut.clk_i)
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    await bench.read(ERR_CLASS_BASE, COUNT_MAX)
    await bench.write(ERR_CLASS_BASE, 0)
    await bench.read(ERR_CLASS_BASE)
    bench.stop_tasks()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def scrub_registers(dut):
    """Scrub control out to the banks, passes and rows from their checks, saturating finding counts."""
    bench = Bench(dut, 27)
    await bench.start()
    scrub = [REG[name] for name in ("SCRUB_CONTROL", "SCRUB_PROGRESS", "SCRUB_CORRECTED", "SCRUB_UNCORRECTED")]
    bench.spawn(bench.scrub_banks(0.3))
    for _ in range(300):
        addr = bench.rng.choice(scrub)
        if bench.rng.random() < 0.4:
            await bench.write(addr, bench.rng.getrandbits(32), bench.rng.choice([0xF, 0x1, 0xC, 0x0]))
        else:
            await bench.read(addr)
    assert bench.model.scrub_passes > 3, "no pass ended"
    # Eight banks finding every cycle saturate both counts
    bench.stop_tasks()
    bench.spawn(bench.scrub_banks(1.0))
    for _ in range(5000):
        await RisingEdge(dut.clk_i)
    for addr in scrub:
        await bench.read(addr)
    assert bench.model.scrub_corrected == COUNT_MAX and bench.model.scrub_uncorrected == COUNT_MAX
    await bench.write("SCRUB_CORRECTED", 0)
    await bench.read("SCRUB_CORRECTED")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def incarnation_table(dut):
    """Table writes and reads with NI-out reads taking priority over INC_TABLE_DATA, and the queue
    stamp ports of NI-in and the core port reading beside both."""
    bench = Bench(dut, 24)
    await bench.start()
    rng = bench.rng
    for tile in range(128):
        await bench.write("INC_TABLE_INDEX", tile)
        await bench.write("INC_TABLE_DATA", rng.getrandbits(32))
    bench.spawn(bench.ni_out_reads(0.5))
    for _ in range(600):
        await bench.write("INC_TABLE_INDEX", rng.randrange(128) if rng.random() < 0.7 else rng.randrange(4))
        if rng.random() < 0.4:
            await bench.write("INC_TABLE_DATA", rng.getrandbits(32), rng.randrange(16))
        await bench.read("INC_TABLE_DATA")
    bench.stop_tasks()
    # NI-out and the stamp ports read the entry being written in the same cycle and see the new value
    for _ in range(40):
        tile = rng.randrange(128)
        await RisingEdge(dut.clk_i)
        dut.inc_read_i.value = 1
        dut.inc_read_tile_i.value = tile
        dut.inc_follow_read_i.value = 1
        dut.inc_follow_tile_i.value = tile
        dut.inc_core_read_i.value = 1
        dut.inc_core_tile_i.value = tile
        await bench.write("INC_TABLE_INDEX", tile)
        await bench.write("INC_TABLE_DATA", rng.getrandbits(8))
    # NI-out reading every cycle holds the APB read off
    await RisingEdge(dut.clk_i)
    dut.inc_follow_read_i.value = 0
    dut.inc_core_read_i.value = 0
    dut.inc_read_i.value = 1
    waits_before = bench.ready_low_cycles
    read = cocotb.start_soon(bench.read("INC_TABLE_DATA"))
    for _ in range(40):
        await RisingEdge(dut.clk_i)
        dut.inc_read_tile_i.value = rng.randrange(128)
    assert not read.done(), "INC_TABLE_DATA read completed while NI-out held the port"
    assert bench.ready_low_cycles - waits_before >= 38
    await RisingEdge(dut.clk_i)
    dut.inc_read_i.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    assert read.done(), "INC_TABLE_DATA read did not complete once NI-out stopped"


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Resets under traffic, the init gate, and a transfer in the first cycle after reset."""
    bench = Bench(dut, 25)
    await bench.start()
    rng = bench.rng
    for round_index in range(4):
        bench.spawn(bench.reporters(0.2))
        bench.spawn(bench.ni_out_reads(0.3))
        bench.spawn(bench.unit_status())
        bench.spawn(bench.lookups())
        traffic = bench.spawn(bench.traffic(10_000))
        for _ in range(rng.randrange(150, 400)):
            await RisingEdge(dut.clk_i)
        assert not traffic.done()
        init_cycles = 0 if round_index % 2 == 0 else 12
        await bench.reset(rng.randint(1, 4), init_cycles)
        if init_cycles == 0:
            # Setup phase in the first cycle after reset
            (_, error), waited = await bench.manual_transfer(1, REG["INCARNATION"], 0xA5)
            assert error == 0 and waited == 0
            (data, error), waited = await bench.manual_transfer(0, REG["INCARNATION"])
            assert (data, error, waited) == (0xA5, 0, 0)
        bench.master._restart()
        await check_reset_values_after_first(bench, init_cycles == 0)
    # Init gate: a transfer waits while init_done is low
    await RisingEdge(dut.clk_i)
    dut.init_done_i.value = 0
    pending = cocotb.start_soon(bench.manual_transfer(0, REG["ID"]))
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    assert not pending.done()
    dut.init_done_i.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    assert pending.done()
    assert pending.result()[0] == (ID_VALUE, 0)


async def check_reset_values_after_first(bench, wrote_incarnation):
    for name, addr in REG.items():
        if name == "INC_TABLE_DATA":
            continue
        expected = 0xA5 if (name == "INCARNATION" and wrote_incarnation) else reset_value(name)
        await bench.read(addr, expected)
    for addr in CLASS_ADDRS:
        await bench.read(addr, 0)
    await bench.write("INCARNATION", 0)
