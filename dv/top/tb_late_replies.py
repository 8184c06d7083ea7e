"""Core remote op replies that come late, out of order, twice or never, in either build."""

import random
from collections import defaultdict

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import registers as reg
from dv.model.link_tile import GUARD_GENERATIONS, GUARDS
from dv.model.params import ERR_LOCAL_ACCESS, ERR_STALE_REPLY, ERR_TIMEOUT, KIND_NONCACHEABLE, OKAY, SLVERR
from dv.model.tile import Region
from dv.net.memory_tile import MemoryTile
from dv.net.packet import OP_ACK, OP_RDATA, tile_of

from .env import TILE_ID, window
from .link_env import LinkTest
from .tb_cache_top import DOMAIN, CoreTest
from .tb_spm_top import SpmTest

PEER_TILE = 13
REGION_INDEX = 30
REMOTE_TIMEOUT = 100
# A reply in time waits this long at the peer, so that stale replies released meanwhile overtake it
PROMPT_DELAY = 30
# Cycles from a remote op's expiry to its SLVERR at the pins, as plain timeouts answer REMOTE_TIMEOUT plus this
# many cycles after their address handshake
EXPIRY_LATENCY = 4
INCARNATION = 0x21
DRAM_BASE = 0x1000_0000
LINE_BYTES = 64
LINES = 8
LOGGED = ((ERR_TIMEOUT, "TIMEOUT"), (ERR_STALE_REPLY, "STALE_REPLY"), (ERR_LOCAL_ACCESS, "LOCAL_ACCESS"))


class ScriptedPeer(MemoryTile):
    """Destination of the core remote ops: another tile's window (cache build) or the memory tile named in
    MEMORY_TILE (spm build). It carries out each READ and WRITE on arrival from its byte store, holds the
    reply of a request to a line in late_lines until the test releases or drops it, and sends any other
    reply PROMPT_DELAY cycles after its request. Each core request is shown to the model."""

    def __init__(self, dram, model, log):
        super().__init__(latency=PROMPT_DELAY, log=log)
        self.dram = dram
        self.model = model
        self.late_lines = set()
        self.held = []  # (request, reply flits)
        self.requests = []

    def _allowed(self, header, write):
        if self.dram:
            return super()._allowed(header, write)
        return tile_of(header.target) == self.tile

    def receive(self, packet, cycle):
        header = packet.header
        if header.core:
            self.requests.append(header)
            self.model.note_request(header)
        super().receive(packet, cycle)

    def _reply(self, cycle, reply, request, failed, payload=None):
        super()._reply(cycle, reply, request, failed, payload)
        if request.target // LINE_BYTES in self.late_lines:
            _, flits = self.outbox.pop()
            self.held.append((request, flits))

    def release(self, entries, copies=1):
        """Send held replies now, in the order given, each copies times."""
        for entry in entries:
            self.held.remove(entry)
            self.outbox += [(0, entry[1])] * copies

    def drop(self, entries):
        for entry in entries:
            self.held.remove(entry)


class Pins:
    """Cycles of the core port's address handshakes and the first cycle that each response is shown, per
    channel and ID, the cycles each channel spent showing a response and the first and last cycle of each APB
    write, counted on the tile clock."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.addresses = defaultdict(list)
        self.responses = defaultdict(list)
        self.showing = {"aw": False, "ar": False}
        self.shows = {"aw": [], "ar": []}  # (first cycle, last cycle) of each response
        self.register_writes = []  # (first cycle, last cycle)
        self.setup = None

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not int(dut.rst_ni.value):
                self.showing = {"aw": False, "ar": False}
                self.setup = None
                continue
            if int(dut.apb_psel.value) and int(dut.apb_pwrite.value):
                self.setup = self.cycle if self.setup is None else self.setup
                if int(dut.apb_penable.value) and int(dut.apb_pready.value):
                    self.register_writes.append((self.setup, self.cycle))
                    self.setup = None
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
            self.shows[channel].append((self.cycle, None))
            self.showing[channel] = True
        if int(ready.value) and (last is None or int(last.value)):
            self.shows[channel][-1] = (self.shows[channel][-1][0], self.cycle)
            self.showing[channel] = False

    async def timed(self, write):
        """First and last cycle of the APB access that the write coroutine makes."""
        count = len(self.register_writes)
        await write
        while len(self.register_writes) == count:
            await RisingEdge(self.dut.clk_i)
        return self.register_writes[-1]

    def busy(self, channel, start, end):
        """Cycles from start up to end in which the channel showed a response that was first shown before end."""
        cycles = 0
        for first, last in self.shows[channel]:
            if first < end:
                last = end - 1 if last is None else min(last, end - 1)
                cycles += max(0, last - max(first, start) + 1)
        return cycles


class LateReplies(CoreTest):
    """Ops of 32 bytes to eight lines of one destination, loads and stores, each answer checked by the
    scoreboard against the model and by its time: a late op answers SLVERR no earlier than REMOTE_TIMEOUT, an
    op in time OKAY no earlier than its reply, a refused op at once. The error log and the destination's bytes
    are compared with the model at the end."""

    dram = False
    watchdog_cycles = 300000
    first_request = 0  # requests from here on carry the incarnation of the last reset
    racing = None  # core tag of an op whose reply meets its timeout, which the model does not see
    request_domains = (DOMAIN,)  # domains of the core accesses, which their requests carry

    async def start_run(self):
        env = self.env
        await env.reset()
        self.rng = random.Random(env.seed + 83)
        self.problems = []
        model = env.model
        model.core_replies = True
        self.peer = ScriptedPeer(self.dram, model, env.log)
        env.network.attach_model(PEER_TILE, self.peer)
        if self.dram:
            self.base = DRAM_BASE + 0x4000
        else:
            self.base = window(PEER_TILE) + 0x4000
            model.served_tiles.add(PEER_TILE)
        self.image = model.remote_image(self.base)
        for line in range(LINES):
            data = bytes(self.rng.randrange(256) for _ in range(LINE_BYTES))
            self.peer.write(self.line_addr(line), data)
            self.image.update((self.line_addr(line) + offset, value) for offset, value in enumerate(data))
        env.network.on_delivered.append(self.delivered)
        await self.program(INCARNATION, REMOTE_TIMEOUT)

    async def program(self, incarnation, timeout):
        regs = self.env.regs
        await regs.write(reg.INCARNATION, incarnation)
        await regs.write(reg.REMOTE_TIMEOUT, timeout)
        self.timeout = timeout
        if self.dram:
            await regs.write(reg.MEMORY_TILE, PEER_TILE)
            region = Region(1, KIND_NONCACHEABLE, 20, DRAM_BASE, 0, DOMAIN, 1, 1, 0, 0)
        else:
            region = Region(1, KIND_NONCACHEABLE, 32, window(PEER_TILE), 0, DOMAIN, 1, 1, 0, 0)
        await regs.program(REGION_INDEX, region)
        await regs.commit(REGION_INDEX)

    async def set_timeout(self, timeout):
        await self.env.regs.write(reg.REMOTE_TIMEOUT, timeout)
        self.timeout = timeout

    def line_addr(self, line):
        return self.base + LINE_BYTES * line

    def set_late(self, lines):
        numbers = {self.line_addr(line) // LINE_BYTES for line in lines}
        self.env.model.late_lines = set(numbers)
        self.peer.late_lines = set(numbers)

    def delivered(self, packet):
        header = packet.header
        if packet.dest == TILE_ID and header.core and header.opcode in (OP_ACK, OP_RDATA):
            if header.core_tag != self.racing:
                self.env.model.receive(header)

    # OPS

    async def op(self, line, store, ident=0):
        """One 32-byte load or store to a row of a line: (response, cycles from issue to answer)."""
        addr = self.line_addr(line) + 32 * self.rng.randrange(2)
        start = self.env.monitor.cycle
        if store:
            answer = await self.write(addr, bytes(self.rng.randrange(256) for _ in range(32)), ident=ident)
        else:
            answer = await self.read(addr, 32, ident=ident)
        return answer.resp, self.env.monitor.cycle - start

    async def checked_op(self, line, store, ident=0, release=()):
        """An op checked for its time against the model's outcome; replies in release are sent once its
        request has reached the peer, so they arrive while it waits. Returns the outcome."""
        model = self.env.model
        sent, refused = model.late_sent, model.late_refused
        requests = len(self.peer.requests)
        task = cocotb.start_soon(self.op(line, store, ident))
        if release:
            for _ in range(2000):
                if len(self.peer.requests) > requests or task.done():
                    break
                await RisingEdge(self.env.dut.clk_i)
            self.peer.release(release)
        resp, cycles = await task
        outcome = "late" if model.late_sent > sent else "refused" if model.late_refused > refused else "prompt"
        self.check_time(outcome, resp, cycles, f"{'store' if store else 'load'} to line {line}")
        return outcome

    async def late_start(self, count):
        """The run set up, then late ops to line 0; returns their held replies, shuffled."""
        await self.start_run()
        self.set_late([0])
        await self.late_ops(0, count)
        held = list(self.peer.held)
        self.rng.shuffle(held)
        return held

    async def late_ops(self, line, count):
        """Ops to a late line, one at a time, loads and stores, each timing out."""
        for index in range(count):
            outcome = await self.checked_op(line, self.rng.random() < 0.5, ident=index % 8)
            assert outcome == "late", f"late op {index} to line {line}: {outcome}"

    def check_time(self, outcome, resp, cycles, what):
        if outcome == "late" and cycles < self.timeout:
            self.problems.append(f"{what} answered {resp} after {cycles} cycles, before REMOTE_TIMEOUT {self.timeout}")
        if outcome == "prompt" and cycles < PROMPT_DELAY:
            self.problems.append(f"{what} answered {resp} after {cycles} cycles, before its reply left the peer")
        if outcome == "refused" and self.timeout and cycles >= self.timeout:
            self.problems.append(f"{what} refused after {cycles} cycles, not at once")

    async def round(self, stores):
        """Four ops at once, op i to line i, so that op i takes guard i; returns their one outcome."""
        model = self.env.model
        sent, refused = model.late_sent, model.late_refused
        tasks = []
        for guard in range(GUARDS):
            tasks.append(cocotb.start_soon(self.op(guard, stores[guard], ident=guard)))
            await ClockCycles(self.env.dut.clk_i, 3)
        results = [await task for task in tasks]
        counts = (model.late_sent - sent, model.late_refused - refused)
        outcome = {(GUARDS, 0): "late", (0, GUARDS): "refused", (0, 0): "prompt"}.get(counts)
        if outcome is None:
            raise AssertionError(f"the model split a round of four ops into {counts} timed out and refused")
        for guard, (resp, cycles) in enumerate(results):
            self.check_time(outcome, resp, cycles, f"round op {guard}")
        await self.quiet()
        return outcome

    async def quiet(self):
        """Until nothing is in flight to or from the peer, and the tile has taken the last reply."""
        env = self.env
        for _ in range(5000):
            await RisingEdge(env.dut.clk_i)
            if env.network.idle() and not self.peer.outbox:
                break
        await ClockCycles(env.dut.clk_i, 30)

    async def release_quietly(self, entries, copies=1):
        """Held replies sent while no op is in flight, shuffled, so that a second copy arrives before any op
        can take the generation that the first copy freed."""
        entries = list(entries)
        self.rng.shuffle(entries)
        self.peer.release(entries, copies)
        await self.quiet()

    # END

    async def finish(self):
        env = self.env
        model = env.model
        await self.quiet()
        await env.settle()
        problems = list(self.problems)
        if model.tag_conflicts:
            problems.append(f"{len(model.tag_conflicts)} requests carried the core tag of an op still awaiting "
                            f"its reply, the first {model.tag_conflicts[0]}")
        if self.peer.errors:
            problems.append(f"peer: {self.peer.errors[:3]}")
        stamps = {(header.incarnation, header.domain) for header in self.peer.requests[self.first_request:]}
        if stamps - {(self.incarnation, domain) for domain in self.request_domains}:
            problems.append(f"requests since the last reset carried (incarnation, domain) {sorted(stamps)}")
        for line in range(LINES):
            addr = self.line_addr(line)
            held = self.peer.read(addr, LINE_BYTES)
            expected = bytes(self.image.get(addr + offset, 0) for offset in range(LINE_BYTES))
            if held != expected:
                problems.append(f"line {addr:#x} holds {held.hex()}, model {expected.hex()}")
        counts = {name: model.errors.count[cls] for cls, name in LOGGED}
        env.log.info("model: %s; %d requests reached the peer", counts, len(self.peer.requests))
        regs = env.regs
        status = await regs.read(reg.ERR_STATUS, check=False)
        if status != model.errors.status:
            problems.append(f"ERR_STATUS {status:#x}, model {model.errors.status:#x}")
        for cls, name in LOGGED:
            count = await regs.read(reg.err_count(cls), check=False)
            if count != model.errors.count[cls]:
                problems.append(f"{name} counted {count}, model {model.errors.count[cls]}")
        assert not problems, "\n".join(problems)

    @property
    def incarnation(self):
        return self.env.registers.incarnation


# MIXED LATENESS, ONE OP AT A TIME


class MixedLateness(LateReplies):
    """120 loads and stores, one at a time, to eight lines of which four are late. The held replies are sent
    in shuffled batches, some while a later op waits, some twice while none does, and five never. Besides the
    lost ones at most 21 wait at any op, so the guard never runs out: every late op times out, and every reply
    of one, each copy included, is stale."""

    ops = 120
    lost = 5

    async def body(self):
        await self.start_run()
        rng = self.rng
        self.set_late(range(4))
        lost = 0
        outcomes = []
        for index in range(self.ops):
            held = list(self.peer.held)
            if len(held) > 20 or (held and rng.random() < 0.15):
                batch = rng.sample(held, rng.randint(1, len(held)))
                await self.release_quietly(batch, copies=rng.choice((1, 2)))
                held = list(self.peer.held)
            if held and lost < self.lost and index >= 20 * lost + 10:
                self.peer.drop([rng.choice(held)])
                lost += 1
                held = list(self.peer.held)
            release = ()
            if held and rng.random() < 0.3:
                release = rng.sample(held, rng.randint(1, min(4, len(held))))
                rng.shuffle(release)
            line = rng.randrange(LINES)
            outcomes.append(await self.checked_op(line, rng.random() < 0.5, ident=index % 8, release=release))
        await self.release_quietly(self.peer.held)
        self.env.log.info("outcomes %s, %d replies lost", {kind: outcomes.count(kind) for kind in set(outcomes)}, lost)
        assert lost == self.lost, f"{lost} replies lost"
        assert "refused" not in outcomes and outcomes.count("late") > GUARD_GENERATIONS, outcomes
        await self.finish()


# EVERY GUARD RUN OUT AND FREED AGAIN


class GuardsRunOut(LateReplies):
    """Rounds of four ops at once, loads and stores mixed, one on each guard. Late and in-time rounds
    alternate while the held replies of earlier rounds arrive in shuffled batches, two rounds' never. Then
    late rounds hold every generation of every guard, so a round is refused at once, in-time lines too. The
    replies of one round free one generation of each guard again: one late round times out and the next is
    refused. The replies of another round free them once more, so in-time rounds complete with their data,
    also while the other replies arrive."""

    def stores(self):
        return [self.rng.random() < 0.5 for _ in range(GUARDS)]

    async def late_round(self):
        self.set_late(range(GUARDS))
        outcome = await self.round(self.stores())
        batch = self.peer.held[-GUARDS:] if outcome == "late" else []
        return outcome, batch

    async def prompt_round(self):
        self.set_late(())
        return await self.round(self.stores())

    async def round_releasing(self, batch):
        """A round in time during which the held replies of an earlier round arrive, shuffled."""
        self.set_late(())
        task = cocotb.start_soon(self.round(self.stores()))
        await ClockCycles(self.env.dut.clk_i, 20)
        self.rng.shuffle(batch)
        self.peer.release(batch)
        assert await task == "prompt"

    async def body(self):
        await self.start_run()
        env = self.env
        env.model.guard_lines = {self.line_addr(guard) // LINE_BYTES: guard for guard in range(GUARDS)}
        rng = self.rng
        batches = []
        for late in (True, True, False, True, False, True, True, False, True, False):
            if late:
                outcome, batch = await self.late_round()
                assert outcome == "late", outcome
                batches.append(batch)
            else:
                # the replies of an earlier late round arrive while this round waits for its own
                await self.round_releasing(batches.pop(rng.randrange(len(batches))))
        self.peer.drop(batches.pop())
        self.peer.drop(batches.pop())
        batches = []

        # two generations of each guard stay held by the lost replies
        for index in range(GUARD_GENERATIONS - 2):
            outcome, batch = await self.late_round()
            assert outcome == "late", f"late round {index}: {outcome}"
            batches.append(batch)
        assert (await self.late_round())[0] == "refused"
        assert await self.prompt_round() == "refused"

        await self.release_quietly(batches.pop(rng.randrange(len(batches))), copies=2)
        outcome, batch = await self.late_round()
        assert outcome == "late", outcome
        batches.append(batch)
        assert (await self.late_round())[0] == "refused"

        await self.release_quietly(batches.pop(rng.randrange(len(batches))))
        for _ in range(4):
            await self.round_releasing(batches.pop(rng.randrange(len(batches))))
        for batch in batches:
            await self.release_quietly(batch)
        for _ in range(3):
            assert await self.prompt_round() == "prompt"
        await self.finish()


# REPLY AT THE TIMEOUT


class ReplyMeetsTimeout(LateReplies):
    """Loads and stores to one line whose replies are sent from 14 cycles before to 8 cycles after
    REMOTE_TIMEOUT runs out, counted from issue, one cycle apart. Near the limit either outcome is allowed:
    OKAY in time, with the line's data for a load, or SLVERR at the timeout with a stale reply. The ops run
    unseen by the scoreboard, and each is checked here and given to the model as it came out. The sweep must
    see both outcomes. No generation may stay held either way, so 32 late ops then time out and the 33rd is
    refused."""

    async def body(self):
        await self.start_run()
        env = self.env
        rng = self.rng
        self.set_late([0])
        outcomes = []
        for index, offset in enumerate(range(-14, 9)):
            store = index % 2 == 1
            outcomes.append(await self.raced_op(0, store, self.timeout + offset))
            env.log.info("reply sent %d cycles after the timeout: %s", offset, outcomes[-1])
        assert set(outcomes) == {OKAY, SLVERR}, f"the sweep saw only {set(outcomes)}"

        await self.late_ops(0, GUARD_GENERATIONS)
        assert await self.checked_op(0, False) == "refused"
        await self.release_quietly(self.peer.held, copies=rng.choice((1, 2)))
        self.set_late(())
        for index in range(6):
            assert await self.checked_op(index % 3, index < 3, ident=index) == "prompt"
        await self.finish()

    async def raced_op(self, line, store, release_after):
        """One op whose reply the peer sends release_after cycles after its issue: its response."""
        env = self.env
        addr = self.line_addr(line) + 32 * self.rng.randrange(2)
        data = bytes(self.rng.randrange(256) for _ in range(32))
        expected = bytes(self.image.get(addr + offset, 0) for offset in range(32))
        scoreboard, env.monitor.scoreboard = env.monitor.scoreboard, None
        requests = len(self.peer.requests)
        start = env.monitor.cycle
        if store:
            event = env.axi.init_write(addr, data, awid=1, user=DOMAIN)
        else:
            event = env.axi.init_read(addr, 32, arid=1, user=DOMAIN)
        while len(self.peer.requests) == requests:
            await RisingEdge(env.dut.clk_i)
        self.racing = self.peer.requests[-1].core_tag
        while env.monitor.cycle < start + release_after:
            await RisingEdge(env.dut.clk_i)
        self.peer.release(self.peer.held[-1:])
        await env.wait_for(event, f"raced {'store' if store else 'load'} at {addr:#x}")
        await self.quiet()
        env.monitor.scoreboard = scoreboard
        self.racing = None
        resp = int(event.data.resp)
        if resp not in (OKAY, SLVERR):
            self.problems.append(f"raced op at {addr:#x} answered {resp}")
        if resp == OKAY and not store and event.data.data != expected:
            self.problems.append(f"raced load at {addr:#x} read {event.data.data.hex()}, expected {expected.hex()}")
        env.model.reply_met_timeout(addr, PEER_TILE, DOMAIN, resp == SLVERR, data if store else None)
        return resp


# TIMEOUT LOWERED WHILE AN OP WAITS


class TimeoutLoweredWhileWaiting(LateReplies):
    """A load and then a store to a late line wait with REMOTE_TIMEOUT at 1,000 until, 200 cycles after the
    address handshake, it is set to 100, below the cycles they have already waited. The interface specification
    (Core port, Ordering) says "The register's current value counts, also for an op already waiting, so an op
    that has waited at least a newly written value completes at once." Each must therefore answer SLVERR no
    earlier than the start of the write's APB access and at most EXPIRY_LATENCY cycles after its end, and be
    logged as a timeout. Ops in time then complete with their data."""

    old_timeout = 1000
    new_timeout = 100
    lowered_after = 200

    async def body(self):
        await self.start_run()
        env = self.env
        pins = Pins(env.dut)
        cocotb.start_soon(pins.run())
        await self.set_timeout(self.old_timeout)
        self.set_late([0])
        for store in (False, True):
            what = (f"a {'store' if store else 'load'} that had waited {self.lowered_after} cycles when "
                    f"REMOTE_TIMEOUT fell from {self.old_timeout} to {self.new_timeout}")
            key = ("aw" if store else "ar", 0)
            index = len(pins.addresses[key])
            task = cocotb.start_soon(self.op(0, store))
            while len(pins.addresses[key]) <= index:
                await RisingEdge(env.dut.clk_i)
            issue = pins.addresses[key][index]
            await ClockCycles(env.dut.clk_i, self.lowered_after)
            start, end = await pins.timed(self.set_timeout(self.new_timeout))
            while len(pins.responses[key]) <= index and pins.cycle < issue + self.old_timeout + 2000:
                await RisingEdge(env.dut.clk_i)
            assert len(pins.responses[key]) > index, f"{what} had no answer {pins.cycle - issue} cycles after issue"
            shown = pins.responses[key][index]
            resp, _ = await task
            if resp != SLVERR:
                self.problems.append(f"{what} answered {resp}, not SLVERR")
            if not start <= shown <= end + EXPIRY_LATENCY:
                self.problems.append(
                    f"{what} answered {shown - issue} cycles after issue, {shown - end} after the write ended "
                    f"({end - start} cycles after it began), not within {EXPIRY_LATENCY} of it")
            await self.set_timeout(self.old_timeout)
        await self.set_timeout(REMOTE_TIMEOUT)
        await self.release_quietly(self.peer.held)
        self.set_late(())
        for index in range(4):
            assert await self.checked_op(index % 2, index < 2, ident=index) == "prompt"
        await self.finish()


# OWN TILE RESET


class AcrossOwnReset(LateReplies):
    """Twelve late ops hold their replies across a reset of the own tile, after which software gives the
    tile a new incarnation. The old replies, whose core tags the ops after the reset take again, arrive
    while those ops wait and later: each is stale and frees nothing. After the reset all 32 generations of the
    guard are free, so 32 late ops time out and the 33rd is refused, however many old replies came
    meanwhile. One reply frees one generation, which six ops in time take in turn before a late op holds it
    again. The other replies then free the guard, and ops in time complete with their data."""

    async def body(self):
        old = await self.late_start(12)
        env = self.env

        await env.reset()
        self.first_request = len(self.peer.requests)
        await self.program(INCARNATION + 1, REMOTE_TIMEOUT)
        self.set_late([1])
        for index in range(6):
            outcome = await self.checked_op(0, index % 2 == 0, ident=index, release=old[:1])
            old = old[1:]
            assert outcome == "prompt", outcome
        await self.late_ops(1, 20)
        assert len(old) == 6
        await self.release_quietly(old)
        await self.late_ops(1, GUARD_GENERATIONS - 20)
        assert await self.checked_op(1, False) == "refused"
        assert await self.checked_op(0, True) == "refused"

        # one generation free: ops in time take it in turn, then a late op holds it again
        held = list(self.peer.held)
        await self.release_quietly(held[-1:])
        for index in range(6):
            assert await self.checked_op(0, index % 2 == 1, ident=index) == "prompt"
        await self.late_ops(1, 1)
        assert await self.checked_op(0, False) == "refused"

        await self.release_quietly(self.peer.held)
        self.set_late(())
        for index in range(8):
            assert await self.checked_op(index % 2, index < 4, ident=index) == "prompt"
        await self.finish()


# DESTINATION RESET AND TIMEOUT CHANGES


class DestinationResetAndTimeouts(LateReplies):
    """Ten late ops, then the destination is reset: six of their replies are lost with it and four were
    already on their way, and software refreshes the destination's incarnation table entry. With
    REMOTE_TIMEOUT at 0 a load and a store whose replies are held for 300 cycles wait for them, while the four
    old replies arrive, and complete in time; at 1,000 the same. Back at 100, the six lost replies keep their
    generations, so 26 late ops time out and the 27th is refused, also with REMOTE_TIMEOUT at 0. Their
    replies, some twice, free the guard, and ops in time complete with their data."""

    async def body(self):
        held = await self.late_start(10)
        env = self.env
        self.peer.drop(held[:6])
        on_the_way = held[6:]
        await env.regs.write(reg.INC_TABLE_INDEX, PEER_TILE)
        await env.regs.write(reg.INC_TABLE_DATA, 0x44)

        # the peer still holds these replies, which the model now expects within the timeout
        env.model.late_lines = set()
        for timeout in (0, 1000):
            await self.set_timeout(timeout)
            for store in (False, True):
                release = on_the_way[:2]
                on_the_way = on_the_way[2:]
                task = cocotb.start_soon(self.checked_op(0, store, release=release))
                await ClockCycles(env.dut.clk_i, 300)
                if task.done():
                    self.problems.append(f"an op with REMOTE_TIMEOUT {timeout} answered before its reply came")
                self.peer.release(list(self.peer.held)[-1:])
                assert await task == "prompt"
                await self.quiet()

        await self.set_timeout(REMOTE_TIMEOUT)
        self.set_late([0])
        await self.late_ops(0, GUARD_GENERATIONS - 6)
        assert await self.checked_op(0, True) == "refused"
        await self.set_timeout(0)
        assert await self.checked_op(3, False) == "refused"
        await self.set_timeout(REMOTE_TIMEOUT)

        await self.release_quietly(self.peer.held, copies=2)
        self.set_late(())
        for index in range(10):
            assert await self.checked_op(index % 4, index < 5, ident=index % 8) == "prompt"
        await self.finish()


# CACHE BUILD


@pyuvm.test()
class CacheGuardsRunOutAndFreed(LinkTest, GuardsRunOut):
    """GuardsRunOut on another tile's window."""


@pyuvm.test()
class CacheLateRepliesAcrossOwnReset(LinkTest, AcrossOwnReset):
    """AcrossOwnReset on another tile's window."""


@pyuvm.test()
class CacheTimeoutLoweredWhileWaiting(LinkTest, TimeoutLoweredWhileWaiting):
    """TimeoutLoweredWhileWaiting on another tile's window."""


# SPM BUILD


@pyuvm.test()
class SpmDramMixedLateness(SpmTest, MixedLateness):
    """MixedLateness on DRAM through the memory tile."""

    dram = True


@pyuvm.test()
class SpmDramMemoryTileResetAndTimeouts(SpmTest, DestinationResetAndTimeouts):
    """DestinationResetAndTimeouts on DRAM, the memory tile being the destination that is reset."""

    dram = True


@pyuvm.test()
class SpmDramReplyMeetsTimeout(SpmTest, ReplyMeetsTimeout):
    """ReplyMeetsTimeout on DRAM through the memory tile."""

    dram = True
