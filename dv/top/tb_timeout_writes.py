"""REMOTE_TIMEOUT written while core remote ops wait for their replies, in either build."""

import math
from dataclasses import dataclass
from itertools import product

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.link_tile import GUARDS
from dv.model.params import ERR_TIMEOUT, OKAY, REQ_NI_OUT, SLVERR

from .env import TILE_ID, user
from .link_env import LinkTest
from .tb_cache_top import DOMAIN
from .tb_late_replies import EXPIRY_LATENCY, LINE_BYTES, LINES, REMOTE_TIMEOUT, LateReplies, Pins
from .tb_spm_top import SpmTest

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


class TimeoutWrites(LateReplies):
    """Late ops checked for the cycle of their answer against the writes of REMOTE_TIMEOUT made while they
    wait. The interface specification (Core port, Ordering) says "The register's current value counts, also
    for an op already waiting, so an op that has waited at least a newly written value completes at once."
    An op therefore expires in the first cycle in which its wait since its address handshake reaches the
    register's value as it stands, and never while the register holds 0. A write takes effect somewhere in its
    APB access, which gives each op an earliest and a latest expiry. Its SLVERR must be shown no earlier than
    the earliest and at most EXPIRY_LATENCY cycles after the latest, not counting cycles in which its channel
    was showing other responses. Ops that expire together are taken as answering one a cycle, so each answer
    first shown on the other channel in that time adds a cycle too."""

    watchdog_cycles = 150000
    request_domains = (DOMAIN, OTHER_DOMAIN)

    async def start_run(self):
        self.pins = Pins(self.env.dut)
        cocotb.start_soon(self.pins.run())
        await super().start_run()
        self.writes = [(self.pins.cycle, self.pins.cycle, self.timeout)]  # (start, end, value)

    async def write_timeout(self, value):
        self.writes.append((*await self.pins.timed(self.set_timeout(value)), value))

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

    # EXPIRY BY THE REGISTER AS IT STANDS

    def value_at(self, cycle):
        return [value for _, end, value in self.writes if end <= cycle][-1]

    def limits_at(self, cycle):
        """Lowest and highest value the register can hold at cycle, 0 counted as never."""
        values = {self.writes[0][2]}
        for start, end, value in self.writes[1:]:
            if end <= cycle:
                values = {value}
            elif start <= cycle:
                values.add(value)
        limits = [value or math.inf for value in values]
        return min(limits), max(limits)

    def expiry(self, issue, latest=False):
        """First cycle in which an op issued at issue has waited the register's value, each write taking effect
        as early as its access allows (or, with latest, as late); None for never."""
        cycle = issue
        while cycle <= self.writes[-1][1]:
            if cycle - issue >= self.limits_at(cycle)[latest]:
                return cycle
            cycle += 1
        value = self.writes[-1][2]
        return max(cycle, issue + value) if value else None

    async def expires(self, op, what=None):
        """A late op's answer: SLVERR, shown from its earliest expiry on and by EXPIRY_LATENCY cycles after its
        latest, cycles in which its channel showed other responses not counted. An answer that has not come
        2,000 cycles after that is a hang, which stops the test. Returns the cycles from issue to answer."""
        what = what or op.name
        pins = self.pins
        issue = await self.issued(op)
        earliest, latest = self.expiry(issue), self.expiry(issue, latest=True)
        assert latest is not None, f"{what}: the test gave it no expiry"
        writes = [(start - issue, value) for start, _, value in self.writes if start >= issue]
        history = (f"REMOTE_TIMEOUT {self.value_at(issue)} at issue, then written (cycles after issue, value) "
                   f"{writes}, so it expires {earliest - issue} to {latest - issue} cycles after issue")
        channel = op.key[0]
        responses = pins.responses[op.key]
        while len(responses) <= op.index:
            if pins.cycle > latest + EXPIRY_LATENCY + pins.busy(channel, latest, pins.cycle + 1) + 2000:
                raise AssertionError(f"{what}: no answer {pins.cycle - issue} cycles after issue; {history}")
            await RisingEdge(self.env.dut.clk_i)
        shown = responses[op.index]
        await self.env.wait_for(op.event, what)
        resp = int(op.event.data.resp)
        other = "ar" if channel == "aw" else "aw"
        ahead = sum(1 for first, _ in pins.shows[other] if latest <= first < shown)
        delay = shown - latest - pins.busy(channel, latest, shown) - ahead
        self.env.log.info("%s answered %d cycles after issue; %s", what, shown - issue, history)
        if resp != SLVERR:
            self.problems.append(f"{what} answered {resp}, not SLVERR")
        if shown < earliest:
            self.problems.append(f"{what} answered {shown - issue} cycles after issue, before its expiry; {history}")
        if delay > EXPIRY_LATENCY:
            self.problems.append(f"{what} answered {shown - issue} cycles after issue, {delay} cycles after its "
                                 f"latest expiry with its channel free, more than {EXPIRY_LATENCY}; {history}")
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
        at its expiry and be logged at its address with requester 2, the own tile and its domain."""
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


# LOWERED BELOW WHAT WAS WAITED


class LoweredBelowWaited(TimeoutWrites):
    """A 32-byte store, REMOTE_TIMEOUT lowered from 1,976 to 53 1,100 cycles after its handshake, and a
    privileged load of another domain, 1,419 lowered to 77 after 1,273 cycles, neither ever answered. Then a
    store with 600, written to 0 after 100 cycles and to 200 after 1,500. Each has waited more than the new
    value when it is written, so it must answer SLVERR at once, within EXPIRY_LATENCY of the write (the last
    not at 600, while the register holds 0), and be logged as a TIMEOUT of its own domain. The lines then
    take new remote ops."""

    async def body(self):
        await self.start_run()
        self.set_late(range(3))
        await self.scripted(0, True, 1976, [(1100, 53)])
        await self.scripted(1, False, 1419, [(1273, 77)], ident=1, domain=OTHER_DOMAIN, privileged=True)
        await self.scripted(2, True, 600, [(100, 0), (1500, 200)], ident=2)
        await self.takes_new_ops(range(3))
        await self.finish()


# LOWERED ABOVE WHAT WAS WAITED, AND RAISED


class ChangedAheadOfWait(TimeoutWrites):
    """Late loads and stores whose replies never come, with REMOTE_TIMEOUT written to values above what they have
    waited, one op each: lowered from 1,500 to 600 after 200 cycles (a load and a store), raised from 300 to 900
    after 150 and from 300 to 1,200 after 250, and raised from 400 to 1,000 after 100 and then lowered to 700 after
    500 (a load and a store). Each must answer SLVERR when it has waited the last value written, neither at the
    old value nor at an intermediate one, and be logged. The lines then take new remote ops."""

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
        await self.finish()


# WRITTEN TO ZERO


class ZeroWhileWaiting(TimeoutWrites):
    """Stores and loads wait with REMOTE_TIMEOUT at 600 until it is written to 0 after 100 cycles, and their
    replies are sent 350 or 1,600 cycles after issue. The interface specification (Core port, Ordering) says
    "The register's current value counts, also for an op already waiting", and at 0 an op never times out, so
    none times out at 600. Each completes with OKAY and its data once its reply is sent, not earlier, and no
    TIMEOUT is logged."""

    async def body(self):
        await self.start_run()

        # the peer holds each reply, which the model expects in time
        self.env.model.late_lines = set()
        for line, (after, store) in enumerate(product((350, 1600), (True, False))):
            self.peer.late_lines = {self.line_addr(line) // LINE_BYTES}
            await self.write_timeout(600)
            op = self.issue(line, store, line)
            issue = await self.issued(op)
            await self.wait_until(issue + 100)
            await self.write_timeout(0)
            release = issue + after
            await self.wait_until(release)
            self.peer.release(list(self.peer.held))
            shown = await self.shown(op, release + 2000)
            if shown is None:
                raise AssertionError(f"{op.name}: no answer 2,000 cycles after its reply was sent")
            if shown < release:
                self.problems.append(f"{op.name} answered {shown - issue} cycles after issue, before its reply was "
                                     f"sent at {after}, with REMOTE_TIMEOUT 0 since 100")
            await self.completes(op)
        await self.takes_new_ops(range(4))
        await self.finish()


# SEVERAL GUARDS


class SeveralGuards(TimeoutWrites):
    """Four late ops, loads and stores, on four lines issued 150 cycles apart, so that each holds a guard of
    its own, with REMOTE_TIMEOUT written to 1,200, 400, 2,000 and 700 before their issues. While all wait it
    is lowered to 300, below what the first three have waited and above the fourth, and 200 cycles later
    raised to 2,500. No reply ever comes. The first three must answer SLVERR at once and the fourth when it
    has waited 300, before the raise. The lines then take new remote ops."""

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
        await self.finish()


# RANDOM


class RandomWrites(TimeoutWrites):
    """Rounds of one to four ops at once on distinct lines, loads and stores, of which about two in three are
    late, with B and R backpressure. REMOTE_TIMEOUT is written before some issues and once or twice while the
    ops wait, at random: below what a waiting op has waited (unless below_waited is False), raised, or
    anywhere from 150 to 1,500. Late ops must answer SLVERR at their expiry by the register as it stands and
    ops in time OKAY with their data. After each round the late replies are dropped or sent as stale replies. The lines then take new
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
        await self.finish()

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
