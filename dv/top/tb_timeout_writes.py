"""REMOTE_TIMEOUT written while core remote ops wait for their replies, in either build."""

from collections import defaultdict
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.link_tile import GUARDS
from dv.model.params import ERR_TIMEOUT, OKAY, REQ_NI_OUT, SLVERR

from .env import TILE_ID, user
from .link_env import LinkTest
from .tb_cache_top import DOMAIN
from .tb_late_replies import LINE_BYTES, LINES, PEER_TILE, REMOTE_TIMEOUT, LateReplies
from .tb_spm_top import SpmTest

# Cycles from an op's expiry to its response at the pins, the request's way out included
SLACK = 40
OTHER_DOMAIN = 9  # of privileged accesses to the peer's region, which domain 3 owns
MAX_LOST = 12  # replies dropped in a random run, well below a guard's generations
LOWEST_RANDOM = 150  # far above what an op in time waits, so that no write can time it out
HIGHEST_RANDOM = 1800


@dataclass
class Op:
    line: int
    store: bool
    ident: int
    addr: int
    domain: int
    index: int  # among the address handshakes of its channel and ID
    event: object = None
    data: bytes = None

    @property
    def key(self):
        return ("aw" if self.store else "ar", self.ident)

    @property
    def name(self):
        return f"{'store' if self.store else 'load'} id {self.ident} at {self.addr:#x}"


class Pins:
    """Cycles of the core port's address handshakes and the first cycle that each response is shown, per
    channel and ID, counted on the tile clock."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.addresses = defaultdict(list)
        self.responses = defaultdict(list)
        self.showing = {"aw": False, "ar": False}

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not int(dut.rst_ni.value):
                self.showing = {"aw": False, "ar": False}
                continue
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.addresses["aw", int(dut.s_axi_awid.value)].append(self.cycle)
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                self.addresses["ar", int(dut.s_axi_arid.value)].append(self.cycle)
            self._response("aw", dut.s_axi_bvalid, dut.s_axi_bready, dut.s_axi_bid, None)
            self._response("ar", dut.s_axi_rvalid, dut.s_axi_rready, dut.s_axi_rid, dut.s_axi_rlast)

    def _response(self, channel, valid, ready, ident, last):
        if not int(valid.value):
            return
        if not self.showing[channel]:
            self.responses[channel, int(ident.value)].append(self.cycle)
            self.showing[channel] = True
        if int(ready.value) and (last is None or int(last.value)):
            self.showing[channel] = False


class TimeoutWrites(LateReplies):
    """Late ops checked for the cycle of their answer against the writes of REMOTE_TIMEOUT made while they
    wait. The interface specification (Core port, Ordering) does not say whether the value at an op's issue or
    the register as it stands counts for an op in flight, so an op must answer no earlier than the earlier and
    no later than the later of its expiries under the two readings. Each write may take effect anywhere in its
    APB access, and SLACK covers the op's way out and its answer's way back."""

    watchdog_cycles = 150000
    request_domains = (DOMAIN, OTHER_DOMAIN)

    async def start_run(self):
        self.pins = Pins(self.env.dut)
        cocotb.start_soon(self.pins.run())
        await super().start_run()
        self.writes = [(self.pins.cycle, self.pins.cycle, self.timeout)]  # (start, end, value)
        self.readings = defaultdict(int)

    async def write_timeout(self, value):
        start = self.pins.cycle
        await self.set_timeout(value)
        self.writes.append((start, self.pins.cycle, value))

    async def wait_until(self, cycle):
        while self.pins.cycle < cycle:
            await RisingEdge(self.env.dut.clk_i)

    # OPS

    def issue(self, line, store, ident, domain=DOMAIN, privileged=False):
        env = self.env
        addr = self.line_addr(line) + 32 * self.rng.randrange(2)
        op = Op(line, store, ident, addr, domain, 0)
        op.index = len(self.pins.addresses[op.key])
        if store:
            op.data = bytes(self.rng.randrange(256) for _ in range(32))
            op.event = env.axi.init_write(addr, op.data, awid=ident, user=user(domain, privileged))
        else:
            op.event = env.axi.init_read(addr, 32, arid=ident, user=user(domain, privileged))
        env.log.info("%s issued", op.name)
        return op

    async def issued(self, op):
        """Cycle of the op's address handshake, once it has come."""
        handshakes = self.pins.addresses[op.key]
        for _ in range(2000):
            if len(handshakes) > op.index:
                return handshakes[op.index]
            await RisingEdge(self.env.dut.clk_i)
        raise AssertionError(f"{op.name}: no address handshake")

    async def shown(self, op, deadline):
        """Cycle the op's response was first shown, or None when it has not come by deadline."""
        responses = self.pins.responses[op.key]
        while len(responses) <= op.index and self.pins.cycle <= deadline:
            await RisingEdge(self.env.dut.clk_i)
        return responses[op.index] if len(responses) > op.index else None

    # EXPIRY UNDER BOTH READINGS

    def value_at(self, cycle):
        return [value for _, end, value in self.writes if end <= cycle][-1]

    def expiry_by_register(self, issue, edge):
        """Cycle at which an op issued at issue has waited the register's value as it stands, each write
        taking effect at its start (edge 0) or end (edge 1); None for never."""
        value = self.value_at(issue)
        since = issue
        for write in self.writes:
            if write[1] <= issue:
                continue
            change = write[edge]
            if value and max(since, issue + value) < change:
                return max(since, issue + value)
            since, value = change, write[2]
        return max(since, issue + value) if value else None

    def expiries(self, issue):
        """(by the value at issue, by the register at the start of each write, at its end)."""
        at_issue = self.value_at(issue)
        return (issue + at_issue if at_issue else None, self.expiry_by_register(issue, 0),
                self.expiry_by_register(issue, 1))

    def bounds(self, issue):
        """Earliest and latest cycle of expiry over the readings, None for never."""
        expiries = self.expiries(issue)
        finite = [cycle for cycle in expiries if cycle is not None]
        return (min(finite) if finite else None), (None if None in expiries else max(expiries))

    def note_reading(self, issue, shown):
        """Which reading the answer fits, logged for the record and never checked."""
        by_issue, *by_register = self.expiries(issue)
        fits = []
        if by_issue is not None and by_issue <= shown <= by_issue + SLACK:
            fits.append("value at issue")
        if any(cycle is not None and cycle <= shown <= cycle + SLACK for cycle in by_register):
            fits.append("register as it stands")
        label = " and ".join(fits) or "neither"
        self.readings[label] += 1
        return label

    async def expires(self, op, what=None):
        """A late op's answer: SLVERR between its bounds. An answer that has not come by the later bound is a
        hang, which stops the test. Returns the cycles from issue to answer."""
        what = what or op.name
        issue = await self.issued(op)
        lower, upper = self.bounds(issue)
        assert upper is not None, f"{what}: the test gave it no bound"
        shown = await self.shown(op, upper + SLACK)
        writes = [(start - issue, value) for start, _, value in self.writes if start >= issue]
        if shown is None:
            raise AssertionError(
                f"{what}: no answer {upper + SLACK - issue} cycles after issue; REMOTE_TIMEOUT at issue "
                f"{self.value_at(issue)}, then written (cycles after issue, value) {writes}, so it must expire by "
                f"{upper - issue} cycles after issue under either reading")
        await self.env.wait_for(op.event, what)
        resp = int(op.event.data.resp)
        reading = self.note_reading(issue, shown)
        self.env.log.info("%s answered %d cycles after issue, bounds %d to %d, fits %s", what, shown - issue,
                          lower - issue, upper - issue, reading)
        if resp != SLVERR:
            self.problems.append(f"{what} answered {resp}, not SLVERR")
        if shown < lower:
            self.problems.append(f"{what} answered {shown - issue} cycles after issue, before its earliest "
                                 f"expiry {lower - issue}; writes (cycles after issue, value) {writes}")
        return shown - issue

    async def completes(self, op, what=None):
        """An op in time: OKAY, which the scoreboard checks against the model with its data."""
        what = what or op.name
        await self.env.wait_for(op.event, what)
        if int(op.event.data.resp) != OKAY:
            self.problems.append(f"{what} answered {int(op.event.data.resp)}")

    # DIRECTED STEPS

    async def scripted(self, line, store, old, steps, ident=0, domain=DOMAIN, privileged=False):
        """A late op to line issued with REMOTE_TIMEOUT at old, which is written at each (cycles after the
        address handshake, value) of steps while the op waits. Its reply never comes. The op must time out
        within its bounds and be logged at its address with requester 2, the own tile and its domain."""
        await self.write_timeout(old)
        op = self.issue(line, store, ident, domain, privileged)
        issue = await self.issued(op)
        for after, value in steps:
            await self.wait_until(issue + after)
            await self.write_timeout(value)
        await self.expires(op, f"{op.name}, REMOTE_TIMEOUT {old} then {steps}")
        await self.logged_timeout(op)
        self.peer.drop(list(self.peer.held))
        return op

    async def logged_timeout(self, op):
        """The TIMEOUT entry of the op, which the test alone has made since the class was last cleared: at the
        access's address with source {requester 2, own tile, access's domain}. The class is cleared again."""
        regs = self.env.regs
        errors = self.env.model.errors
        status = await regs.read(reg.ERR_STATUS, check=False)
        addr = await regs.read(reg.err_addr_lo(ERR_TIMEOUT), check=False)
        addr |= await regs.read(reg.err_addr_hi(ERR_TIMEOUT), check=False) << 32
        source = await regs.read(reg.err_source(ERR_TIMEOUT), check=False)
        count = await regs.read(reg.err_count(ERR_TIMEOUT), check=False)
        expected = (REQ_NI_OUT << 11) | (TILE_ID << 4) | op.domain
        if not status >> ERR_TIMEOUT & 1:
            self.problems.append(f"{op.name}: ERR_STATUS {status:#x} has no TIMEOUT bit")
        elif addr != op.addr or source != expected:
            self.problems.append(f"{op.name}: TIMEOUT logged at {addr:#x} with source {source:#x}, expected "
                                 f"{op.addr:#x} and {expected:#x}")
        if count != errors.count[ERR_TIMEOUT]:
            self.problems.append(f"{op.name}: TIMEOUT counted {count}, model {errors.count[ERR_TIMEOUT]}")
        first = errors.first[ERR_TIMEOUT]
        assert first is not None and (first.addr, first.source) == (op.addr, expected), "model disagrees"
        await regs.write(reg.ERR_STATUS, 1 << ERR_TIMEOUT)

    async def takes_new_ops(self, lines):
        """Every line given takes new remote ops, loads and stores, one at a time and then one on each guard at
        once, all in time with their data."""
        self.set_late(())
        await self.write_timeout(REMOTE_TIMEOUT)
        for index, line in enumerate(lines):
            for store in (True, False):
                assert await self.checked_op(line, store, ident=index % 8) == "prompt", f"line {line}"
        assert await self.round([guard % 2 == 0 for guard in range(GUARDS)]) == "prompt"

    async def end(self):
        self.env.log.info("answers by reading: %s", dict(self.readings))
        await self.finish()


# LOWERED BELOW WHAT WAS WAITED


class LoweredBelowWaited(TimeoutWrites):
    """A 32-byte store, REMOTE_TIMEOUT lowered from 1,976 to 53 1,100 cycles after its handshake, and a
    privileged load of another domain, 1,419 lowered to 77 after 1,273 cycles, neither ever answered. Then a
    store with 600, written to 0 after 100 cycles and to 200 after 1,500. Each must answer SLVERR by its old
    timeout (or, for the last, by the write of 200) and be logged as a TIMEOUT of its own domain. The lines
    then take new remote ops."""

    async def body(self):
        await self.start_run()
        self.set_late(range(3))
        await self.scripted(0, True, 1976, [(1100, 53)])
        await self.scripted(1, False, 1419, [(1273, 77)], ident=1, domain=OTHER_DOMAIN, privileged=True)
        await self.scripted(2, True, 600, [(100, 0), (1500, 200)], ident=2)
        await self.takes_new_ops(range(3))
        await self.end()


# LOWERED ABOVE WHAT WAS WAITED, AND RAISED


class ChangedAheadOfWait(TimeoutWrites):
    """Late loads and stores whose replies never come, with REMOTE_TIMEOUT written to values above what they have
    waited, one op each: lowered from 1,500 to 600 after 200 cycles (a load and a store), raised from 300 to 900
    after 150 and from 300 to 1,200 after 250, and raised from 400 to 1,000 after 100 and then lowered to 700 after
    500 (a load and a store). Each must answer SLVERR within its bounds (for a single write, between the old and the
    new value) and be logged. The lines then take new remote ops."""

    async def body(self):
        await self.start_run()
        self.set_late(range(LINES))
        await self.scripted(0, False, 1500, [(200, 600)])
        await self.scripted(1, True, 1500, [(200, 600)], ident=1)
        await self.scripted(2, True, 300, [(150, 900)], ident=2)
        await self.scripted(3, False, 300, [(250, 1200)], ident=3, domain=OTHER_DOMAIN, privileged=True)
        await self.scripted(4, True, 400, [(100, 1000), (500, 700)], ident=4)
        await self.scripted(5, False, 400, [(100, 1000), (500, 700)], ident=5)
        await self.takes_new_ops(range(6))
        await self.end()


# WRITTEN TO ZERO


class ZeroWhileWaiting(TimeoutWrites):
    """A store and a load wait with REMOTE_TIMEOUT at 600 until it is written to 0 after 100 cycles. A reply
    sent 350 cycles after issue, before either reading could time the op out, completes it with OKAY, not
    earlier, and with its data. Then a store and a load whose replies are sent 1,600 cycles after issue: under
    the register as it stands the op never times out and the reply completes it, under the value at issue it
    answers SLVERR at 600 and the reply is stale. Either is accepted, each only with its own timing, and the
    model is told the outcome. No TIMEOUT is logged for the first two."""

    async def body(self):
        await self.start_run()
        env = self.env
        for index, store in enumerate((True, False)):
            # the peer holds the reply, which the model expects in time
            env.model.late_lines = set()
            self.peer.late_lines = {self.line_addr(index) // LINE_BYTES}
            op, issue = await self.zeroed(index, store, index)
            release = issue + 350
            await self.wait_until(release)
            self.peer.release(list(self.peer.held))
            shown = await self.shown(op, release + 2000)
            if shown is None:
                raise AssertionError(f"{op.name}: no answer 2,000 cycles after its reply was sent")
            await self.completes(op)
            if shown < release:
                self.problems.append(f"{op.name} answered {release - shown} cycles before its reply was sent")
        for index, store in enumerate((True, False)):
            await self.zeroed_late(2 + index, store, 2 + index)
        await self.takes_new_ops(range(4))
        await self.end()

    async def zeroed(self, line, store, ident):
        await self.write_timeout(600)
        op = self.issue(line, store, ident)
        issue = await self.issued(op)
        await self.wait_until(issue + 100)
        await self.write_timeout(0)
        return op, issue

    async def zeroed_late(self, line, store, ident):
        """The op and its late reply unseen by the scoreboard, checked here and handed to the model."""
        env = self.env
        self.set_late([line])
        expected = bytes(self.image.get(self.line_addr(line) + offset, 0) for offset in range(LINE_BYTES))
        scoreboard, env.monitor.scoreboard = env.monitor.scoreboard, None
        requests = len(self.peer.requests)
        op, issue = await self.zeroed(line, store, ident)
        while len(self.peer.requests) == requests:
            await RisingEdge(env.dut.clk_i)
        self.racing = self.peer.requests[-1].core_tag
        release = issue + 1600
        shown = await self.shown(op, release)
        self.peer.release(list(self.peer.held))
        shown = shown or await self.shown(op, release + 2000)
        if shown is None:
            raise AssertionError(f"{op.name}: no answer 2,000 cycles after its reply was sent")
        await env.wait_for(op.event, op.name)
        await self.quiet()
        env.monitor.scoreboard = scoreboard
        self.racing = None
        resp = int(op.event.data.resp)
        after = shown - issue
        timed_out = shown < release
        if timed_out and (resp != SLVERR or not 600 <= after <= 600 + SLACK):
            self.problems.append(f"{op.name} answered {resp} {after} cycles after issue, before its reply")
        if not timed_out and resp != OKAY:
            self.problems.append(f"{op.name} answered {resp} after its reply")
        offset = op.addr % LINE_BYTES
        if not timed_out and not store and op.event.data.data != expected[offset : offset + 32]:
            self.problems.append(f"{op.name} read {op.event.data.data.hex()}")
        self.readings["value at issue" if timed_out else "register as it stands"] += 1
        env.log.info("%s with REMOTE_TIMEOUT written to 0: %s after %d cycles", op.name, resp, after)
        env.model.reply_met_timeout(op.addr, PEER_TILE, DOMAIN, timed_out, op.data)


# SEVERAL GUARDS


class SeveralGuards(TimeoutWrites):
    """Four late ops, loads and stores, on four lines issued 150 cycles apart, so that each holds a guard of
    its own, with REMOTE_TIMEOUT written to 1,200, 400, 2,000 and 700 before their issues. While all wait it
    is lowered to 300, below what the first three have waited and above the fourth, and 200 cycles later
    raised to 2,500. No reply ever comes. Each op must answer SLVERR within its own bounds. The lines then take
    new remote ops."""

    async def body(self):
        await self.start_run()
        self.set_late(range(GUARDS))
        ops = []
        for guard, value in enumerate((1200, 400, 2000, 700)):
            await self.write_timeout(value)
            ops.append(self.issue(guard, guard % 2 == 0, guard))
            await self.issued(ops[-1])
            await ClockCycles(self.env.dut.clk_i, 150)
        await ClockCycles(self.env.dut.clk_i, 50)
        await self.write_timeout(300)
        await ClockCycles(self.env.dut.clk_i, 200)
        await self.write_timeout(2500)
        for op in ops:
            await self.expires(op)
        self.peer.drop(list(self.peer.held))
        await self.takes_new_ops(range(GUARDS))
        await self.end()


# RANDOM


class RandomWrites(TimeoutWrites):
    """Rounds of one to four ops at once on distinct lines, loads and stores, of which about two in three are
    late, with B and R backpressure. REMOTE_TIMEOUT is written before some issues and once or twice while the
    ops wait, at random: below what a waiting op has waited (unless below_waited is False), raised, or
    anywhere from 150 to 1,500. Late ops must answer SLVERR within their bounds and ops in time OKAY with their
    data. After each round the late replies are dropped or sent as stale replies. The lines then take new
    remote ops."""

    rounds = 10
    below_waited = True

    async def body(self):
        await self.start_run()
        self.env.backpressure(0.3)
        lost = 0
        for _ in range(self.rounds):
            await self.random_round()
            if self.rng.random() < 0.5 and lost + len(self.peer.held) <= MAX_LOST:
                lost += len(self.peer.held)
                self.peer.drop(list(self.peer.held))
            else:
                await self.release_quietly(self.peer.held)
        self.env.log.info("%d replies lost", lost)
        await self.takes_new_ops(range(LINES))
        await self.end()

    async def random_round(self):
        rng = self.rng
        clock = self.env.dut.clk_i
        lines = rng.sample(range(LINES), rng.randint(1, GUARDS))
        late = [line for line in lines if rng.random() < 0.67]
        self.set_late(late)
        ops = []
        for ident, line in enumerate(lines):
            if rng.random() < 0.5:
                await self.write_timeout(self.random_value(ops, late))
            ops.append(self.issue(line, rng.random() < 0.5, ident))
            await self.issued(ops[-1])
            await ClockCycles(clock, rng.randint(10, 250))
        for _ in range(rng.randint(1, 2)):
            await self.write_timeout(self.random_value(ops, late))
            await ClockCycles(clock, rng.randint(10, 300))
        for op in ops:
            if op.line in late:
                await self.expires(op)
            else:
                await self.completes(op)
        await self.quiet()

    def random_value(self, ops, late):
        """A value for the register, never below 150, so that no op in time can time out, nor below what a
        waiting late op has waited unless below_waited is set."""
        rng = self.rng
        waited = [self.pins.cycle - self.pins.addresses[op.key][op.index] for op in ops
                  if op.line in late and len(self.pins.responses[op.key]) <= op.index]
        above = max([*waited, LOWEST_RANDOM - 10]) + 10
        choice = rng.random()
        if self.below_waited and above > LOWEST_RANDOM + 10 and choice < 0.4:
            return rng.randint(LOWEST_RANDOM, above - 20)
        raised = max(above, self.timeout + 10)
        if choice < 0.7 and raised <= HIGHEST_RANDOM:
            return rng.randint(raised, HIGHEST_RANDOM)
        return rng.randint(LOWEST_RANDOM if self.below_waited else above, max(above, 1500))


class RandomWritesAhead(RandomWrites):
    """RandomWrites with every write above what the late ops have waited."""

    below_waited = False


# CACHE BUILD


@pyuvm.test()
class CacheTimeoutLoweredBelowWaited(LinkTest, LoweredBelowWaited):
    """LoweredBelowWaited on another tile's window."""


@pyuvm.test()
class CacheTimeoutChangedAheadOfWait(LinkTest, ChangedAheadOfWait):
    """ChangedAheadOfWait on another tile's window."""


@pyuvm.test()
class CacheTimeoutZeroWhileWaiting(LinkTest, ZeroWhileWaiting):
    """ZeroWhileWaiting on another tile's window."""


@pyuvm.test()
class CacheTimeoutWritesSeveralGuards(LinkTest, SeveralGuards):
    """SeveralGuards on another tile's window."""


@pyuvm.test()
class CacheTimeoutWritesRandom(LinkTest, RandomWrites):
    """RandomWrites on another tile's window."""


@pyuvm.test()
class CacheTimeoutWritesAheadRandom(LinkTest, RandomWritesAhead):
    """RandomWritesAhead on another tile's window."""


# SPM BUILD


@pyuvm.test()
class SpmTimeoutLoweredBelowWaited(SpmTest, LoweredBelowWaited):
    """LoweredBelowWaited on another tile's window."""


@pyuvm.test()
class SpmTimeoutChangedAheadOfWait(SpmTest, ChangedAheadOfWait):
    """ChangedAheadOfWait on another tile's window."""


@pyuvm.test()
class SpmTimeoutZeroWhileWaiting(SpmTest, ZeroWhileWaiting):
    """ZeroWhileWaiting on another tile's window."""


@pyuvm.test()
class SpmTimeoutWritesSeveralGuards(SpmTest, SeveralGuards):
    """SeveralGuards on DRAM through the memory tile."""

    dram = True


@pyuvm.test()
class SpmDramTimeoutWritesRandom(SpmTest, RandomWrites):
    """RandomWrites on DRAM through the memory tile."""

    dram = True


@pyuvm.test()
class SpmDramTimeoutWritesAheadRandom(SpmTest, RandomWritesAhead):
    """RandomWritesAhead on DRAM through the memory tile."""

    dram = True
