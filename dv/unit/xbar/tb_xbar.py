"""cocotb tests of scn_bank_xbar against the requester and bank pipeline models."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from xbar_model import (
    ACK_ADD,
    BankModel,
    CORE,
    CTRL_READ,
    CTRL_WRITE,
    EVICT_READ,
    FILL,
    FULL_STRB,
    MISS,
    NI_IN,
    NI_OUT,
    NUM_BANKS,
    READ,
    REQ_W,
    SCRUB_BOUND,
    SETS,
    Requester,
    RSP_REQUESTER_LSB,
    RSP_RTAG_LSB,
    RSP_W,
    ScrubOp,
    ScrubberModel,
    WRITE,
    starvation_bound,
)

# Reset value of the scrub interval in SCRUB_CONTROL
SCRUB_INTERVAL_RESET = 256

REQ_MASK = (1 << REQ_W) - 1
RSP_MASK = (1 << RSP_W) - 1


def pack_rsp(op):
    resp, data = op.answer
    return (op.requester << RSP_REQUESTER_LSB) | (op.rtag << RSP_RTAG_LSB) | (resp << 256) | data


class Harness:
    """Drives the flat crossbar ports once per cycle and runs the models."""

    def __init__(self, dut, seed, make_ops, nack_rate=0.0, ready_rate=1.0, init_cycles=(2, 12), scrub_interval=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_req = len(dut.req_valid_i)
        assert len(dut.req_i) == self.num_req * REQ_W, "bank_req_t layout differs from the model"
        assert len(dut.rsp_o) == self.num_req * RSP_W, "bank_rsp_t layout differs from the model"
        self.errors = []
        self.cycle = 0
        self.init_cycles = init_cycles
        self.banks = [BankModel(b, random.Random(seed * 31 + b), nack_rate, self.errors) for b in range(NUM_BANKS)]
        self.requesters = [
            Requester(r, random.Random(seed * 17 + r), make_ops[r], ready_rate) for r in range(self.num_req)
        ]
        self.in_reset = True
        self.offering = True
        self.max_wait = 0
        self.wait_checked = 0
        self.grant_log = []
        self.last_req = None
        self.bound = starvation_bound(self.num_req)
        self.reset_age = 0
        self.rst_drive = 0
        dut.rst_ni.value = 0
        for name in ("req_valid_i", "rsp_ready_i", "nack_i", "bank_ready_i", "bank_rsp_valid_i", "req_bank_i", "req_i", "bank_rsp_i"):
            getattr(dut, name).value = 0
        checks_per_pass = 2 * (SETS // NUM_BANKS) * 16
        self.scrubbers = [ScrubberModel(b, scrub_interval, checks_per_pass) for b in range(NUM_BANKS)]
        self.scrub_on = scrub_interval is not None
        dut.scrub_enable_i.value = int(scrub_interval is not None)
        dut.scrub_interval_i.value = scrub_interval or 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

    # RESET
    async def reset(self, cycles=4):
        self.in_reset = True
        self.reset_age = 0
        self.rst_drive = 0
        for _ in range(cycles):
            await self.step()
            self.reset_age += 1
        for bank in self.banks:
            bank.reset(self.rng.randint(*self.init_cycles))
        for requester in self.requesters:
            requester.reset()
        for scrubber in self.scrubbers:
            scrubber.reset()
        self.in_reset = False
        self.rst_drive = 1

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        cycle = self.cycle

        # Bank side: T2, D1, D3, then the FIFO heads
        grantable = []
        rsp_valid = 0
        rsp_bus = 0
        nack = 0
        ready = 0
        for b, bank in enumerate(self.banks):
            grantable.append(bank.ready and bank.free_credits_lagged() > 0)
            if self.in_reset:
                continue
            head = bank.start_cycle(self.errors)
            nack |= bank.nack << b
            ready |= int(bank.ready) << b
            if head is not None:
                rsp_valid |= 1 << b
                rsp_bus |= pack_rsp(head) << (b * RSP_W)

        # Requester side
        valid = 0
        bank_bus = 0
        req_bus = 0
        rsp_ready = 0
        offers = []
        for r, requester in enumerate(self.requesters):
            op = None if self.in_reset else requester.next_offer(cycle, self.offering)
            offers.append(op)
            if op is not None:
                valid |= 1 << r
                bank_bus |= op.bank << (3 * r)
                req_bus |= op.packed << (REQ_W * r)
            if not self.in_reset:
                rsp_ready |= requester.rsp_ready << r

        dut.rst_ni.value = self.rst_drive
        dut.nack_i.value = nack
        dut.bank_ready_i.value = ready
        dut.bank_rsp_valid_i.value = rsp_valid
        dut.bank_rsp_i.value = rsp_bus
        dut.req_valid_i.value = valid
        dut.rsp_ready_i.value = rsp_ready
        if (bank_bus, req_bus) != self.last_req:
            dut.req_bank_i.value = bank_bus
            dut.req_i.value = req_bus
            self.last_req = (bank_bus, req_bus)

        await ReadOnly()
        req_ready = int(dut.req_ready_o.value)
        grant = int(dut.grant_o.value)
        pops = int(dut.bank_rsp_pop_o.value)
        out_valid = int(dut.rsp_valid_o.value)

        if self.in_reset:
            if self.reset_age > 0 and req_ready:
                self.errors.append(f"cycle {cycle}: request ready while in reset")
            self.cycle += 1
            return

        # Grants into X
        granted = [None] * NUM_BANKS
        scrub_grant = int(dut.scrub_grant_o.value)
        if scrub_grant:
            scrub_row = int(dut.scrub_row_o.value)
            for b in range(NUM_BANKS):
                if (scrub_grant >> b) & 1:
                    if (grant >> b) & 1:
                        self.errors.append(f"cycle {cycle}: bank {b} granted a queue op and a scrub check")
                    granted[b] = ScrubOp(b, (scrub_row >> b) & 1)
        if grant:
            grant_requester = int(dut.grant_requester_o.value)
            grant_req = int(dut.grant_req_o.value)
            for b in range(NUM_BANKS):
                if (grant >> b) & 1:
                    granted[b] = self.take_grant(b, (grant_requester >> (2 * b)) & 3,
                                                 (grant_req >> (REQ_W * b)) & REQ_MASK, grantable)
        self.count_waits(cycle, granted, grantable)
        if self.scrub_on:
            resume = all(scrubber.parked for scrubber in self.scrubbers)
            for b, scrubber in enumerate(self.scrubbers):
                scrubber.step(self.banks[b].ready, (scrub_grant >> b) & 1, grantable[b], resume, cycle, self.errors)
        for b, bank in enumerate(self.banks):
            bank.end_cycle(granted[b], (pops >> b) & 1, cycle, self.errors)
            if granted[b] is not None and granted[b].requester not in (None, CORE):
                self.requesters[granted[b].requester].last_grant[b] = cycle

        # Returns
        taken = out_valid & rsp_ready
        if taken:
            rsp_bus = int(dut.rsp_o.value)
            for r in range(self.num_req):
                if (taken >> r) & 1:
                    self.requesters[r].returned((rsp_bus >> (RSP_W * r)) & RSP_MASK, self.errors)

        # Accepts
        for r, requester in enumerate(self.requesters):
            if offers[r] is not None and (req_ready >> r) & 1:
                requester.accepted(cycle)
        self.cycle += 1

    def count_waits(self, cycle, granted, grantable):
        """Counted cycles of each non-core queue head that is not granted."""
        for requester in self.requesters:
            if requester.index == CORE:
                continue
            for bank, order in enumerate(requester.bank_order):
                head = next((op for op in order if not op.grants), None)
                if head is None:
                    continue
                last = requester.last_grant[bank]
                head_cycle = head.accept_cycle + 1 if last is None else max(head.accept_cycle, last) + 1
                if head_cycle > cycle or not grantable[bank] or granted[bank] is head:
                    continue
                head.wait += 1
                self.max_wait = max(self.max_wait, head.wait)
                if head.wait > self.bound:
                    self.errors.append(f"cycle {cycle}: {head} waited past the starvation bound")

    def take_grant(self, bank, requester_index, packed, grantable):
        if requester_index >= self.num_req:
            self.errors.append(f"bank {bank}: grant to requester {requester_index}")
            return None
        requester = self.requesters[requester_index]
        rtag = packed & 0xFF
        op = requester.inflight.get(rtag)
        if op is None:
            self.errors.append(f"bank {bank}: grant of unknown op rtag {rtag} of requester {requester_index}")
            return None
        if op.bank != bank or op.packed != packed:
            self.errors.append(f"bank {bank}: granted request differs from {op}")
        if op.executed:
            self.errors.append(f"bank {bank}: {op} granted after it passed T2")
        if requester_index != CORE and op.grants:
            self.errors.append(f"bank {bank}: non-core {op} granted twice")
        self.grant_log.append((self.cycle, bank, op))
        return op

    # CHECKS
    def check_core_order(self):
        """Core ops to one bank pass T2 in the order they entered the queue."""
        for bank in self.banks:
            seqs = [op.seq for op in bank.executed_core]
            if seqs != sorted(seqs):
                self.errors.append(f"bank {bank.index}: core ops executed out of queue order {seqs[:20]}")

    def scrubs(self):
        return sum(bank.scrubs for bank in self.banks)

    async def drain(self, limit=2000):
        self.offering = False
        for requester in self.requesters:
            requester.ready_rate = max(requester.ready_rate, 0.5)
        for _ in range(limit):
            if all(not r.inflight and r.offer is None for r in self.requesters):
                return
            await self.step()
        pending = sum(len(r.inflight) for r in self.requesters)
        self.errors.append(f"watchdog: {pending} ops unanswered after {limit} drain cycles")

    def finish(self):
        self.check_core_order()
        for error in self.errors[:20]:
            self.dut._log.error(error)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# OP MIXES
def random_mix(rng_rate=0.7, banks=range(NUM_BANKS), sets=4, ways=2):
    """Per requester op generators over a small address set, so ops meet on rows."""
    banks = list(banks)

    def address(req):
        return rng_choice(req, banks), req.rng.randrange(2), req.rng.randrange(sets), req.rng.randrange(ways)

    def rng_choice(req, items):
        return items[req.rng.randrange(len(items))]

    def strobes(req):
        return FULL_STRB if req.rng.random() < 0.3 else req.rng.getrandbits(32) | 1

    def make(kinds):
        def generate(req, cycle):
            if req.rng.random() >= rng_rate:
                return None
            op = rng_choice(req, kinds)
            bank, row, bank_set, way = address(req)
            strb = strobes(req) if op == WRITE else (0xFF if op in (ACK_ADD, CTRL_WRITE) else 0)
            if op == FILL:
                strb = FULL_STRB
            return bank, op, row, bank_set, way, strb, req.rng.getrandbits(256)

        return generate

    return [
        make([READ, READ, WRITE, WRITE, ACK_ADD, CTRL_WRITE, CTRL_READ]),
        make([WRITE, WRITE, READ, ACK_ADD]),
        make([READ, READ, READ, WRITE]),
        make([FILL, EVICT_READ]),
    ]


def throughput_mix():
    """Core, NI-in and NI-out each offer a 32-byte access every cycle: half reads, half partial writes."""

    def generate(req, cycle):
        op = READ if req.rng.random() < 0.5 else WRITE
        strb = req.rng.getrandbits(32) | 1 if op == WRITE else 0
        if strb == FULL_STRB:
            strb ^= 2
        return req.rng.randrange(NUM_BANKS), op, req.rng.randrange(2), req.rng.randrange(64), req.rng.randrange(16), strb, req.rng.getrandbits(256)

    return [generate, generate, generate, lambda req, cycle: None]


def moving_hot_bank_mix(period):
    """Every requester offers an op every cycle, all to one bank that moves to the next every period cycles."""
    base = random_mix(rng_rate=1.0, sets=2)

    def wrap(generate):
        def hot(req, cycle):
            spec = generate(req, cycle)
            return ((cycle // period) % NUM_BANKS,) + spec[1:]

        return hot

    return [wrap(generate) for generate in base]


def script(ops):
    """Fixed op list for one requester: (cycle, bank, op, row, set, way, strb, data)."""
    pending = list(ops)

    def generate(req, cycle):
        if pending and pending[0][0] <= cycle:
            return pending.pop(0)[1:]
        return None

    return generate


async def run_cycles(harness, cycles):
    for _ in range(cycles):
        await harness.step()


# TESTS
@cocotb.test()
async def random_traffic(dut):
    """Random ops from every requester with nacks and return backpressure."""
    harness = Harness(dut, seed=11, make_ops=random_mix(), nack_rate=0.15, ready_rate=0.7)
    await harness.reset()
    await run_cycles(harness, 4000)
    await harness.drain()
    dut._log.info(f"grants {len(harness.grant_log)}, longest counted wait of a non-core head {harness.max_wait} (bound {harness.bound})")
    harness.finish()


@cocotb.test()
async def hot_bank(dut):
    """Every requester on two banks, heavy nacks and slow returns, so queues and credits run full."""
    harness = Harness(dut, seed=23, make_ops=random_mix(rng_rate=1.0, banks=(0, 5), sets=2, ways=1),
                      nack_rate=0.3, ready_rate=0.4)
    await harness.reset()
    await run_cycles(harness, 3000)
    await harness.drain()
    dut._log.info(f"grants {len(harness.grant_log)}, longest counted wait of a non-core head {harness.max_wait} (bound {harness.bound})")
    harness.finish()


@cocotb.test()
async def slot_rule_store_then_full_write(dut):
    """A partial store then, one cycle later, a full-row write to the same row from another requester."""
    ops = [[] for _ in range(len(dut.req_valid_i))]
    miss = MISS if len(ops) > MISS else NI_IN
    full_op = FILL if miss == MISS else WRITE
    for k in range(8):
        start = 30 + 12 * k
        row = k & 1
        ops[CORE].append((start, 2, WRITE, row, 1, 0, 0xFF << (8 * (k % 4)), random.Random(k).getrandbits(256)))
        ops[miss].append((start + 1, 2, full_op, row, 1, 0, FULL_STRB, random.Random(100 + k).getrandbits(256)))
        ops[NI_OUT].append((start + 8, 2, READ, row, 1, 0, 0, 0))
    harness = Harness(dut, seed=5, make_ops=[script(o) for o in ops])
    await harness.reset()
    await run_cycles(harness, 160)
    await harness.drain()
    pairs = [(cycle, op.requester, op.op) for cycle, bank, op in harness.grant_log if bank == 2]
    dut._log.info(f"bank 2 grants (cycle, requester, op): {pairs}")
    harness.finish()


@cocotb.test()
async def nack_keeps_core_order(dut):
    """Core ops to one line back to back; nacks drop the younger ones, which must replay in order."""
    ops = [[] for _ in range(len(dut.req_valid_i))]
    for k in range(40):
        ops[CORE].append((20 + k, 4, WRITE if k % 2 else READ, 0, 3, 1, 0xF << k % 28, k))
    harness = Harness(dut, seed=7, make_ops=[script(o) for o in ops], nack_rate=0.4)
    await harness.reset()
    await run_cycles(harness, 400)
    await harness.drain()
    core = [op.seq for op in harness.banks[4].executed_core]
    assert len(core) == 40, f"{len(core)} core ops passed T2"
    replays = sum(1 for _, _, op in harness.grant_log if op.requester == CORE) - 40
    dut._log.info(f"core ops executed in order {core == sorted(core)}, {replays} replay grants counted")
    harness.finish()


@cocotb.test()
async def starvation_by_writers(dut):
    """A read held by the slot rule while other requesters keep writing its half."""
    num_req = len(dut.req_valid_i)
    writer = MISS if num_req > MISS else NI_IN

    def stream(op, strb):
        def generate(req, cycle):
            if cycle < 20:
                return None
            return 6, op, 0, req.rng.randrange(4), 0, strb, req.rng.getrandbits(256)

        return generate

    reader_ops = [(25 + 9 * k, 6, READ, 0, 1, 1, 0, 0) for k in range(20)]
    make_ops = [stream(CTRL_WRITE, 0xFF), stream(WRITE, 0xF0), script(reader_ops), stream(FILL, FULL_STRB)]
    make_ops[writer] = stream(FILL if writer == MISS else WRITE, FULL_STRB)
    harness = Harness(dut, seed=3, make_ops=make_ops[:num_req])
    await harness.reset()
    await run_cycles(harness, 400)
    reads = [op for _, _, op in harness.grant_log if op.requester == NI_OUT]
    await harness.drain()
    dut._log.info(f"{len(reads)} reads granted, longest counted wait {harness.max_wait} (bound {harness.bound})")
    assert len(reads) >= 15, "reads starved behind the writers"
    harness.finish()


@cocotb.test()
async def starvation_worst_case(dut):
    """Reads of row 0 from NI-out, each behind older ops of every other requester that write row 0, while
    those requesters keep writing it, core ops are nacked and the scrubber asks in every cycle, so urgent
    checks fall into the waits. The mix is the one the bound's derivation assumes."""
    num_req = len(dut.req_valid_i)
    bank = 5

    def writer(op, strb):
        def generate(req, cycle):
            if cycle < 20:
                return None
            return bank, op, 0, req.rng.randrange(2), 0, strb, req.rng.getrandbits(256)

        return generate

    reader_ops = [(24 + 5 * k, bank, READ, 0, 1, 1, 0, 0) for k in range(600)]
    make_ops = [writer(WRITE, 0xFF), writer(WRITE, FULL_STRB), script(reader_ops), writer(FILL, FULL_STRB)]
    harness = Harness(dut, seed=59, make_ops=make_ops[:num_req], nack_rate=0.5, scrub_interval=0)
    await harness.reset()
    await run_cycles(harness, 3200)
    reads = [op for _, _, op in harness.grant_log if op.requester == NI_OUT]
    await harness.drain()
    dut._log.info(f"{len(reads)} reads granted, longest counted wait {harness.max_wait} (bound {harness.bound}), "
                  f"{harness.scrubs()} scrub checks")
    assert len(reads) >= 300, "reads starved behind the writers"
    harness.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a request in the first cycle after reset."""
    harness = Harness(dut, seed=19, make_ops=random_mix(rng_rate=0.9), nack_rate=0.2, ready_rate=0.6)
    await harness.reset()
    for round_index in range(3):
        await run_cycles(harness, 300 + 97 * round_index)
        await harness.reset(cycles=2 + round_index)
        assert all(r.offer is None for r in harness.requesters)
        await harness.step()
        first = [r.offer for r in harness.requesters if r.offer is not None]
        assert first, "no request offered in the first cycle after reset"
    await run_cycles(harness, 300)
    await harness.drain()
    harness.finish()


@cocotb.test()
async def scrub_yields(dut):
    """Scrub checks asked for every cycle take only cycles with no queue head, under random traffic."""
    harness = Harness(dut, seed=41, make_ops=random_mix(), nack_rate=0.05, ready_rate=0.8, scrub_interval=0)
    await harness.reset()
    await run_cycles(harness, 1500)
    await harness.drain()
    harness.finish()
    assert harness.scrubs() > 500, f"only {harness.scrubs()} scrub checks granted"


@cocotb.test()
async def scrub_passes_under_saturation(dut):
    """Every requester offers an op every cycle to one bank, which moves on every 1,000 cycles, so that
    bank's queues never empty while the others idle. Every scrubber must get each slot within its bound,
    and the passes, which every bank starts together, complete."""
    checks_per_pass = 2 * (SETS // NUM_BANKS) * 16
    passes = int(os.environ.get("XBAR_SCRUB_PASSES", "3"))
    harness = Harness(dut, seed=53, make_ops=moving_hot_bank_mix(1000), nack_rate=0.1, ready_rate=1.0,
                      scrub_interval=8)
    await harness.reset()
    limit = passes * checks_per_pass * 400
    for _ in range(limit):
        await harness.step()
        if min(bank.scrubs for bank in harness.banks) >= passes * checks_per_pass:
            break
    checks = [bank.scrubs for bank in harness.banks]
    longest = max(scrubber.longest for scrubber in harness.scrubbers)
    dut._log.info(f"scrub checks per bank {checks} in {harness.cycle} cycles, {checks_per_pass} to a pass; "
                  f"longest counted wait of a scrub request {longest} (bound {SCRUB_BOUND}), of a non-core head "
                  f"{harness.max_wait} (bound {harness.bound})")
    await harness.drain()
    harness.finish()
    assert min(checks) >= passes * checks_per_pass, f"{min(checks) // checks_per_pass} of {passes} scrub passes completed"


@cocotb.test()
async def bank_throughput(dut):
    """Three requesters each offer one 32-byte access a cycle to random banks; the banks never stall, and
    every bank's scrubber runs at the reset interval."""
    cycles = int(os.environ.get("XBAR_THROUGHPUT_CYCLES", "10000"))
    harness = Harness(dut, seed=2024, make_ops=throughput_mix(), init_cycles=(0, 0),
                      scrub_interval=SCRUB_INTERVAL_RESET)
    await harness.reset()
    start = [r.completed for r in harness.requesters]
    await run_cycles(harness, cycles)
    completed = sum(r.completed - s for r, s in zip(harness.requesters, start))
    offered = 3 * cycles
    figure = 100.0 * completed / offered
    dut._log.info(f"bank throughput: {figure:.1f}% of offered (target 85%) over {cycles} cycles, {completed} of {offered}")
    print(f"bank throughput: {figure:.1f}% of offered (target 85%), {harness.scrubs()} scrub checks")
    assert harness.scrubs() > 0, "no scrub check granted"

    await harness.drain()
    harness.finish()
    assert figure >= 85.0, f"bank throughput {figure:.1f}% is under the 85% target"
