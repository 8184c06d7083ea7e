"""Data bank tests against the half-row model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from dv.model.data_bank_model import (
    BRSP_ERROR,
    BRSP_OKAY,
    DOP_ADD,
    DOP_COMMAND,
    DOP_MERGE,
    DOP_META,
    DOP_NONE,
    DOP_READ,
    DOP_WRITE,
    DOP_ZERO,
    MASK64,
    DataBankModel,
    ERR_ECC_CORRECTED,
    Op,
)

BANK = 5
TILE = 0x5B
FIFO_DEPTH = 6
HALF_ROWS = 1024
MACRO_DEPTH = 256
FULL_STRB = (1 << 32) - 1


class Harness:
    """Issues ops under the slot rule and FIFO credit, checks every output cycle by cycle."""

    def __init__(self, dut, rng, spm=False, pop_chance=1.0):
        self.dut = dut
        self.rng = rng
        self.spm = spm
        self.model = DataBankModel(BANK, zeroed=spm, tile=TILE)
        self.pop_chance = pop_chance
        self.queue = deque()
        self.history = deque([None, None, None], maxlen=3)
        self.expected = deque()
        self.events = {}
        self.outstanding = 0
        self.cycle = 0
        self.in_reset = False
        self.checked = 0
        self.fires = 0
        self.scrubs = 0
        self.scrub_found = []
        self.sources = []  # (scrub check, error log source) of each report
        self.commands = []
        dut.rst_ni.value = 0
        dut.tile_id_i.value = TILE
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        dut.op_valid.value = 0
        dut.op_op.value = 0
        dut.op_requester.value = 0
        dut.op_rtag.value = 0
        dut.op_resp.value = 0
        dut.op_half_addr.value = 0
        dut.op_row.value = 0
        dut.op_strb.value = 0
        dut.op_data.value = 0
        dut.op_slot.value = 0
        dut.op_owner.value = 0
        dut.op_domain.value = 0
        dut.op_meta.value = 0
        dut.op_scrub.value = 0
        dut.rsp_pop.value = 0

    async def reset(self, cycles=3):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.model.reset(list(self.history))
        self.history = deque([None, None, None], maxlen=3)
        self.expected.clear()
        self.events.clear()
        self.outstanding = 0
        self.dut.rst_ni.value = 1
        self.in_reset = False

    def start(self):
        cocotb.start_soon(self.run())

    def allowed(self, op):
        if int(self.dut.ready.value) != 1:
            return False
        if self.outstanding >= FIFO_DEPTH and not op.scrub:
            return False
        older = self.history[2]
        if older is not None and op.reads() and op.row in older.written_rows():
            return False
        return True

    def drive(self, op):
        dut = self.dut
        dut.op_valid.value = 1
        dut.op_op.value = op.op
        dut.op_requester.value = op.requester
        dut.op_rtag.value = op.rtag
        dut.op_resp.value = op.resp
        dut.op_half_addr.value = op.half_addr
        dut.op_row.value = op.row
        dut.op_strb.value = op.strb
        dut.op_data.value = op.data
        dut.op_slot.value = op.slot
        dut.op_owner.value = op.owner
        dut.op_domain.value = op.domain
        dut.op_meta.value = op.meta
        dut.op_scrub.value = int(op.scrub)

    def expect_at(self, cycle, kind, value):
        self.events.setdefault(cycle, {})[kind] = value

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            op = None
            if not self.in_reset and self.queue and self.allowed(self.queue[0]):
                op = self.queue.popleft()
            if op is None:
                dut.op_valid.value = 0
            else:
                self.drive(op)
                expect = self.model.cycle(op)
                if op.scrub:
                    self.scrubs += 1
                else:
                    self.outstanding += 1
                    self.expected.append(expect)
                if op.op == DOP_ADD:
                    self.expect_at(self.cycle + 1, "add_d1", op.slot)
                    self.expect_at(self.cycle + 2, "add_d2", op.slot)
                self.expect_at(self.cycle + 2, "error", expect.error)
                self.expect_at(self.cycle + 2, "error_op", op)
                self.expect_at(self.cycle + 3, "fire", (expect.fire, op.slot))
                self.expect_at(self.cycle + 3, "command", expect.command)
            if op is None and not self.in_reset:
                self.model.cycle(None)
            self.history.appendleft(op)

            await FallingEdge(dut.clk_i)
            if self.in_reset:
                dut.rsp_pop.value = 0
                continue
            self.check_side(self.events.pop(self.cycle, {}))
            if int(dut.rsp_valid.value) and self.rng.random() < self.pop_chance:
                dut.rsp_pop.value = 1
                self.check_response()
            else:
                dut.rsp_pop.value = 0

    def check_response(self):
        dut = self.dut
        assert self.expected, f"cycle {self.cycle}: response with none expected"
        expect = self.expected.popleft()
        self.outstanding -= 1
        op = expect.op
        assert int(dut.rsp_requester.value) == op.requester, f"cycle {self.cycle}: requester"
        assert int(dut.rsp_rtag.value) == op.rtag, (
            f"cycle {self.cycle}: rtag {int(dut.rsp_rtag.value)} expected {op.rtag}"
        )
        if expect.resp is not None:
            assert int(dut.rsp_resp.value) == expect.resp, (
                f"cycle {self.cycle}: op {op.op} rtag {op.rtag} resp {int(dut.rsp_resp.value)} "
                f"expected {expect.resp}"
            )
        if expect.poison is not None:
            flags = sum(1 << word for word in expect.poison)
            assert int(dut.rsp_poison.value) == flags, (
                f"cycle {self.cycle}: op {op.op} rtag {op.rtag} flags words {int(dut.rsp_poison.value):#x}, "
                f"expected {flags:#x}"
            )
        data = int(dut.rsp_data.value)
        for word, value in enumerate(expect.data):
            if value is not None:
                got = (data >> (64 * word)) & MASK64
                assert got == value, (
                    f"cycle {self.cycle}: op {op.op} rtag {op.rtag} half {op.half_addr} row {op.row} "
                    f"word {word} is {got:#x}, expected {value:#x}"
                )
        self.checked += 1

    def check_side(self, events):
        dut = self.dut
        for kind in ("add_d1", "add_d2"):
            valid = int(getattr(dut, kind).value)
            if kind in events:
                assert valid == 1, f"cycle {self.cycle}: {kind} missing"
                assert int(getattr(dut, kind + "_slot").value) == events[kind], f"cycle {self.cycle}: {kind} slot"
            else:
                assert valid == 0, f"cycle {self.cycle}: unexpected {kind}"

        error = events.get("error")
        if error != "unknown":
            if error is None:
                assert int(dut.err_valid.value) == 0, f"cycle {self.cycle}: unexpected error report"
            else:
                cls, word = error
                assert int(dut.err_valid.value) == 1, f"cycle {self.cycle}: error report missing"
                assert int(dut.err_cls.value) == cls, f"cycle {self.cycle}: error class {int(dut.err_cls.value)}"
                op = self.last_error_op(events)
                if op is not None:
                    address = self.model.error_addr(op.half_addr, op.row, word)
                    assert int(dut.err_addr.value) == address, (
                        f"cycle {self.cycle}: error address {int(dut.err_addr.value):#x} expected {address:#x}"
                    )
                    source = self.model.error_source(op)
                    assert int(dut.err_source.value) == source, (
                        f"cycle {self.cycle}: error source {int(dut.err_source.value):#x} expected {source:#x}"
                    )
                    scrub = op.scrub
                    self.sources.append((scrub, int(dut.err_source.value)))
                    assert int(dut.scrub_corrected.value) == int(scrub and cls == ERR_ECC_CORRECTED), (
                        f"cycle {self.cycle}: scrub corrected pulse"
                    )
                    assert int(dut.scrub_uncorrectable.value) == int(scrub and cls != ERR_ECC_CORRECTED), (
                        f"cycle {self.cycle}: scrub uncorrectable pulse"
                    )
                    if scrub:
                        self.scrub_found.append((cls, address))
        if error is None:
            assert int(dut.scrub_corrected.value) == 0 and int(dut.scrub_uncorrectable.value) == 0, (
                f"cycle {self.cycle}: scrub pulse without a report"
            )

        fire = events.get("fire", (False, 0))
        if fire[0] != "unknown":
            assert int(dut.fire.value) == int(bool(fire[0])), f"cycle {self.cycle}: fire {int(dut.fire.value)}"
            if fire[0]:
                assert int(dut.fire_slot.value) == fire[1], f"cycle {self.cycle}: fire slot"
                self.fires += 1

        command = events.get("command")
        if command != "unknown":
            if command is None:
                assert int(dut.command_valid.value) == 0, f"cycle {self.cycle}: unexpected command"
            else:
                owner, size, source, dest, ack, poison = command
                assert int(dut.command_valid.value) == 1, f"cycle {self.cycle}: command missing"
                assert int(dut.command_poison.value) == int(poison), f"cycle {self.cycle}: command poison"
                assert int(dut.command_owner.value) == owner
                if not poison:
                    got = tuple(int(getattr(dut, "command_" + name).value) for name in ("size", "source", "dest", "ack"))
                    assert got == (size, source, dest, ack), f"cycle {self.cycle}: command {got}"
                self.commands.append(command)

    def last_error_op(self, events):
        return events.get("error_op")

    def issue(self, op):
        self.queue.append(op)

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.queue and not self.expected and not self.events_pending():
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"watchdog: {len(self.queue)} queued, {len(self.expected)} responses outstanding")

    def events_pending(self):
        return any(cycle > self.cycle - 1 for cycle in self.events)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    async def wait_ready(self, limit=HALF_ROWS + 20):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.ready.value) == 1:
                return
        raise AssertionError("watchdog: ready never rose")


def ram_word(dut, half, half_addr):
    """Data and check-bit macro cells of one half row."""
    row_block = dut.u_bank.g_half[half].u_ram.g_macros.g_row[half_addr // MACRO_DEPTH]
    index = half_addr % MACRO_DEPTH
    return row_block.g_wide[0].u_macro.mem[index], row_block.g_narrow[0].u_macro.mem[index]


def flip(dut, half, half_addr, bits):
    """Flip codeword bits (0..255 data, 256..287 check) in the RAM model."""
    wide, narrow = ram_word(dut, half, half_addr)
    data = int(wide.value)
    check = int(narrow.value)
    for bit in bits:
        if bit < 256:
            data ^= 1 << bit
        else:
            check ^= 1 << (bit - 256)
    wide.value = data
    narrow.value = check


async def start(dut, seed, spm=False, pop_chance=1.0):
    rng = random.Random(seed)
    harness = Harness(dut, rng, spm=spm, pop_chance=pop_chance)
    harness.start()
    await harness.reset()
    await harness.wait_ready()
    return harness


def random_data(rng):
    return rng.getrandbits(256)


def init_rows(harness, keys, rng):
    for tag, (row, half_addr) in enumerate(keys):
        harness.issue(Op(DOP_WRITE, half_addr, row, FULL_STRB, random_data(rng), rtag=tag & 0xFF, requester=1))


def random_op(rng, keys, tag):
    row, half_addr = rng.choice(keys)
    kind = rng.choice([DOP_READ] * 4 + [DOP_MERGE] * 4 + [DOP_WRITE] * 2 + [DOP_ADD] * 2
                      + [DOP_COMMAND, DOP_ZERO, DOP_META, DOP_NONE])
    strb = rng.choice([rng.getrandbits(32), 0xFF << (8 * rng.randrange(4)), FULL_STRB, 1 << rng.randrange(32)])
    data = random_data(rng)
    if kind == DOP_ADD:
        # Small addends around zero make crossings frequent
        data = rng.choice([1, MASK64, 2, MASK64 - 1, rng.getrandbits(64)])
    if kind == DOP_COMMAND:
        row = 0
    resp = BRSP_OKAY if kind != DOP_NONE else rng.choice([BRSP_OKAY, BRSP_ERROR])
    owner = rng.randrange(16)
    # A privileged core access may come from another domain than the region owner's
    domain = rng.choice([owner, rng.randrange(16)])
    return Op(kind, half_addr, row, strb, data, slot=rng.randrange(64), owner=owner, domain=domain,
              requester=rng.randrange(4), rtag=tag & 0xFF, resp=resp, meta=rng.getrandbits(27))


def pool(rng, count):
    addrs = rng.sample(range(HALF_ROWS), count)
    return [(row, addr) for addr in addrs for row in (0, 1)]


async def run_random(dut, seed, spm):
    harness = await start(dut, seed, spm=spm, pop_chance=0.7)
    rng = harness.rng
    keys = pool(rng, 4)
    init_rows(harness, keys, rng)
    for phase in range(4):
        harness.pop_chance = [0.7, 0.2, 1.0, 0.5][phase]
        for tag in range(400):
            harness.issue(random_op(rng, keys, tag))
        if phase == 1:
            # Reset with ops in flight, then an op in the first cycle after reset ends
            await harness.idle(150)
            harness.queue.clear()
            await harness.reset()
            if spm:
                await harness.wait_ready()
            init_rows(harness, keys, rng)
        await harness.drain(limit=20000)
    assert harness.checked > 1000, f"only {harness.checked} responses checked"
    dut._log.info(f"{harness.checked} responses, {harness.fires} fires, {len(harness.commands)} commands")


@cocotb.test()
async def test_random_ops(dut):
    """Random ops on a few rows: forwarding, backpressure, reset mid-traffic."""
    await run_random(dut, 11, spm=bool(int(dut.spm.value)))


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """An op issued in the first cycle that ready is high is answered."""
    spm = bool(int(dut.spm.value))
    harness = await start(dut, 12, spm=spm)
    harness.issue(Op(DOP_WRITE, 7, 1, FULL_STRB, 0x1234, rtag=1))
    harness.issue(Op(DOP_READ, 7, 1, rtag=2))
    await harness.drain()
    await harness.reset()
    harness.queue.append(Op(DOP_READ, 7, 1, rtag=3))
    await harness.wait_ready()
    await harness.drain()
    assert harness.checked == 3


@cocotb.test()
async def test_partial_then_full_write(dut):
    """A partial store then a full-row write to the same row on the next cycle: the full write wins."""
    harness = await start(dut, 13, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    for tag in range(8):
        addr = 100 + tag
        harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, random_data(rng), rtag=tag))
        harness.issue(Op(DOP_MERGE, addr, 0, 0xFF, random_data(rng), requester=0, rtag=tag))
        harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, random_data(rng), requester=1, rtag=tag))
        harness.issue(Op(DOP_READ, addr, 0, requester=0, rtag=tag))
        harness.issue(Op(DOP_MERGE, addr, 0, 0xF0F0, random_data(rng), requester=0, rtag=tag))
        harness.issue(Op(DOP_MERGE, addr, 0, 0x0F0F0000, random_data(rng), requester=1, rtag=tag))
        harness.issue(Op(DOP_READ, addr, 0, requester=2, rtag=tag))
    await harness.drain()
    assert harness.checked == 56


@cocotb.test()
async def test_counter_zero_crossing(dut):
    """Adds fire exactly once per crossing from nonzero to zero."""
    harness = await start(dut, 14, spm=bool(int(dut.spm.value)))
    addr = 33
    minus = lambda value: (-value) & MASK64  # noqa: E731
    harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, minus(64), rtag=0))
    harness.issue(Op(DOP_ADD, addr, 0, data=64, slot=9, requester=1, rtag=1))        # fires
    harness.issue(Op(DOP_ADD, addr, 0, data=0, slot=9, requester=0, rtag=2))         # zero stays zero
    harness.issue(Op(DOP_ADD, addr, 0, data=minus(2), slot=9, requester=1, rtag=3))
    harness.issue(Op(DOP_ADD, addr, 0, data=1, slot=9, requester=0, rtag=4))
    harness.issue(Op(DOP_ADD, addr, 0, data=1, slot=9, requester=1, rtag=5))         # fires
    harness.issue(Op(DOP_ADD, addr, 0, data=5, slot=9, requester=1, rtag=6))
    harness.issue(Op(DOP_MERGE, addr, 0, 0xFF, 0, rtag=7))                           # set word overwrite
    harness.issue(Op(DOP_ADD, addr, 0, data=1, slot=9, requester=1, rtag=8))
    harness.issue(Op(DOP_ADD, addr, 0, data=MASK64, slot=9, requester=1, rtag=9))    # fires
    harness.issue(Op(DOP_READ, addr, 0, rtag=10))
    await harness.drain()
    assert harness.fires == 3, f"{harness.fires} fires"


@cocotb.test()
async def test_crossing_by_requester(dut):
    """Crossings by a core store and by an acknowledgment, alone and added back to back with the other."""
    harness = await start(dut, 16, spm=bool(int(dut.spm.value)))
    addr = 41
    minus = lambda value: (-value) & MASK64  # noqa: E731
    core, ack = 0, 1
    harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, minus(8), rtag=0))
    harness.issue(Op(DOP_ADD, addr, 0, data=8, slot=3, requester=core, rtag=1))          # fires
    harness.issue(Op(DOP_ADD, addr, 0, data=minus(3), slot=3, requester=ack, rtag=2))
    harness.issue(Op(DOP_ADD, addr, 0, data=3, slot=3, requester=ack, rtag=3))           # fires
    harness.issue(Op(DOP_ADD, addr, 0, data=minus(5), slot=3, requester=core, rtag=4))
    harness.issue(Op(DOP_ADD, addr, 0, data=3, slot=3, requester=ack, rtag=5))
    harness.issue(Op(DOP_ADD, addr, 0, data=2, slot=3, requester=core, rtag=6))          # fires
    harness.issue(Op(DOP_ADD, addr, 0, data=minus(4), slot=3, requester=core, rtag=7))
    harness.issue(Op(DOP_ADD, addr, 0, data=4, slot=3, requester=ack, rtag=8))           # fires
    harness.issue(Op(DOP_READ, addr, 0, rtag=9))
    await harness.drain()
    assert harness.fires == 4, f"{harness.fires} fires"


@cocotb.test()
async def test_command_capture(dut):
    """Arguments stored in any order; the completing merge captures the merged row."""
    harness = await start(dut, 15, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 200
    harness.issue(Op(DOP_ZERO, addr, 0, rtag=0))
    order = [3, 1, 0]
    for tag, word in enumerate(order):
        harness.issue(Op(DOP_MERGE, addr, 0, 0xFF << (8 * word), random_data(rng), rtag=tag + 1))
    harness.issue(Op(DOP_COMMAND, addr, 0, 0xFF << 16, random_data(rng), owner=6, rtag=9))
    harness.issue(Op(DOP_COMMAND, addr, 0, FULL_STRB, random_data(rng), owner=3, rtag=10))
    await harness.drain()
    assert len(harness.commands) == 2


@cocotb.test()
async def test_zero_and_meta(dut):
    """Zero clears both rows; meta answers the tag payload in every word; none answers resp only."""
    harness = await start(dut, 16, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 300
    harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, random_data(rng), rtag=0))
    harness.issue(Op(DOP_WRITE, addr, 1, FULL_STRB, random_data(rng), rtag=1))
    harness.issue(Op(DOP_ZERO, addr, 0, rtag=2))
    harness.issue(Op(DOP_READ, addr, 1, rtag=3))
    harness.issue(Op(DOP_READ, addr, 0, rtag=4))
    harness.issue(Op(DOP_META, addr, 0, rtag=5, meta=0x5ABCDEF))
    harness.issue(Op(DOP_NONE, addr, 0, rtag=6, resp=BRSP_ERROR))
    await harness.idle(10)
    harness.issue(Op(DOP_READ, addr, 1, rtag=7))
    await harness.drain()
    assert harness.checked == 8


async def settle(harness):
    await harness.drain()
    await harness.idle(4)


@cocotb.test()
async def test_ecc_single(dut):
    """Single-bit errors: corrected data, logged; plain reads leave them, read-modify-writes write back."""
    harness = await start(dut, 17, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 400
    harness.issue(Op(DOP_WRITE, addr, 1, FULL_STRB, random_data(rng), rtag=0))
    await settle(harness)
    for bit in (5, 64 + 63, 256 + 8 * 2 + 3, 256 + 8 * 3 + 7):
        flip(dut, 1, addr, [bit])
        harness.model.inject((1, addr), bit // 64 if bit < 256 else (bit - 256) // 8, double=False)
        await RisingEdge(dut.clk_i)
    harness.issue(Op(DOP_READ, addr, 1, rtag=1, requester=2, owner=9))
    await settle(harness)
    harness.issue(Op(DOP_READ, addr, 1, rtag=2))
    harness.issue(Op(DOP_MERGE, addr, 1, 0x1, 0xAA, rtag=3, requester=1, owner=14))
    await settle(harness)
    harness.issue(Op(DOP_READ, addr, 1, rtag=4))
    await settle(harness)
    assert harness.checked == 5


@cocotb.test()
async def test_ecc_double(dut):
    """Double-bit errors: reads answer ECC; a partial store keeps the word poisoned; a full overwrite clears it."""
    harness = await start(dut, 18, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 500
    harness.issue(Op(DOP_WRITE, addr, 0, FULL_STRB, random_data(rng), rtag=0))
    await settle(harness)

    # Two flipped bits in byte 5 of word 1
    flip(dut, 0, addr, [64 + 40, 64 + 43])
    harness.model.inject((0, addr), 1, double=True)
    harness.issue(Op(DOP_READ, addr, 0, rtag=1))
    await settle(harness)

    # Store byte 0 of that word: answered ECC, the word stays poisoned
    harness.issue(Op(DOP_MERGE, addr, 0, 0x1 << 8, random_data(rng), requester=0, rtag=2))
    harness.issue(Op(DOP_READ, addr, 0, rtag=3))
    await settle(harness)
    harness.issue(Op(DOP_READ, addr, 0, rtag=4))
    await settle(harness)

    # Full overwrite of the word clears it
    harness.issue(Op(DOP_MERGE, addr, 0, 0xFF << 8, random_data(rng), rtag=5))
    harness.issue(Op(DOP_READ, addr, 0, rtag=6))
    await settle(harness)
    harness.issue(Op(DOP_READ, addr, 0, rtag=7))
    await settle(harness)

    # An add on a poisoned value word neither adds nor fires
    harness.issue(Op(DOP_WRITE, addr, 1, FULL_STRB, MASK64, rtag=8))
    await settle(harness)
    flip(dut, 1, addr, [3, 256 + 2])
    harness.model.inject((1, addr), 0, double=True)
    harness.issue(Op(DOP_ADD, addr, 1, data=1, slot=4, rtag=9))
    harness.issue(Op(DOP_READ, addr, 1, rtag=10))
    await settle(harness)

    # A command capture over a poisoned argument is flagged
    flip(dut, 0, addr, [130, 131])
    harness.model.inject((0, addr), 2, double=True)
    harness.issue(Op(DOP_COMMAND, addr, 0, 0xFF, random_data(rng), owner=2, rtag=11))
    await settle(harness)
    assert harness.fires == 0
    assert harness.checked == 12
    assert harness.commands and harness.commands[-1][5] is True


@cocotb.test()
async def test_ecc_overwrite_rule(dut):
    """Overwritten words: none for a read whatever its strobes, full words but the value word for an add."""
    harness = await start(dut, 21, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 600

    def poison_word(row, word):
        bit = 64 * word + 17
        flip(dut, row, addr, [bit, bit + 1])
        harness.model.inject((row, addr), word, double=True)

    for row in (0, 1):
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=row))
    await settle(harness)

    # Full strobes on a read change nothing: a poisoned word 2 answers ECC
    poison_word(0, 2)
    harness.issue(Op(DOP_READ, addr, 0, FULL_STRB, random_data(rng), rtag=2))
    harness.issue(Op(DOP_READ, addr, 0, 0xFF << 16, rtag=3))
    await settle(harness)

    # An add with full strobes on words 1..3 rewrites poisoned word 2: OKAY, and the poison is gone
    harness.issue(Op(DOP_ADD, addr, 0, FULL_STRB, 5, slot=7, rtag=4))
    harness.issue(Op(DOP_READ, addr, 0, rtag=5))
    await settle(harness)

    # The value word is never rewritten: a poisoned value word answers ECC under full strobes
    poison_word(1, 0)
    harness.issue(Op(DOP_ADD, addr, 1, FULL_STRB, 3, slot=8, rtag=6))
    harness.issue(Op(DOP_READ, addr, 1, 0xFF << 8, rtag=7))
    await settle(harness)
    assert harness.checked == 8
    assert harness.fires == 0


@cocotb.test()
async def test_ecc_two_words(dut):
    """Two bad words in one row, met by a read, a one-byte merge into a good word and a scrub check: the
    report names the lowest uncorrectable word, or the lowest corrected word when none is uncorrectable."""
    harness = await start(dut, 22, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    uncorrectable = [(low, high) for low in range(4) for high in range(low + 1, 4)]
    mixed = [((0,), (1,)), ((0,), (3,)), ((2,), (1,)), ((3,), (0,)), ((), (1, 2)), ((), (0, 3))]
    cases = [(pair, ()) for pair in uncorrectable] + mixed
    rows = []
    for index, (double, single) in enumerate(cases):
        addr, row = 800 + index, index % 2
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=index))
        rows.append((addr, row, double, single))
    await settle(harness)

    # Two data bits of a word make it uncorrectable, one bit correctable. A row's bits are flipped in one
    # call, because a second call in the same time step would read the cell from before the first.
    for addr, row, double, single in rows:
        bits = [64 * word + bit for word in double for bit in (13, 30)] + [64 * word + 7 for word in single]
        flip(dut, row, addr, bits)
        for word in double:
            harness.model.inject((row, addr), word, double=True)
        for word in single:
            harness.model.inject((row, addr), word, double=False)
    await RisingEdge(dut.clk_i)

    # A read, a scrub check and a one-byte store of each row. A check that corrects a word writes the row
    # back, so the store after it meets the uncorrectable words alone.
    for tag, (addr, row, double, single) in enumerate(rows):
        harness.issue(Op(DOP_READ, addr, row, rtag=tag, requester=tag % 3))
        await settle(harness)
        harness.issue(scrub_op(addr, row))
        await settle(harness)
        good = min(set(range(4)) - set(double))
        harness.issue(Op(DOP_MERGE, addr, row, 1 << (8 * good + 3), random_data(rng), rtag=tag))
        await settle(harness)
    assert harness.checked == 3 * len(rows)
    assert len(harness.scrub_found) == len(rows)


@cocotb.test()
async def test_ecc_access_domain(dut):
    """Privileged core accesses of domain 11 to rows of a region owned by domain 6: their data errors are logged
    with domain 11, and a command row they complete keeps owner 6."""
    harness = await start(dut, 23, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    owner, domain = 6, 11
    addr = 900
    for row in (0, 1):
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=row))
    await settle(harness)
    flip(dut, 0, addr, [64 * 2 + 5, 64 * 2 + 6])
    harness.model.inject((0, addr), 2, double=True)
    flip(dut, 1, addr, [64 * 3 + 9])
    harness.model.inject((1, addr), 3, double=False)
    await RisingEdge(dut.clk_i)

    # A load of each row, an uncorrectable and a corrected word
    harness.issue(Op(DOP_READ, addr, 0, rtag=2, owner=owner, domain=domain))
    await settle(harness)
    harness.issue(Op(DOP_READ, addr, 1, rtag=3, owner=owner, domain=domain))
    await settle(harness)

    # A store that completes a command over the poisoned word
    harness.issue(Op(DOP_COMMAND, addr, 0, 0xFF, random_data(rng), rtag=4, owner=owner, domain=domain))
    await settle(harness)
    assert harness.commands and harness.commands[-1][0] == owner
    source = harness.model.error_source(Op(DOP_READ, owner=owner, domain=domain))
    assert harness.sources == [(False, source)] * 3, f"sources {harness.sources}"
    assert source & 0xF == domain


@cocotb.test()
async def test_backpressure(dut):
    """No pops for a while: the FIFO fills to its credit, then drains in order."""
    harness = await start(dut, 19, spm=bool(int(dut.spm.value)), pop_chance=0.0)
    rng = harness.rng
    keys = pool(rng, 2)
    init_rows(harness, keys, rng)
    for tag in range(40):
        harness.issue(random_op(rng, keys, tag))
    await harness.idle(40)
    assert harness.outstanding == FIFO_DEPTH
    harness.pop_chance = 0.3
    await harness.drain(limit=5000)


@cocotb.test()
async def test_zero_walk(dut):
    """The spm build zeroes every row before ready; the cache build is ready at once."""
    spm = bool(int(dut.spm.value))
    harness = await start(dut, 20, spm=spm)
    if not spm:
        return
    rng = harness.rng
    for tag, addr in enumerate(rng.sample(range(HALF_ROWS), 40) + [0, HALF_ROWS - 1]):
        harness.issue(Op(DOP_READ, addr, tag & 1, rtag=tag))
    await harness.drain()
    assert harness.checked == 42


def scrub_op(addr, row, live=True):
    return Op(DOP_MERGE if live else DOP_NONE, addr, row, scrub=True)


@cocotb.test()
async def test_scrub_repairs(dut):
    """A scrub check rewrites a row whose words it corrected, answers nothing, and leaves a clean row alone."""
    harness = await start(dut, 31, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    rows = [(300, 0), (300, 1), (301, 0), (302, 1)]
    for tag, (addr, row) in enumerate(rows):
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=tag))
    await settle(harness)
    clean = {key: tuple(int(cell.value) for cell in ram_word(dut, key[1], key[0])) for key in rows}

    # One flipped bit in a data word, in a check byte, and two single errors in one row
    flips = {(300, 0): [70], (300, 1): [256 + 8 * 3 + 1], (301, 0): [3, 200]}
    for (addr, row), bits in flips.items():
        flip(dut, row, addr, bits)
        for bit in bits:
            harness.model.inject((row, addr), bit // 64 if bit < 256 else (bit - 256) // 8, double=False)
    await RisingEdge(dut.clk_i)
    for addr, row in rows:
        harness.issue(scrub_op(addr, row))
    await settle(harness)
    for key in rows:
        now = tuple(int(cell.value) for cell in ram_word(dut, key[1], key[0]))
        assert now == clean[key], f"row {key} not restored by the scrub check"
    assert [cls for cls, _ in harness.scrub_found] == [ERR_ECC_CORRECTED] * 3
    assert harness.checked == len(rows), "a scrub check answered"

    # A check of an invalid line reads nothing
    flip(dut, 0, 302, [9])
    harness.model.inject((0, 302), 0, double=False)
    harness.issue(scrub_op(302, 0, live=False))
    await settle(harness)
    assert len(harness.scrub_found) == 3
    harness.issue(Op(DOP_READ, 302, 0, rtag=9))
    await settle(harness)


@cocotb.test()
async def test_scrub_keeps_poison(dut):
    """An uncorrectable word is reported by each check and stays uncorrectable, beside a repaired word."""
    harness = await start(dut, 32, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    addr = 700
    for row in (0, 1):
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=row))
    await settle(harness)

    # Row 0: double error alone, left exactly as it is
    flip(dut, 0, addr, [64 + 5, 64 + 9])
    harness.model.inject((0, addr), 1, double=True)
    # Row 1: double error in word 3 and a single error in word 0
    flip(dut, 1, addr, [192 + 1, 192 + 2, 12])
    harness.model.inject((1, addr), 3, double=True)
    harness.model.inject((1, addr), 0, double=False)
    await RisingEdge(dut.clk_i)
    before = tuple(int(cell.value) for cell in ram_word(dut, 0, addr))
    harness.issue(scrub_op(addr, 0))
    harness.issue(scrub_op(addr, 1))
    await settle(harness)
    assert tuple(int(cell.value) for cell in ram_word(dut, 0, addr)) == before, "uncorrectable row rewritten"
    assert [cls for cls, _ in harness.scrub_found] == [1, 1]

    # Reads still fail, and a second pass reports the same words again
    harness.issue(Op(DOP_READ, addr, 0, rtag=2))
    harness.issue(Op(DOP_READ, addr, 1, rtag=3))
    await settle(harness)
    harness.issue(scrub_op(addr, 1))
    await settle(harness)
    assert harness.scrub_found[-1] == (1, harness.model.error_addr(addr, 1, 3))
    assert harness.checked == 4


@cocotb.test()
async def test_scrub_source_distinct(dut):
    """On tile 127 a miss-unit read of domain 15 reports all of {requester, tile, domain} set, and a scrub check
    reports with the SCRUB bit, so the log tells the two apart."""
    harness = await start(dut, 33, spm=bool(int(dut.spm.value)))
    rng = harness.rng
    dut.tile_id_i.value = 127
    harness.model.tile = 127
    rows = [(720, 0), (721, 1)]
    for tag, (addr, row) in enumerate(rows):
        harness.issue(Op(DOP_WRITE, addr, row, FULL_STRB, random_data(rng), rtag=tag))
    await settle(harness)
    for addr, row in rows:
        flip(dut, row, addr, [64 * 2 + 7])
        harness.model.inject((row, addr), 2, double=False)
    await RisingEdge(dut.clk_i)
    harness.issue(Op(DOP_READ, 720, 0, rtag=2, requester=3, owner=15))
    harness.issue(scrub_op(721, 1))
    await settle(harness)
    assert harness.sources == [(False, 0x1FFF), (True, 1 << 13)], f"sources {harness.sources}"


@cocotb.test()
async def test_scrub_under_traffic(dut):
    """Scrub checks mixed into random traffic on the same rows: forwarding keeps every answer in op order."""
    harness = await start(dut, 33, spm=bool(int(dut.spm.value)), pop_chance=0.6)
    rng = harness.rng
    keys = pool(rng, 3)
    init_rows(harness, keys, rng)
    await settle(harness)
    for round_index in range(3):
        row, addr = rng.choice(keys)
        bit = rng.randrange(288)
        flip(dut, row, addr, [bit])
        harness.model.inject((row, addr), bit // 64 if bit < 256 else (bit - 256) // 8, double=False)
        await RisingEdge(dut.clk_i)
        for tag in range(150):
            if rng.random() < 0.3:
                row, addr = rng.choice(keys)
                harness.issue(scrub_op(addr, row))
            else:
                harness.issue(random_op(rng, keys, tag))
        await harness.drain(limit=20000)
        await settle(harness)
    assert harness.scrubs > 60
    dut._log.info(f"{harness.scrubs} scrub checks, {len(harness.scrub_found)} found")
