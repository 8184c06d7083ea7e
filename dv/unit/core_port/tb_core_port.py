"""Core port tests: AXI4 bursts against Python models of the region table, crossbar and NI-out."""

import itertools
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiBurstType, AxiBus, AxiLockType, AxiMaster, AxiResp

TILE = 5
REMOTE_TILE = 9
SEED = 11
INCARNATION = 0x3C

KIND_CACHEABLE, KIND_SCRATCHPAD, KIND_NONCACHEABLE = 0, 1, 2
BOP_READ, BOP_WRITE, BOP_CTRL_READ, BOP_CTRL_WRITE = 0, 1, 3, 4
BRSP_OKAY, BRSP_ERROR, BRSP_MISS = 0, 1, 3
ERR_LOCAL_ACCESS = 2
OKAY, SLVERR = 0, 2
FIXED, INCR, WRAP = 0, 1, 2
WATCHDOG_NS = 400_000


def own(offset):
    return (1 << 39) | (TILE << 32) | offset


def remote(offset):
    return (1 << 39) | (REMOTE_TILE << 32) | offset


def table_incarnation(tile, generation=0):
    """The bench's incarnation table entry for a tile."""
    return (37 * tile + 11 + 64 * generation) & 0xFF


def inc_table(generation=0):
    return sum(table_incarnation(tile, generation) << (8 * tile) for tile in range(128))


def user(domain, privileged=False):
    return (int(privileged) << 4) | domain


# Region table: base, size log2, kind, way, owner, read, write
REGIONS = {
    0: (own(0x0000_0000), 15, KIND_SCRATCHPAD, 3, 2, 1, 1),
    1: (own(0x0001_0000), 10, KIND_SCRATCHPAD, 4, 5, 1, 0),
    2: (remote(0x0000_0000), 12, KIND_NONCACHEABLE, 0, 2, 1, 1),
    3: (0x0010_0000, 16, KIND_CACHEABLE, 0, 2, 1, 1),
    4: (0x0020_0000, 12, KIND_NONCACHEABLE, 0, 2, 1, 1),
    5: (own(0x0002_0000), 10, KIND_CACHEABLE, 0, 2, 1, 1),
}
SPM = REGIONS[0][0]
READ_ONLY = REGIONS[1][0]
DOMAIN = 2


def region_of(addr):
    for index in sorted(REGIONS):
        base, size_log2 = REGIONS[index][0], REGIONS[index][1]
        if addr >> size_log2 == base >> size_log2:
            return REGIONS[index]
    return None


def row_key(addr):
    """Storage row a byte address maps to, from the address map of the specification."""
    region = region_of(addr & ~(1 << 31))
    bank_set, bank, row = (addr >> 9) & 63, (addr >> 6) & 7, (addr >> 5) & 1
    if region[2] == KIND_CACHEABLE:
        return ("cached", (addr >> 15) & 0xFF_FFFF, bank_set, bank, row)
    return ("locked", region[3], bank_set, bank, row)


def beats(addr, length, size, burst):
    """Byte addresses and byte lanes of each beat of an AXI burst, per the AXI4 rules."""
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    total = (length + 1) * nbytes
    lower = addr & ~(total - 1)
    result = []
    current = addr
    for beat in range(length + 1):
        start = current & 31
        block = (current & ~(nbytes - 1)) & 31
        lanes = [lane for lane in range(block, block + nbytes) if lane >= start]
        result.append((current, lanes))
        if burst == WRAP:
            current = (current & ~(nbytes - 1)) + nbytes
            if current >= lower + total:
                current = lower
        else:
            current = (aligned if beat == 0 else current & ~(nbytes - 1)) + nbytes
    return result


class Env:
    """Clock, reset, region table, crossbar and NI-out models, error log monitor."""

    def __init__(self, dut, seed=SEED, delay=(0, 0), ready_prob=1.0, remote_ready_prob=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seed = seed
        self.delay = delay
        self.ready_prob = ready_prob
        self.remote_ready_prob = remote_ready_prob
        self.mem = {}
        self.remote_mem = {}
        self.queues = [deque() for _ in range(8)]
        self.remote_queue = deque()
        self.remote_lines = set()
        self.remote_hold = set()
        self.ops = []
        self.remote_ops = []
        self.errors = []
        self.cycle = 0
        self.miss_on_cached = True
        self.remote_delay = (3, 12)
        # cached loads answered by a miss unit model instead of the bank
        self.divert_cached = False
        self.miss_delay = (10, 30)
        self.miss_queue = []
        self.miss_offer = None
        self.miss_refused = 0
        self.miss_waits = []
        self.ar_cycles = []
        self.r_cycles = []
        self.init_cycle = None

    def row(self, key):
        if key not in self.mem:
            self.mem[key] = bytearray(random.Random(f"{self.seed}:{key}").randbytes(32))
        return self.mem[key]

    def remote_row(self, addr):
        key = addr & ~31
        if key not in self.remote_mem:
            self.remote_mem[key] = bytearray(random.Random(f"r{self.seed}:{key}").randbytes(32))
        return self.remote_mem[key]

    async def start(self, init_done=True):
        dut = self.dut
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.tile_id_i.value = TILE
        dut.bank_ready.value = 0
        dut.return_valid.value = 0
        dut.return_rtag.value = 0
        dut.return_resp.value = 0
        dut.return_data.value = 0
        dut.remote_ready.value = 0
        dut.remote_rsp_valid.value = 0
        dut.remote_rsp_error.value = 0
        dut.remote_rsp_tag.value = 0
        dut.remote_rsp_data.value = 0
        dut.miss_valid.value = 0
        dut.miss_tag.value = 0
        dut.miss_error.value = 0
        dut.miss_data.value = 0
        dut.table_write.value = 0
        dut.lookup_epoch.value = 0
        dut.incarnation_i.value = INCARNATION
        dut.inc_table_i.value = inc_table()
        for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
            getattr(dut, f"s_axi_{name}").value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for index in range(8):
            await self.program(index, REGIONS.get(index))
        cocotb.start_soon(self.models())
        await self.reset(init_done=init_done)

    async def program(self, index, region):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.table_write.value = 1
        dut.table_index.value = index
        if region is None:
            dut.table_valid.value = 0
        else:
            base, size_log2, kind, way, owner, read, write = region
            dut.table_valid.value = 1
            dut.table_kind.value = kind
            dut.table_size_log2.value = size_log2
            dut.table_base.value = base >> 10
            dut.table_way.value = way
            dut.table_owner.value = owner
            dut.table_read.value = read
            dut.table_write_perm.value = write
        await FallingEdge(dut.clk_i)
        dut.table_write.value = 0

    async def reset(self, cycles=4, walk=6, init_done=True):
        # Reset and init_done move at rising edges like the registers that drive them, because
        # the AXI ready signals follow them within the cycle.
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(walk):
            await RisingEdge(dut.clk_i)
        if init_done:
            dut.init_done_i.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    def execute(self, op):
        key = ("cached", op["tag"], op["set"], op["bank"], op["row"]) if op["cached"] else (
            "locked", op["way"], op["set"], op["bank"], op["row"])
        data = bytes(32)
        resp = BRSP_OKAY
        if op["cached"] and self.miss_on_cached:
            resp = BRSP_MISS
        elif op["op"] == BOP_READ:
            data = bytes(self.row(key))
        elif op["op"] == BOP_WRITE:
            row = self.row(key)
            for lane in range(32):
                if (op["strb"] >> lane) & 1:
                    row[lane] = op["data"][lane]
        elif op["op"] == BOP_CTRL_READ:
            data = (4).to_bytes(8, "little") * 4
        return resp, data

    async def models(self):
        # Every model input is sampled in the middle of a cycle and driven right after the next
        # rising edge, as a register would drive it, so a sample shows the whole cycle's values.
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            drive = self.step()
            await RisingEdge(dut.clk_i)
            for name, value in drive.items():
                getattr(dut, name).value = value

    def step(self):
        dut = self.dut
        drive = {}
        if not int(dut.rst_ni.value):
            for queue in self.queues:
                queue.clear()
            self.remote_queue.clear()
            self.remote_lines.clear()
            self.miss_queue.clear()
            self.miss_offer = None
            return {"bank_ready": 0, "return_valid": 0, "remote_ready": 0,
                    "remote_rsp_valid": 0, "miss_valid": 0}
        assert int(dut.return_ready.value) == 1, "return ready must stay high"

        if self.init_cycle is None and int(dut.init_done_i.value):
            self.init_cycle = self.cycle
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            self.ar_cycles.append(self.cycle)
        if int(dut.s_axi_rvalid.value):
            self.r_cycles.append(self.cycle)
        if int(dut.err_valid.value):
            self.errors.append((int(dut.err_cls.value), int(dut.err_addr.value),
                                int(dut.err_source.value)))

        # CROSSBAR QUEUES
        drive["bank_ready"] = int(self.rng.random() < self.ready_prob)
        if int(dut.bank_ready.value) and int(dut.bank_valid.value):
            op = {
                "bank": int(dut.bank_bank.value), "op": int(dut.bank_op.value),
                "cached": int(dut.bank_cached.value), "way": int(dut.bank_way.value),
                "tag": int(dut.bank_tag.value), "set": int(dut.bank_set.value),
                "row": int(dut.bank_row.value), "owner": int(dut.bank_owner.value),
                "strb": int(dut.bank_strb.value),
                "data": int(dut.bank_data.value).to_bytes(32, "little"),
                "rtag": int(dut.bank_rtag.value), "cycle": self.cycle,
            }
            # rows are driven from the cycle after the step that picks them
            due = self.cycle + 3 + self.rng.randint(*self.delay)
            if self.divert_cached and op["cached"] and op["op"] == BOP_READ:
                data = bytes(self.row(("cached", op["tag"], op["set"], op["bank"], op["row"])))
                self.miss_queue.append((self.cycle + self.rng.randint(*self.miss_delay), op["rtag"], data))
            else:
                self.queues[op["bank"]].append((due, op))
            self.ops.append(op)

        # RETURN ARBITER, ONE ROW A CYCLE, PER-BANK ORDER
        eligible = [bank for bank in range(8)
                    if self.queues[bank] and self.queues[bank][0][0] <= self.cycle]
        if eligible:
            _, op = self.queues[self.rng.choice(eligible)].popleft()
            resp, data = self.execute(op)
            drive["return_valid"] = 1
            drive["return_rtag"] = op["rtag"]
            drive["return_resp"] = resp
            drive["return_data"] = int.from_bytes(data, "little")
        else:
            drive["return_valid"] = 0

        # NI-OUT
        drive["remote_ready"] = int(self.rng.random() < self.remote_ready_prob)
        if int(dut.remote_ready.value) and int(dut.remote_valid.value):
            op = {
                "write": int(dut.remote_write.value), "addr": int(dut.remote_addr.value),
                "domain": int(dut.remote_domain.value), "strb": int(dut.remote_strb.value),
                "data": int(dut.remote_data.value).to_bytes(32, "little"),
                "tag": int(dut.remote_tag.value),
            }
            # one remote op per line in flight, from the specification
            line = op["addr"] >> 6
            assert line not in self.remote_lines, f"second op to line {op['addr']:#x} in flight"
            self.remote_lines.add(line)
            self.remote_queue.append((self.cycle + self.rng.randint(*self.remote_delay), op))
            self.remote_ops.append(op)
        due = [entry for entry in self.remote_queue
               if entry[0] <= self.cycle and entry[1]["addr"] >> 6 not in self.remote_hold]
        if due:
            entry = self.rng.choice(due)
            self.remote_queue.remove(entry)
            op = entry[1]
            self.remote_lines.discard(op["addr"] >> 6)
            row = self.remote_row(op["addr"])
            if op["write"]:
                for lane in range(32):
                    if (op["strb"] >> lane) & 1:
                        row[lane] = op["data"][lane]
            drive["remote_rsp_valid"] = 1
            drive["remote_rsp_error"] = 0
            drive["remote_rsp_tag"] = op["tag"]
            drive["remote_rsp_data"] = 0 if op["write"] else int.from_bytes(row, "little")
        else:
            drive["remote_rsp_valid"] = 0

        # MISS UNIT ANSWERS, one at a time, held until taken
        if self.miss_offer is not None:
            if int(dut.miss_ready.value):
                self.miss_waits.append(self.miss_refused)
                self.miss_offer = None
            else:
                self.miss_refused += 1
        if self.miss_offer is None:
            ready = [entry for entry in self.miss_queue if entry[0] <= self.cycle]
            if ready:
                self.miss_queue.remove(ready[0])
                self.miss_offer = ready[0]
                self.miss_refused = 0
        drive["miss_valid"] = int(self.miss_offer is not None)
        if self.miss_offer is not None:
            drive["miss_tag"] = self.miss_offer[1]
            drive["miss_error"] = 0
            drive["miss_data"] = int.from_bytes(self.miss_offer[2], "little")
        return drive


class Reference:
    """Expected memory contents seen through the AXI port, byte by byte."""

    def __init__(self, env):
        self.env = env
        self.rows = {}
        self.remote_rows = {}

    def _row(self, addr):
        if addr >> 39 and (addr >> 32) & 0x7F == REMOTE_TILE:
            key = addr & ~31
            if key not in self.remote_rows:
                self.remote_rows[key] = bytearray(
                    random.Random(f"r{self.env.seed}:{key}").randbytes(32))
            return self.remote_rows[key]
        key = row_key(addr)
        if key not in self.rows:
            self.rows[key] = bytearray(random.Random(f"{self.env.seed}:{key}").randbytes(32))
        return self.rows[key]

    def read(self, addr, length):
        return bytes(self._row(a)[a & 31] for a in range(addr, addr + length))

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self._row(addr + offset)[(addr + offset) & 31] = value


def make_master(dut, r_pause=None, b_pause=None):
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk_i, dut.rst_ni,
                       reset_active_level=False)
    if r_pause is not None:
        master.read_if.r_channel.set_pause_generator(r_pause)
    if b_pause is not None:
        master.write_if.b_channel.set_pause_generator(b_pause)
    return master


def random_pause(rng, probability):
    return (rng.random() < probability for _ in itertools.count())


class RawAxi:
    """Drives the AXI channels cycle by cycle for bursts the AXI master does not form."""

    def __init__(self, dut, rng, r_ready_prob=1.0, b_ready_prob=1.0):
        self.dut = dut
        self.rng = rng
        self.r_ready_prob = r_ready_prob
        self.b_ready_prob = b_ready_prob
        self.ar = deque()
        self.aw = deque()
        self.w = deque()
        self.r = []
        self.b = []
        self.ar_fired = []
        self.aw_fired = []
        self.cycle = 0
        cocotb.start_soon(self.run())

    def read(self, arid, addr, length, size, burst, user_bits=user(DOMAIN), lock=0):
        self.ar.append((arid, addr, length, size, burst, user_bits, lock))

    def write(self, awid, addr, length, size, burst, data_beats, user_bits=user(DOMAIN), lock=0):
        self.aw.append((awid, addr, length, size, burst, user_bits, lock))
        for index, (data, strb) in enumerate(data_beats):
            self.w.append((data, strb, int(index == length)))

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.sample()
            await RisingEdge(dut.clk_i)
            self.drive()

    def sample(self):
        dut = self.dut
        if int(dut.rst_ni.value):
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                self.ar_fired.append((self.cycle, self.ar.popleft()))
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.aw_fired.append((self.cycle, self.aw.popleft()))
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
                self.w.popleft()
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                self.r.append((int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value),
                               int(dut.s_axi_rlast.value),
                               int(dut.s_axi_rdata.value).to_bytes(32, "little")))
            if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
                self.b.append((int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))

    def drive(self):
        dut = self.dut
        dut.s_axi_arvalid.value = int(bool(self.ar))
        if self.ar:
            arid, addr, length, size, burst, user_bits, lock = self.ar[0]
            dut.s_axi_arid.value = arid
            dut.s_axi_araddr.value = addr
            dut.s_axi_arlen.value = length
            dut.s_axi_arsize.value = size
            dut.s_axi_arburst.value = burst
            dut.s_axi_aruser.value = user_bits
            dut.s_axi_arlock.value = lock
            dut.s_axi_arcache.value = 0
            dut.s_axi_arprot.value = 0
        dut.s_axi_awvalid.value = int(bool(self.aw))
        if self.aw:
            awid, addr, length, size, burst, user_bits, lock = self.aw[0]
            dut.s_axi_awid.value = awid
            dut.s_axi_awaddr.value = addr
            dut.s_axi_awlen.value = length
            dut.s_axi_awsize.value = size
            dut.s_axi_awburst.value = burst
            dut.s_axi_awuser.value = user_bits
            dut.s_axi_awlock.value = lock
            dut.s_axi_awcache.value = 0
            dut.s_axi_awprot.value = 0
        dut.s_axi_wvalid.value = int(bool(self.w))
        if self.w:
            data, strb, last = self.w[0]
            dut.s_axi_wdata.value = int.from_bytes(data, "little")
            dut.s_axi_wstrb.value = strb
            dut.s_axi_wlast.value = last
        dut.s_axi_rready.value = int(self.rng.random() < self.r_ready_prob)
        dut.s_axi_bready.value = int(self.rng.random() < self.b_ready_prob)

    async def wait_idle(self, reads, writes, limit=2000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if len([r for r in self.r if r[2]]) >= reads and len(self.b) >= writes:
                return
        raise AssertionError(f"bursts not answered: {len(self.r)} R beats, {len(self.b)} B")


def epoch_flags(dut):
    value = int(dut.lookup_unlanded.value)
    return value & 1, value >> 1


def beat_data(rng, lanes):
    data = bytearray(32)
    strb = 0
    for lane in lanes:
        data[lane] = rng.randrange(256)
        strb |= 1 << lane
    return bytes(data), strb


# TESTS

@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def hit_latency(dut):
    """Zero-delay crossbar answering at grant+3: AR handshake to RVALID is six cycles."""
    env = Env(dut)
    await env.start()
    ref = Reference(env)
    raw = RawAxi(dut, env.rng)
    raw.read(1, SPM + 0x140, 0, 5, INCR)
    await raw.wait_idle(1, 0)
    latency = env.r_cycles[0] - env.ar_cycles[0]
    dut._log.info("hit latency %d cycles", latency)
    assert latency == 6, f"hit latency {latency}, expected 6"
    assert raw.r[0][3] == ref.read(SPM + 0x140, 32)
    assert env.ops[0]["cycle"] == env.ar_cycles[0] + 1, "op not enqueued the cycle after AR"

    # back to back single-beat reads issue one per cycle
    start = len(env.ops)
    for index in range(8):
        raw.read(index, SPM + 0x40 * index, 0, 5, INCR)
    await raw.wait_idle(9, 0)
    cycles = [op["cycle"] for op in env.ops[start:]]
    assert cycles == list(range(cycles[0], cycles[0] + 8)), f"issue cycles {cycles}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def first_cycle_after_init(dut):
    """An AR and an AW waiting through reset are taken in the first cycle init_done is high."""
    env = Env(dut)
    await env.start(init_done=False)
    ref = Reference(env)
    raw = RawAxi(dut, env.rng)
    data, strb = beat_data(env.rng, range(32))
    raw.write(2, SPM + 0x80, 0, 5, INCR, [(data, strb)])
    raw.read(3, SPM + 0x80, 0, 5, INCR)
    await env.cycles(5)
    assert not raw.ar_fired and not raw.aw_fired, "handshake before init_done"
    await RisingEdge(dut.clk_i)
    dut.init_done_i.value = 1
    await raw.wait_idle(1, 1)
    assert env.ar_cycles[0] == env.init_cycle, "AR not taken in the first cycle after init_done"
    assert raw.aw_fired[0][0] == raw.ar_fired[0][0], "AW not taken in the first cycle after init_done"
    ref.write(SPM + 0x80, data)
    assert raw.b == [(2, OKAY)]
    assert raw.r[0][1] == OKAY and raw.r[0][3] == ref.read(SPM + 0x80, 32)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def sizes_and_strobes(dut):
    """INCR reads and writes of every size, unaligned starts and lengths, random latency."""
    env = Env(dut, delay=(0, 8), ready_prob=0.7)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 1)
    master = make_master(dut, random_pause(rng, 0.3), random_pause(rng, 0.3))
    for _ in range(60):
        size = rng.randrange(6)
        length = rng.randrange(1, 200)
        addr = SPM + rng.randrange(0, 0x6000)
        data = rng.randbytes(length)
        result = await master.write(addr, data, awid=rng.randrange(8), size=size,
                                    user=user(DOMAIN))
        assert result.resp == AxiResp.OKAY
        ref.write(addr, data)
        raddr = addr + rng.randrange(length)
        rlength = rng.randrange(1, 200)
        rsize = rng.randrange(6)
        result = await master.read(raddr, rlength, arid=rng.randrange(8), size=rsize,
                                   user=user(DOMAIN))
        assert result.resp == AxiResp.OKAY
        assert result.data == ref.read(raddr, rlength), f"read {raddr:#x} size {rsize}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def wrap_bursts(dut):
    """WRAP bursts of 2, 4, 8 and 16 beats of every size, read back through INCR."""
    env = Env(dut, delay=(0, 5))
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 2)
    raw = RawAxi(dut, rng, r_ready_prob=0.6, b_ready_prob=0.6)
    reads = 0
    writes = 0
    expected = []
    for length in (1, 3, 7, 15):
        for size in range(6):
            total = (length + 1) << size
            base = SPM + 0x2000 + rng.randrange(0, 0x1000 // total) * total
            addr = base + rng.randrange(length + 1) * (1 << size)
            plan = beats(addr, length, size, WRAP)
            data_beats = [beat_data(rng, lanes) for _, lanes in plan]
            raw.write(length & 7, addr, length, size, WRAP, data_beats)
            writes += 1
            for (beat_addr, lanes), (data, _) in zip(plan, data_beats):
                for lane in lanes:
                    ref.write((beat_addr & ~31) + lane, data[lane:lane + 1])
            expected.append((length & 7, addr, length, size, plan))
    await raw.wait_idle(0, writes, limit=5000)
    for arid, addr, length, size, _ in expected:
        raw.read(arid, addr, length, size, WRAP)
        reads += 1
    expected = [(arid, plan) for arid, _, _, _, plan in expected]
    await raw.wait_idle(reads, writes, limit=5000)
    assert all(resp == OKAY for _, resp in raw.b)
    # R beats per ID come in burst order
    for arid in range(8):
        got = [beat for beat in raw.r if beat[0] == arid]
        want = [plan for plan_id, plan in expected if plan_id == arid]
        flat = [beat for plan in want for beat in plan]
        assert len(got) == len(flat)
        for (_, resp, _, data), (beat_addr, lanes) in zip(got, flat):
            assert resp == OKAY
            row = ref.read(beat_addr & ~31, 32)
            for lane in lanes:
                assert data[lane] == row[lane], f"WRAP beat {beat_addr:#x} lane {lane}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def longest_bursts_and_empty_strobes(dut):
    """INCR bursts of 256 beats, with every fifth write beat strobing no byte, read back whole."""
    env = Env(dut, delay=(0, 4))
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 9)
    raw = RawAxi(dut, rng, r_ready_prob=0.7, b_ready_prob=0.7)
    length, size = 255, 3
    addr = SPM + 0x2800
    plan = beats(addr, length, size, INCR)
    data_beats = []
    for index, (_, lanes) in enumerate(plan):
        data, strb = beat_data(rng, lanes)
        data_beats.append((data, 0) if index % 5 == 1 else (data, strb))
    raw.write(4, addr, length, size, INCR, data_beats)
    for (beat_addr, lanes), (data, strb) in zip(plan, data_beats):
        if strb:
            for lane in lanes:
                ref.write((beat_addr & ~31) + lane, data[lane:lane + 1])
    await raw.wait_idle(0, 1, limit=5000)
    assert raw.b == [(4, OKAY)]
    raw.read(6, addr, length, size, INCR)
    await raw.wait_idle(1, 1, limit=5000)
    assert len(raw.r) == length + 1
    for index, ((_, resp, last, data), (beat_addr, lanes)) in enumerate(zip(raw.r, plan)):
        assert resp == OKAY and last == int(index == length)
        row = ref.read(beat_addr & ~31, 32)
        for lane in lanes:
            assert data[lane] == row[lane], f"beat {index} lane {lane}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def burst_errors(dut):
    """FIXED, reserved and 4 KiB crossing bursts answer SLVERR every beat with no bank op."""
    env = Env(dut)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 3)
    raw = RawAxi(dut, rng, r_ready_prob=0.5)
    before = ref.read(SPM + 0xFC0, 0x80)
    raw.read(1, SPM + 0x100, 3, 5, FIXED)
    raw.write(2, SPM + 0x100, 3, 5, FIXED, [beat_data(rng, range(32)) for _ in range(4)])
    raw.read(3, SPM + 0xFC0, 3, 5, INCR)
    raw.write(4, SPM + 0xFC0, 3, 5, INCR, [beat_data(rng, range(32)) for _ in range(4)])
    raw.read(5, SPM + 0x100, 2, 5, WRAP)
    raw.read(6, SPM + 0x100, 0, 5, 3)
    raw.read(7, SPM + 0x100, 0, 6, INCR)
    await raw.wait_idle(5, 2)
    assert not env.ops, "bank op issued for an illegal burst"
    assert [beat[1] for beat in raw.r] == [SLVERR] * len(raw.r)
    assert len(raw.r) == 4 + 4 + 3 + 1 + 1
    assert sorted(raw.b) == [(2, SLVERR), (4, SLVERR)]
    raw.read(0, SPM + 0xFC0, 1, 5, INCR)
    raw.read(0, SPM + 0x1000, 1, 5, INCR)
    await raw.wait_idle(7, 2)
    assert b"".join(beat[3] for beat in raw.r[-4:]) == before


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def protection(dut):
    """Region, kind and permission faults: SLVERR, no bank op, one error report per beat."""
    env = Env(dut)
    await env.start()
    rng = random.Random(SEED + 4)
    master = make_master(dut)
    cases = [
        (own(0x0100_0000), user(DOMAIN), "no region"),
        (SPM + 0x40, user(7), "wrong domain"),
        (own(0x0002_0000), user(DOMAIN), "cacheable kind in own window"),
        (remote(0x2000), user(DOMAIN), "remote address without region"),
        (0x0030_0000, user(DOMAIN), "DRAM without region"),
    ]
    for addr, user_bits, name in cases:
        for write in (False, True):
            env.errors.clear()
            if write:
                result = await master.write(addr, rng.randbytes(64), size=5, user=user_bits)
            else:
                result = await master.read(addr, 64, size=5, user=user_bits)
            assert result.resp == AxiResp.SLVERR, name
            await env.cycles(2)
            assert len(env.errors) == 2, f"{name}: {len(env.errors)} reports"
            for cls, err_addr, source in env.errors:
                assert cls == ERR_LOCAL_ACCESS
                assert err_addr in (addr, addr + 32)
                assert source == (0 << 11) | (TILE << 4) | (user_bits & 15)
    env.errors.clear()
    result = await master.write(READ_ONLY, rng.randbytes(32), size=5, user=user(5))
    assert result.resp == AxiResp.SLVERR, "store to a read-only region"
    assert not env.ops, "faulting access reached a bank"

    # privileged access passes the domain check; an exclusive read runs as a normal one, an
    # exclusive write answers OKAY without a bank op
    result = await master.read(SPM + 0x40, 32, size=5, user=user(7, privileged=True))
    assert result.resp == AxiResp.OKAY
    result = await master.read(READ_ONLY, 32, size=5, user=user(5), lock=AxiLockType.EXCLUSIVE)
    assert result.resp == AxiResp.OKAY, "exclusive access must answer OKAY"
    result = await master.write(SPM + 0x80, bytes(32), size=5, user=user(DOMAIN),
                                lock=AxiLockType.EXCLUSIVE)
    assert result.resp == AxiResp.OKAY, "exclusive access must answer OKAY"
    assert len(env.ops) == 2
    assert env.ops[0]["owner"] == 2 and env.ops[0]["way"] == 3 and not env.ops[0]["cached"]
    assert env.ops[1]["way"] == 4 and env.ops[1]["owner"] == 5


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def queue_stamp(dut):
    """An 8-byte store to word 1 of row 0 may be a dequeue, so it carries in word 3 the incarnation of the
    tile its data names: the own INCARNATION for the own tile, else the table's entry, as the table stands
    when the store issues. Word 3 carries no strobe, and other stores carry nothing there."""
    env = Env(dut)
    await env.start()
    master = make_master(dut)
    line = SPM + 0x400

    async def store(offset, response):
        result = await master.write(line + offset, response.to_bytes(8, "little"), size=3, user=user(DOMAIN))
        assert result.resp == AxiResp.OKAY
        return env.ops[-1]

    def stamp_of(op):
        side = int.from_bytes(op["data"][24:32], "little")
        return side & 0xFF, (side >> 10) & 0x7F, (side >> 9) & 1

    for tile in (TILE, REMOTE_TILE, 0, 127):
        op = await store(8, (1 << 39) | (tile << 32) | 0x1230)
        expected = INCARNATION if tile == TILE else table_incarnation(tile)
        assert op["strb"] == 0xFF00 and op["row"] == 0
        assert stamp_of(op) == (expected, TILE, 1), f"stamp for tile {tile}: {stamp_of(op)}"

    # Held at the crossbar while the table changes, the store takes the entry as it is when it issues
    env.ready_prob = 0.0
    response = remote(0x88)
    task = cocotb.start_soon(store(8, response))
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    dut.inc_table_i.value = inc_table(1)
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    env.ready_prob = 1.0
    op = await task
    assert stamp_of(op)[0] == table_incarnation(REMOTE_TILE, 1), f"stamp {stamp_of(op)[0]:#x} read before issue"

    # A store of row 1, or of another word, is no dequeue
    op = await store(32 + 8, response)
    assert op["data"][24:32] == bytes(8)
    op = await store(16, response)
    assert op["data"][24:32] == bytes(8)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def control_alias(dut):
    """Control alias ops: shape check, queue body check, op codes and fields."""
    env = Env(dut)
    await env.start()
    rng = random.Random(SEED + 5)
    raw = RawAxi(dut, rng)
    alias = SPM | (1 << 31)

    def word(state, size_code, offset):
        data = bytearray(32)
        lane = offset & 24
        data[lane] = state | (size_code << 3)
        return bytes(data), 0xFF << lane

    raw.read(0, alias + 0x48, 0, 3, INCR)                          # good read
    raw.write(0, alias + 0x48, 0, 3, INCR, [word(5, 0, 0x48)])     # command
    raw.read(0, alias + 0x4C, 0, 2, INCR)                          # too narrow
    raw.read(0, alias + 0x44, 0, 3, INCR)                          # misaligned
    raw.write(0, alias + 0x40, 0, 3, INCR, [word(7, 3, 0x40)])     # queue of 64 entries fits
    raw.write(0, alias + 0x7E00, 0, 3, INCR, [word(7, 3, 0x7E00)])  # queue past region end
    raw.write(0, alias + 0x7F80, 0, 3, INCR, [word(7, 0, 0x7F80)])  # 8 entries fit exactly
    raw.read(0, READ_ONLY | (1 << 31), 0, 3, INCR, user_bits=user(5))
    raw.write(0, READ_ONLY | (1 << 31), 0, 3, INCR, [word(4, 0, 0)], user_bits=user(5))
    await raw.wait_idle(4, 5)
    assert [beat[1] for beat in raw.r] == [OKAY, SLVERR, SLVERR, OKAY]
    assert raw.b == [(0, OKAY), (0, OKAY), (0, SLVERR), (0, OKAY), (0, SLVERR)]
    ops = sorted((op["op"], op["set"], op["bank"], op["row"], op["way"]) for op in env.ops)
    assert ops == sorted([
        (BOP_CTRL_READ, 0, 1, 0, 3), (BOP_CTRL_WRITE, 0, 1, 0, 3),
        (BOP_CTRL_WRITE, 0, 1, 0, 3), (BOP_CTRL_WRITE, 63, 6, 0, 3),
        (BOP_CTRL_READ, 0, 0, 0, 4),
    ]), ops
    assert len(env.errors) == 4


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def alias_queue_size_code(dut):
    """A control alias store of QUEUE with size code 7 (word 0x3f) answers SLVERR, reaches no bank and is
    logged as a local access at the beat's address; size code 6 with a body that fits reaches its bank."""
    env = Env(dut)
    await env.start()
    rng = random.Random(SEED + 14)
    raw = RawAxi(dut, rng)
    alias = SPM | (1 << 31)
    source = (0 << 11) | (TILE << 4) | DOMAIN

    def word(value, addr):
        data = bytearray(32)
        lane = addr & 24
        data[lane] = value
        return bytes(data), 0xFF << lane

    writes = 0
    for addr in (alias + 0x40, alias + 0x1938, alias + 0x7FC0):
        env.errors.clear()
        raw.write(1, addr, 0, 3, INCR, [word(0x3F, addr)])
        writes += 1
        await raw.wait_idle(0, writes)
        await env.cycles(2)
        assert raw.b[-1] == (1, SLVERR), f"size code 7 at {addr:#x} answered {raw.b[-1]}"
        assert env.errors == [(ERR_LOCAL_ACCESS, addr, source)], env.errors
    assert not env.ops, "a store of size code 7 reached its bank"

    # 512 entries of 8 bytes after the descriptor fit in the 32 KiB region
    raw.write(1, alias + 0x40, 0, 3, INCR, [word(0x37, alias + 0x40)])
    await raw.wait_idle(0, writes + 1)
    assert raw.b[-1] == (1, OKAY)
    assert [(op["op"], op["set"], op["bank"], op["way"]) for op in env.ops] == [(BOP_CTRL_WRITE, 0, 1, 3)]


async def refused_bursts_to_uncached_dram(dut):
    """FIXED, 4 KiB crossing and illegal WRAP bursts to a non-cacheable DRAM region answer SLVERR on every
    beat, reach no bank and no NI-out, and are logged as a local access at the burst's address."""
    env = Env(dut)
    await env.start()
    region = (0x0100_0000, 24, KIND_NONCACHEABLE, 0, DOMAIN, 1, 1)
    await env.program(6, region)
    rng = random.Random(SEED + 15)
    raw = RawAxi(dut, rng)
    addr = region[0] + 0x1000 - 0x20
    source = (0 << 11) | (TILE << 4) | DOMAIN
    reads = writes = 0
    for burst in (INCR, FIXED, WRAP):
        for write in (False, True):
            env.errors.clear()
            if write:
                data_beats = [beat_data(rng, lanes) for _, lanes in beats(addr, 2, 4, INCR)]
                raw.write(2, addr, 2, 4, burst, data_beats)
                writes += 1
            else:
                raw.read(2, addr, 2, 4, burst)
                reads += 1
            await raw.wait_idle(reads, writes)
            await env.cycles(4)
            name = f"{'write' if write else 'read'} burst type {burst}"
            if write:
                assert raw.b[-1] == (2, SLVERR), f"{name}: {raw.b[-1]}"
            else:
                assert [beat[1] for beat in raw.r[-3:]] == [SLVERR] * 3, f"{name}: {raw.r[-3:]}"
            assert env.errors, f"{name}: not logged"
            assert env.errors[0] == (ERR_LOCAL_ACCESS, addr, source), f"{name}: {env.errors[0]}"
            assert all(error[0] == ERR_LOCAL_ACCESS for error in env.errors), f"{name}: {env.errors}"
    assert len(raw.r) == 9
    assert not env.ops and not env.remote_ops, "a refused burst left the core port"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def refused_bursts_uncached_dram(dut):
    await refused_bursts_to_uncached_dram(dut)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def remote_and_dram(dut):
    """Remote window ops go to NI-out; cached DRAM ops are issued; non-cacheable DRAM faults."""
    env = Env(dut, delay=(0, 4), remote_ready_prob=0.5)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 6)
    master = make_master(dut)
    addr = remote(0x100)
    data = rng.randbytes(96)
    result = await master.write(addr + 8, data, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.OKAY
    ref.write(addr + 8, data)
    result = await master.read(addr, 128, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.OKAY and result.data == ref.read(addr, 128)
    assert all(op["domain"] == DOMAIN for op in env.remote_ops)
    assert not env.ops

    # cacheable DRAM: cached op with the tag, BrspMiss answers SLVERR until the miss unit lands
    result = await master.read(0x0010_8040, 32, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.SLVERR
    op = env.ops[-1]
    assert op["cached"] == 1 and op["tag"] == 0x0010_8040 >> 15 and op["bank"] == 1
    env.miss_on_cached = False
    result = await master.read(0x0010_8040, 32, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.OKAY and result.data == ref.read(0x0010_8040, 32)

    # non-cacheable DRAM: SLVERR, no op, not logged
    env.errors.clear()
    count = len(env.ops)
    result = await master.read(0x0020_0000, 32, size=5, user=user(DOMAIN))
    assert result.resp == AxiResp.SLVERR
    await env.cycles(2)
    assert len(env.ops) == count and not env.errors


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def remote_waits_without_ni(dut):
    """With NI-out's ready tied low a remote op waits; local ops behind it wait too."""
    env = Env(dut, remote_ready_prob=0.0)
    await env.start()
    rng = random.Random(SEED + 7)
    raw = RawAxi(dut, rng)
    raw.read(0, remote(0x40), 0, 5, INCR)
    raw.read(1, SPM, 0, 5, INCR)
    await env.cycles(50)
    assert not raw.r and not env.remote_ops and not env.ops
    env.remote_ready_prob = 1.0
    await raw.wait_idle(2, 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def remote_line_guard(dut):
    """A remote op waits while its line is in flight, also after a local op issued meanwhile."""
    env = Env(dut, delay=(0, 2))
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 11)
    raw = RawAxi(dut, rng)
    lines = [remote(0x200 + index * 0x40) for index in range(4)]
    env.remote_hold = {addr >> 6 for addr in lines}

    async def until(condition, what, limit=200):
        for _ in range(limit):
            if condition():
                return
            await env.cycles(1)
        raise AssertionError(f"watchdog: {what}")

    # Remote reads to four lines held in flight, then a local read behind them
    for index, addr in enumerate(lines):
        raw.read(index, addr, 0, 5, INCR)
    raw.read(4, SPM + 0x100, 0, 5, INCR)
    await until(lambda: len(env.remote_ops) == 4 and len(env.ops) == 1, "ops not issued")
    await until(lambda: any(beat[0] == 4 for beat in raw.r), "local read not answered")

    # One line answers; a second read of a line still in flight must wait for its answer
    env.remote_hold.discard(lines[1] >> 6)
    await until(lambda: any(beat[0] == 1 for beat in raw.r), "released read not answered")
    raw.read(5, lines[0] + 0x20, 0, 5, INCR)
    await env.cycles(40)
    assert len(env.remote_ops) == 4, "remote op issued while its line is in flight"
    env.remote_hold.clear()
    await raw.wait_idle(6, 0)
    assert len(env.remote_ops) == 5
    assert [beat[1] for beat in raw.r] == [OKAY] * 6
    for arid, addr in [(0, lines[0]), (1, lines[1]), (2, lines[2]), (3, lines[3]),
                       (4, SPM + 0x100), (5, lines[0] + 0x20)]:
        data = [beat[3] for beat in raw.r if beat[0] == arid]
        assert data == [ref.read(addr, 32)], f"ID {arid} read {addr:#x}"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def id_order_random(dut):
    """Many reads and writes in flight on all IDs with random latency and R/B back-pressure."""
    env = Env(dut, seed=SEED + 8, delay=(0, 20), ready_prob=0.8)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 8)
    master = make_master(dut, random_pause(rng, 0.4), random_pause(rng, 0.4))

    async def worker(axi_id):
        base = SPM + axi_id * 0x800
        local = random.Random(axi_id)
        for _ in range(6):
            events = []
            for _ in range(local.randrange(1, 6)):
                addr = base + local.randrange(0, 0x700)
                events.append((addr, 64, master.init_read(addr, 64, arid=axi_id, size=5,
                                                         user=user(DOMAIN))))
            for addr, length, event in events:
                await event.wait()
                result = event.data
                assert result.resp == AxiResp.OKAY
                assert result.data == ref.read(addr, length), f"ID {axi_id} read {addr:#x}"
            addr = base + local.randrange(0, 0x700)
            data = local.randbytes(local.randrange(1, 100))
            result = await master.write(addr, data, awid=axi_id, size=local.randrange(6),
                                        user=user(DOMAIN))
            assert result.resp == AxiResp.OKAY
            ref.write(addr, data)

    workers = [cocotb.start_soon(worker(axi_id)) for axi_id in range(8)]
    for task in workers:
        await task


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def exclusive_write_no_effect(dut):
    """Exclusive writes answer OKAY and change nothing; exclusive reads return data; faults still fault."""
    env = Env(dut, delay=(0, 6), ready_prob=0.7, remote_ready_prob=0.6)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 12)
    raw = RawAxi(dut, rng, r_ready_prob=0.6, b_ready_prob=0.5)
    base = SPM + 0x1400
    plain = [beat_data(rng, range(32)) for _ in range(4)]
    raw.write(3, base, 3, 5, INCR, plain)
    await raw.wait_idle(0, 1)
    for index, (data, _) in enumerate(plain):
        ref.write(base + 32 * index, data)
    ops_before = len(env.ops)
    env.errors.clear()

    # Exclusive bursts over the written rows, narrow and wide, local, remote and cached DRAM
    raw.write(3, base, 3, 5, INCR, [beat_data(rng, range(32)) for _ in range(4)], lock=1)
    narrow = beats(base + 0x22, 5, 2, INCR)
    raw.write(4, base + 0x22, 5, 2, INCR, [beat_data(rng, lanes) for _, lanes in narrow], lock=1)
    raw.write(5, base + 0x40, 3, 4, WRAP, [beat_data(rng, range(32)) for _ in range(4)], lock=1)
    raw.write(6, remote(0x300), 1, 5, INCR, [beat_data(rng, range(32)) for _ in range(2)], lock=1)
    raw.write(7, 0x0010_4000, 0, 5, INCR, [beat_data(rng, range(32))], lock=1)
    await raw.wait_idle(0, 6, limit=3000)
    assert sorted(raw.b[1:]) == [(3, OKAY), (4, OKAY), (5, OKAY), (6, OKAY), (7, OKAY)], raw.b
    assert len(env.ops) == ops_before, "exclusive write beat reached a bank"
    assert not env.remote_ops, "exclusive write beat reached NI-out"
    await env.cycles(2)
    assert not env.errors, "exclusive write logged"

    # Faults take precedence: no region or no write permission answers SLVERR and is logged
    raw.write(2, own(0x0100_0000), 1, 5, INCR, [beat_data(rng, range(32)) for _ in range(2)], lock=1)
    raw.write(2, READ_ONLY, 0, 5, INCR, [beat_data(rng, range(32))], user_bits=user(5), lock=1)
    await raw.wait_idle(0, 8)
    assert raw.b[6:] == [(2, SLVERR), (2, SLVERR)], raw.b
    await env.cycles(2)
    assert [error[0] for error in env.errors] == [ERR_LOCAL_ACCESS] * 3
    assert len(env.ops) == ops_before and not env.remote_ops

    # Exclusive and plain reads return the old rows; a plain write on the same ID still lands
    raw.read(3, base, 3, 5, INCR, lock=1)
    raw.read(1, base, 3, 5, INCR)
    await raw.wait_idle(2, 8)
    for arid in (3, 1):
        got = [beat for beat in raw.r if beat[0] == arid]
        assert [beat[1] for beat in got] == [OKAY] * 4
        assert b"".join(beat[3] for beat in got) == ref.read(base, 128), f"ID {arid} read"
    raw.write(3, base + 0x20, 0, 5, INCR, [beat_data(rng, range(32))], lock=1)
    data, strb = beat_data(rng, range(32))
    raw.write(3, base + 0x20, 0, 5, INCR, [(data, strb)])
    await raw.wait_idle(2, 10)
    ref.write(base + 0x20, data)
    assert raw.b[8:] == [(3, OKAY), (3, OKAY)]
    raw.read(0, base + 0x20, 0, 5, INCR)
    await raw.wait_idle(3, 10)
    assert raw.r[-1][0] == 0 and raw.r[-1][3] == ref.read(base + 0x20, 32)
    writes = [op for op in env.ops[ops_before:] if op["op"] == BOP_WRITE]
    assert len(writes) == 1 and writes[0]["data"] == data


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def read_after_write_order(dut):
    """Same-line reads and writes from the two channels follow their address handshake order."""
    env = Env(dut, delay=(0, 10))
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 9)
    raw = RawAxi(dut, rng, r_ready_prob=0.7)
    lines = [SPM + 0x3000 + index * 0x40 for index in range(12)]
    written = {}
    for index, addr in enumerate(lines):
        data, strb = beat_data(rng, range(32))
        written[addr] = data
        raw.write(index & 7, addr, 0, 5, INCR, [(data, strb)])
        raw.read(7 - (index & 7), addr, 0, 5, INCR)
        if index % 3 == 0:
            raw.read(7 - (index & 7), addr, 0, 5, INCR)
    await raw.wait_idle(16, 12)
    old = {addr: ref.read(addr, 32) for addr in lines}
    aw_cycle = {entry[1]: cycle for cycle, entry in raw.aw_fired}
    expected = {arid: deque() for arid in range(8)}
    for cycle, entry in raw.ar_fired:
        addr = entry[1]
        # a write taken in the same cycle goes first
        expected[entry[0]].append(written[addr] if aw_cycle[addr] <= cycle else old[addr])
    for arid, _, _, data in raw.r:
        assert data == expected[arid].popleft(), f"ID {arid} read order"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_in_traffic(dut):
    """Reset with bursts in flight, then traffic runs clean from the first cycle after init."""
    env = Env(dut, delay=(0, 10), ready_prob=0.8)
    await env.start()
    rng = random.Random(SEED + 10)
    master = make_master(dut, random_pause(rng, 0.3), random_pause(rng, 0.3))
    for index in range(16):
        cocotb.start_soon(master.read(SPM + index * 0x100, 256, arid=index & 7, size=5,
                                      user=user(DOMAIN)))
        cocotb.start_soon(master.write(SPM + 0x4000 + index * 0x100, rng.randbytes(128),
                                       awid=index & 7, size=5, user=user(DOMAIN)))
    await env.cycles(25)
    await env.reset()
    env.mem.clear()
    ref = Reference(env)
    await env.cycles(1)
    for index in range(8):
        addr = SPM + 0x6000 + index * 0x60
        data = rng.randbytes(80)
        result = await with_timeout(master.write(addr, data, awid=index, size=5,
                                                 user=user(DOMAIN)), 20, "us")
        assert result.resp == AxiResp.OKAY
        ref.write(addr, data)
        result = await with_timeout(master.read(addr, 80, arid=7 - index, size=5,
                                                user=user(DOMAIN)), 20, "us")
        assert result.resp == AxiResp.OKAY and result.data == ref.read(addr, 80)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def table_change_while_waiting(dut):
    """A beat offered to its bank keeps its entry and its request through table commits."""
    env = Env(dut, ready_prob=0.0)
    await env.start()
    rng = random.Random(SEED + 12)
    raw = RawAxi(dut, rng)

    # The region is removed while its read waits: the read completes under the entry it matched,
    # and the next read faults
    raw.read(0, READ_ONLY + 0x40, 0, 5, INCR, user_bits=user(5))
    await env.cycles(6)
    assert raw.ar_fired and not env.ops and int(dut.bank_valid.value)
    await env.program(1, None)
    await env.cycles(2)
    assert int(dut.bank_valid.value), "waiting bank request dropped by a table commit"
    env.ready_prob = 1.0
    await raw.wait_idle(1, 0)
    assert raw.r[-1][1] == OKAY
    assert len(env.ops) == 1 and env.ops[0]["way"] == 4
    env.errors.clear()
    raw.read(1, READ_ONLY + 0x40, 0, 5, INCR, user_bits=user(5))
    await raw.wait_idle(2, 0)
    assert raw.r[-1][1] == SLVERR and len(env.ops) == 1
    await env.cycles(2)
    assert len(env.errors) == 1 and env.errors[0][1] == READ_ONLY + 0x40

    # The region moves to another way while a read waits: that read keeps the old way, the next
    # one takes the new way
    await env.program(1, REGIONS[1])
    env.ready_prob = 0.0
    await env.cycles(2)
    raw.read(2, READ_ONLY + 0x80, 0, 5, INCR, user_bits=user(5))
    await env.cycles(6)
    await env.program(1, (READ_ONLY, 10, KIND_SCRATCHPAD, 6, 5, 1, 0))
    await env.cycles(2)
    assert int(dut.bank_valid.value), "waiting bank request dropped by a table commit"
    env.ready_prob = 1.0
    await raw.wait_idle(3, 0)
    raw.read(3, READ_ONLY + 0x80, 0, 5, INCR, user_bits=user(5))
    await raw.wait_idle(4, 0)
    assert [beat[1] for beat in raw.r[-2:]] == [OKAY, OKAY]
    assert [op["way"] for op in env.ops[-2:]] == [4, 6]
    await env.program(1, REGIONS[1])

    # Commits during a burst change nothing for a region they leave alone
    start = len(env.ops)
    raw.read(4, SPM, 7, 5, INCR)
    for _ in range(4):
        await env.program(6, (own(0x0300_0000), 10, KIND_SCRATCHPAD, 5, 2, 1, 1))
    await raw.wait_idle(5, 0)
    assert all(beat[1] == OKAY for beat in raw.r[-8:])
    assert len(env.ops) == start + 8


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def miss_answers_bounded(dut):
    """Remote loads keep NI-out's returns on the shared path in every cycle while cached loads wait for the
    miss unit: each miss answer is refused in at most four cycles in a row, and every load returns its data."""
    env = Env(dut)
    env.miss_on_cached = False
    env.divert_cached = True
    env.remote_delay = (1, 1)
    await env.start()
    ref = Reference(env)
    rng = random.Random(SEED + 13)
    raw = RawAxi(dut, rng)
    expected = {ident: [] for ident in range(8)}
    cached = 0
    for index in range(240):
        if index % 16 == 15:
            # cached rows of several banks, on their own ID
            addr = 0x0010_0000 + 0x1040 * cached + 0x20 * (cached % 2)
            cached += 1
            ident = 7
        else:
            addr = remote(0x40 * (index % 16) + 0x20 * ((index // 16) % 2))
            ident = index % 7
        raw.read(ident, addr, 0, 5, INCR)
        expected[ident].append(addr)
    await raw.wait_idle(240, 0, limit=20000)
    assert len(env.miss_waits) == cached, f"{len(env.miss_waits)} miss answers taken, {cached} offered"
    assert max(env.miss_waits) <= 4, f"miss answers refused up to {max(env.miss_waits)} cycles in a row"
    assert max(env.miss_waits) > 0, "no miss answer met an NI-out return"
    for ident, addrs in expected.items():
        beats = [r for r in raw.r if r[0] == ident]
        assert len(beats) == len(addrs), f"ID {ident}: {len(beats)} R beats for {len(addrs)} loads"
        for addr, (_, resp, last, data) in zip(addrs, beats):
            assert resp == 0 and last == 1, f"ID {ident} load {addr:#x}: RRESP {resp}, RLAST {last}"
            assert data == ref.read(addr, 32), f"ID {ident} load {addr:#x}: wrong data"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def unlanded_stores_by_epoch(dut):
    """A scratchpad store looked up before an epoch change stays unlanded in its epoch while it waits for its
    write data and its bank answer; a store looked up after the change counts in the new epoch."""
    env = Env(dut)
    await env.start()
    rng = random.Random(SEED + 31)
    raw = RawAxi(dut, rng)

    # Address only: the beat is looked up in epoch 0 and waits for its data
    raw.aw.append((1, SPM + 0x40, 0, 5, INCR, user(DOMAIN), 0))
    await env.cycles(8)
    assert raw.aw_fired and not env.ops, "store issued without its data"
    dut.lookup_epoch.value = 1
    for _ in range(40):
        await env.cycles(1)
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the store waits for its data"

    # Its data arrives while the banks are held: still epoch 0 until the bank answers
    env.ready_prob = 0.0
    data, strb = beat_data(rng, range(32))
    raw.w.append((data, strb, 1))
    await env.cycles(20)
    assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the store waits for its bank"

    # A second store waits behind it for the lookup stage, and is looked up in epoch 1 once the first
    # issues
    raw.write(2, SPM + 0x80, 0, 5, INCR, [beat_data(rng, range(32))])
    await env.cycles(20)
    assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} with the second store not yet looked up"
    env.ready_prob = 1.0
    seen_new = False
    for _ in range(200):
        await env.cycles(1)
        seen_new |= epoch_flags(dut)[1] == 1
        if len(raw.b) >= 2:
            break
    assert seen_new, "the store looked up after the change never showed in epoch 1"
    await env.cycles(4)
    assert epoch_flags(dut) == (0, 0), f"flags {epoch_flags(dut)} after both stores answered"
    assert all(resp == OKAY for _, resp in raw.b)
    assert len(env.ops) == 2

    # A store to a cacheable region is left to the miss unit and the walk's allocation block
    dut.lookup_epoch.value = 0
    raw.write(3, 0x0010_0040, 0, 5, INCR, [beat_data(rng, range(32))])
    await raw.wait_idle(0, 3)
    await env.cycles(4)
    assert epoch_flags(dut) == (0, 0)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def unlanded_loads_by_epoch(dut):
    """A scratchpad load looked up before an epoch change stays unlanded in its epoch while it waits for a bank
    queue and then for its bank answer; a load looked up after the change counts in the new epoch."""
    env = Env(dut, delay=(40, 40))
    await env.start()
    rng = random.Random(SEED + 32)
    raw = RawAxi(dut, rng)

    # Banks held: the load is looked up in epoch 0 and waits in the lookup stage
    env.ready_prob = 0.0
    raw.read(1, SPM + 0x40, 0, 5, INCR)
    await env.cycles(8)
    assert raw.ar_fired and not env.ops, "load issued while the banks were held"
    dut.lookup_epoch.value = 1
    for _ in range(30):
        await env.cycles(1)
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the load waits for its bank queue"

    # Taken by its bank queue, answered only after the fixed delay
    env.ready_prob = 1.0
    for _ in range(30):
        await env.cycles(1)
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the load waits for its bank answer"
    assert len(env.ops) == 1 and not raw.r, "load answered before its delay"

    # A second load is looked up in epoch 1 and the first lands in the meantime
    raw.read(2, SPM + 0x80, 0, 5, INCR)
    seen_new = False
    for _ in range(200):
        await env.cycles(1)
        seen_new |= epoch_flags(dut)[1] == 1
        if len(raw.r) >= 2:
            break
    assert seen_new, "the load looked up after the change never showed in epoch 1"
    await env.cycles(4)
    assert epoch_flags(dut) == (0, 0), f"flags {epoch_flags(dut)} after both loads answered"
    assert [resp for _, resp, _, _ in raw.r] == [OKAY, OKAY]
    ref = Reference(env)
    assert raw.r[0][3] == ref.read(SPM + 0x40, 32) and raw.r[1][3] == ref.read(SPM + 0x80, 32)

    # A load from a cacheable region is left to the walk's allocation block
    dut.lookup_epoch.value = 0
    raw.read(3, 0x0010_0040, 0, 5, INCR)
    await raw.wait_idle(3, 0)
    await env.cycles(4)
    assert epoch_flags(dut) == (0, 0)
