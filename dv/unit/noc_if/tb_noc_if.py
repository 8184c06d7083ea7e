"""cocotb tests of scn_noc_if against the link model: credits, loopback, merge, reset."""

import bisect
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from noc_if_model import (
    INPUT_FLITS,
    MAX_ADVERTISED,
    MAX_PACKET_FLITS,
    NUM_CLASSES,
    REPLY,
    REQUEST,
    Flit,
    NocIfModel,
    make_packet,
)

NAMES = ("request", "reply")
TILE = 5


class Source:
    """A tile output (NI-out or NI-in): offers flits with random gaps and holds each until taken."""

    def __init__(self, cls, rng):
        self.cls = cls
        self.rng = rng
        self.rate = 0.5
        self.queue = deque()
        self.packet = None
        self.index = 0
        self.offer = None
        self.taken = 0
        self.taken_cycles = []

    def abandon(self):
        self.packet = None
        self.offer = None

    def drive(self, enabled):
        if self.offer is None and enabled:
            if self.packet is None and self.queue and self.rng.random() < self.rate:
                self.packet = self.queue.popleft()
                self.index = 0
            elif self.packet is not None and self.rng.random() < self.rate:
                pass
            else:
                return None
            self.offer = self.packet.flits[self.index]
        return self.offer

    def take(self, cycle, model):
        if self.index == 0:
            model.taken_from_tile(self.packet)
        self.taken += 1
        self.taken_cycles.append(cycle)
        self.index += 1
        self.offer = None
        if self.index == len(self.packet.flits):
            self.packet = None

    def idle(self):
        return self.packet is None and not self.queue


class Injector:
    """The network's side of the tile's input link, one class: sends flits only against credits."""

    def __init__(self, cls, rng):
        self.cls = cls
        self.rng = rng
        self.rate = 0.5
        self.queue = deque()
        self.packet = None
        self.index = 0
        self.sent = 0
        self.sent_cycles = []

    def abandon(self):
        self.packet = None

    def candidate(self):
        if self.packet is None:
            if not self.queue:
                return None
            self.packet = self.queue.popleft()
            self.index = 0
        return self.packet.flits[self.index]

    def sent_one(self, cycle, model):
        if self.index == 0:
            model.injected(self.packet)
        self.sent += 1
        self.sent_cycles.append(cycle)
        self.index += 1
        if self.index == len(self.packet.flits):
            self.packet = None

    def idle(self):
        return self.packet is None and not self.queue


class Harness:
    """Plays the network on the link pins and NI-in and NI-out on the flit ports, once per cycle."""

    def __init__(self, dut, seed, depth=8, max_delay=8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.model = NocIfModel(TILE, self.errors)
        self.cycle = 0
        self.depth = depth  # credits the network advertises per class
        self.max_delay = max_delay  # credit return delay of the network, 1 to max_delay cycles
        self.sources = [Source(c, random.Random(seed * 7 + c)) for c in range(NUM_CLASSES)]
        self.injectors = [Injector(c, random.Random(seed * 11 + c)) for c in range(NUM_CLASSES)]
        self.sink_ready = [0.7, 0.7]
        self.returns_enabled = [True, True]
        self.rst = 0
        self.init_done = 0
        self.reset_age = 0
        self.open_cycle = None  # first cycle with init_done high after the last reset
        self.idents = 0
        self.delivered = [0, 0]
        self.delivered_cycles = [[], []]
        self.link_out_flits = [0, 0]
        self.link_out_cycles = [[], []]
        self.credits_seen = [0, 0]
        self.clear_link()
        dut.tile_id_i.value = TILE
        self.drive_idle()
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

    def clear_link(self):
        self.tile_credits = [0, 0]  # credits the tile holds for its output
        self.net_credits = [0, 0]  # credits the network holds for the tile's input
        self.pending_returns = [[], []]
        self.advertised = False
        self.returned_total = [0, 0]

    def drive_idle(self):
        dut = self.dut
        dut.rst_ni.value = self.rst
        dut.init_done_i.value = self.init_done
        dut.noc_in_valid.value = 0
        dut.noc_in_class.value = 0
        dut.noc_in_head.value = 0
        dut.noc_in_tail.value = 0
        dut.noc_in_poison.value = 0
        dut.noc_in_data.value = 0
        dut.noc_out_credit.value = 0
        for name in NAMES:
            getattr(dut, f"{name}_out_valid").value = 0
            getattr(dut, f"{name}_out_head").value = 0
            getattr(dut, f"{name}_out_tail").value = 0
            getattr(dut, f"{name}_out_poison").value = 0
            getattr(dut, f"{name}_out_data").value = 0
            getattr(dut, f"{name}_in_ready").value = 0

    # TRAFFIC
    def packet(self, cls, loop_fraction, length=None):
        self.idents += 1
        rng = self.rng
        if rng.random() < loop_fraction:
            dest = TILE
        else:
            dest = rng.choice([t for t in range(128) if t != TILE])
        length = length or rng.randint(1, MAX_PACKET_FLITS)
        return make_packet(rng, f"{NAMES[cls]}#{self.idents}", cls, dest, length, self.idents)

    def add_source_packets(self, cls, count, loop_fraction=0.4, length=None):
        for _ in range(count):
            self.sources[cls].queue.append(self.packet(cls, loop_fraction, length))

    def add_link_packets(self, cls, count, length=None):
        for _ in range(count):
            self.injectors[cls].queue.append(self.packet(cls, 1.0, length))

    # ONE CYCLE
    async def step(self):
        assert 1 <= self.depth <= MAX_ADVERTISED
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()
        if not self.rst:
            self.reset_age += 1

    def drive(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle
        running = self.rst == 1
        dut.rst_ni.value = self.rst
        dut.init_done_i.value = self.init_done
        if self.init_done and self.open_cycle is None:
            self.open_cycle = cycle

        # network credits for the tile's output
        credit = 0
        for c in range(NUM_CLASSES):
            due = self.pending_returns[c]
            if running and self.returns_enabled[c] and due and due[0] <= cycle:
                due.pop(0)
                credit |= 1 << c
                self.tile_credits[c] += 1
                self.returned_total[c] += 1
        dut.noc_out_credit.value = credit

        # network flits into the tile, against its credits
        self.injecting = None
        if running:
            ready = []
            for c in range(NUM_CLASSES):
                injector = self.injectors[c]
                if self.net_credits[c] > 0 and rng.random() < injector.rate and injector.candidate() is not None:
                    ready.append(c)
            if ready:
                self.injecting = rng.choice(ready)
        if self.injecting is None:
            dut.noc_in_valid.value = 0
        else:
            flit = self.injectors[self.injecting].candidate()
            dut.noc_in_valid.value = 1
            dut.noc_in_class.value = self.injecting
            dut.noc_in_head.value = flit.head
            dut.noc_in_tail.value = flit.tail
            dut.noc_in_poison.value = flit.poison
            dut.noc_in_data.value = flit.data

        # tile outputs and inputs
        self.offers = []
        self.readies = []
        for c, name in enumerate(NAMES):
            flit = self.sources[c].drive(running)
            self.offers.append(flit)
            getattr(dut, f"{name}_out_valid").value = int(flit is not None)
            if flit is not None:
                getattr(dut, f"{name}_out_head").value = flit.head
                getattr(dut, f"{name}_out_tail").value = flit.tail
                getattr(dut, f"{name}_out_poison").value = flit.poison
                getattr(dut, f"{name}_out_data").value = flit.data
            ready = int(running and rng.random() < self.sink_ready[c])
            self.readies.append(ready)
            getattr(dut, f"{name}_in_ready").value = ready

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        in_reset = self.rst == 0
        # the first reset cycle still shows what the unit drove before it saw the reset
        if in_reset and self.reset_age == 0:
            return
        out_ready = [int(getattr(dut, f"{name}_out_ready").value) for name in NAMES]
        in_valid = [int(getattr(dut, f"{name}_in_valid").value) for name in NAMES]
        out_valid = int(dut.noc_out_valid.value)
        in_credit = int(dut.noc_in_credit.value)

        if in_reset or not self.init_done:
            if any(out_ready):
                self.error(f"output ready {out_ready} while closed (reset {in_reset})")
            if in_credit:
                self.error(f"credit {in_credit:#x} returned while closed (reset {in_reset})")
        if in_reset:
            if out_valid or any(in_valid):
                self.error(f"valid in reset: link {out_valid}, inputs {in_valid}")
            return

        # tile outputs taken
        for c in range(NUM_CLASSES):
            if self.offers[c] is not None and out_ready[c]:
                self.sources[c].take(cycle, self.model)

        # tile inputs delivered
        for c, name in enumerate(NAMES):
            if in_valid[c] and self.readies[c]:
                if int(getattr(dut, f"{name}_in_class").value) != c:
                    self.error(f"{name}_in carries class {int(getattr(dut, f'{name}_in_class').value)}")
                flit = Flit(
                    int(getattr(dut, f"{name}_in_head").value),
                    int(getattr(dut, f"{name}_in_tail").value),
                    int(getattr(dut, f"{name}_in_poison").value),
                    int(getattr(dut, f"{name}_in_data").value),
                )
                self.model.delivered(cycle, c, flit)
                self.delivered[c] += 1
                self.delivered_cycles[c].append(cycle)

        # flit injected into the tile
        if self.injecting is not None:
            c = self.injecting
            self.net_credits[c] -= 1
            self.injectors[c].sent_one(cycle, self.model)

        # credits from the tile
        for c in range(NUM_CLASSES):
            if in_credit >> c & 1:
                self.credits_seen[c] += 1
                self.net_credits[c] += 1
                if self.net_credits[c] > INPUT_FLITS:
                    self.error(f"class {c}: the network holds {self.net_credits[c]} credits, over the buffer")
        if in_credit and not self.advertised:
            # the first credit after reset: the network advertises its own depth
            self.advertised = True
            for c in range(NUM_CLASSES):
                self.pending_returns[c].extend([cycle] * self.depth)

        # flit on the link output
        if out_valid:
            c = int(dut.noc_out_class.value)
            flit = Flit(
                int(dut.noc_out_head.value),
                int(dut.noc_out_tail.value),
                int(dut.noc_out_poison.value),
                int(dut.noc_out_data.value),
            )
            if self.tile_credits[c] <= 0:
                self.error(f"class {c} flit sent without a credit")
            self.tile_credits[c] -= 1
            self.model.sent_on_link(cycle, c, flit)
            self.link_out_flits[c] += 1
            self.link_out_cycles[c].append(cycle)
            bisect.insort(self.pending_returns[c], cycle + self.rng.randint(1, self.max_delay))

    # RESET
    async def reset(self, cycles=3, init_cycles=5):
        """Reset in mid-traffic: the network and the NI units drop partial packets with the unit."""
        self.rst = 0
        self.init_done = 0
        self.reset_age = 0
        self.open_cycle = None
        self.model.reset()
        for unit in self.sources + self.injectors:
            unit.abandon()
        self.clear_link()
        for _ in range(cycles):
            await self.step()
        self.rst = 1
        for _ in range(init_cycles):
            await self.step()
        self.init_done = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()
        self.check()

    async def drain(self, limit=20000):
        """Run until every packet landed and every credit came home; fail after limit cycles."""
        for _ in range(limit):
            await self.step()
            if self.quiet():
                for _ in range(4):
                    await self.step()
                break
        else:
            self.error(f"watchdog: not drained after {limit} cycles: {self.model.pending()}, "
                       f"sources idle {[s.idle() for s in self.sources]}, "
                       f"injectors idle {[i.idle() for i in self.injectors]}")
        self.check()
        for c in range(NUM_CLASSES):
            if self.net_credits[c] != INPUT_FLITS:
                self.error(f"class {c}: network holds {self.net_credits[c]} credits when idle, not {INPUT_FLITS}")
            if self.returns_enabled[c] and self.tile_credits[c] != self.depth:
                self.error(f"class {c}: tile holds {self.tile_credits[c]} output credits when idle, "
                           f"not {self.depth}")
        self.check()

    def quiet(self):
        return (
            self.model.idle()
            and all(s.idle() for s in self.sources)
            and all(i.idle() for i in self.injectors)
            and not any(self.pending_returns[c] for c in range(NUM_CLASSES) if self.returns_enabled[c])
        )

    def check(self):
        if self.errors:
            for text in self.errors[:20]:
                self.dut._log.error(text)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def start(dut, seed, **kwargs):
    bench = Harness(dut, seed, **kwargs)
    await bench.reset(cycles=4, init_cycles=6)
    return bench


def set_rates(bench, source, ready, inject):
    for c in range(NUM_CLASSES):
        bench.sources[c].rate = source
        bench.sink_ready[c] = ready
        bench.injectors[c].rate = inject


def fill(bench, packets, loop_fraction=0.4):
    counts = []
    for c in range(NUM_CLASSES):
        before = sum(1 for p in bench.sources[c].queue if p.dest == TILE)
        bench.add_source_packets(c, packets, loop_fraction=loop_fraction)
        loops = sum(1 for p in bench.sources[c].queue if p.dest == TILE) - before
        bench.add_link_packets(c, packets)
        counts.append(loops)
    return counts


@cocotb.test()
async def test_random_traffic(dut):
    """Both classes both ways with random gaps, backpressure and credit delays, loopback mixed in."""
    bench = await start(dut, 1)
    for depth, delay, rate in ((8, 8, 0.6), (3, 12, 0.8), (31, 3, 0.5), (1, 6, 0.9)):
        bench.depth = depth
        bench.max_delay = delay
        await bench.reset(cycles=2, init_cycles=3)
        set_rates(bench, rate, rate, rate)
        packets = 150
        loops = fill(bench, packets)
        out_before = [check.delivered for check in bench.model.out_check]
        in_before = [check.delivered for check in bench.model.in_check]
        await bench.drain(limit=40000)
        for c in range(NUM_CLASSES):
            out = bench.model.out_check[c].delivered - out_before[c]
            got = bench.model.in_check[c].delivered - in_before[c]
            assert out == packets - loops[c], f"class {c}: {out} packets on the link, expected {packets - loops[c]}"
            assert got == packets + loops[c], f"class {c}: {got} packets delivered, expected {packets + loops[c]}"
        dut._log.info("depth %d delay %d: link out %s flits, inputs %s flits, loops %s",
                      depth, delay, bench.link_out_flits, bench.delivered, loops)


@cocotb.test()
async def test_link_rate(dut):
    """One flit a cycle each way when credits and the tile keep up."""
    bench = await start(dut, 2, depth=31, max_delay=4)
    set_rates(bench, 1.0, 1.0, 1.0)
    for c in range(NUM_CLASSES):
        bench.sink_ready[c] = 1.0
    # request class alone on the link out, reply class alone on the link in
    bench.add_source_packets(REQUEST, 60, loop_fraction=0.0, length=9)
    bench.add_link_packets(REPLY, 60, length=9)
    await bench.drain()
    sent = bench.link_out_cycles[REQUEST]
    span = sent[-1] - sent[0] + 1
    assert len(sent) == 540 and span == len(sent), f"link out: {len(sent)} flits in {span} cycles"
    got = bench.delivered_cycles[REPLY]
    span = got[-1] - got[0] + 1
    assert len(got) == 540 and span == len(got), f"link in: {len(got)} flits in {span} cycles"


@cocotb.test()
async def test_credits_after_reset(dut):
    """No credit before init is done, exactly eight per class after it; output waits for the network."""
    bench = await start(dut, 3, depth=4, max_delay=5)
    # held closed: no credit, no ready (checked every cycle by the harness)
    bench.returns_enabled = [False, False]
    await bench.reset(cycles=3, init_cycles=40)
    seen = list(bench.credits_seen)
    for _ in range(30):
        await bench.step()
    got = [bench.credits_seen[c] - seen[c] for c in range(NUM_CLASSES)]
    assert got == [INPUT_FLITS, INPUT_FLITS], f"credits after init {got}"
    assert bench.net_credits == [INPUT_FLITS, INPUT_FLITS]

    # the output starts at zero: nothing leaves until the network returns credits
    set_rates(bench, 1.0, 1.0, 0.0)
    bench.add_source_packets(REQUEST, 4, loop_fraction=0.0)
    bench.add_source_packets(REPLY, 4, loop_fraction=0.0)
    for _ in range(50):
        await bench.step()
    assert bench.link_out_flits == [0, 0], f"sent {bench.link_out_flits} without credits"

    # reply credits only: replies leave, requests still wait
    bench.returns_enabled = [False, True]
    for _ in range(200):
        await bench.step()
    assert bench.sources[REPLY].idle() and bench.model.out_check[REPLY].idle(), "replies did not leave"
    assert bench.link_out_flits[REQUEST] == 0, "request flit sent without a credit"
    bench.returns_enabled = [True, True]
    await bench.drain()


@cocotb.test()
async def test_class_independence(dut):
    """Loopback needs no link credit; a stalled request class never holds back replies."""
    bench = await start(dut, 4, depth=8, max_delay=6)
    set_rates(bench, 0.8, 0.8, 0.8)

    # no output credits at all: looped packets of both classes still land
    bench.returns_enabled = [False, False]
    await bench.reset(cycles=2, init_cycles=3)
    for c in range(NUM_CLASSES):
        bench.add_source_packets(c, 40, loop_fraction=1.0)
    for _ in range(2000):
        await bench.step()
        if all(s.idle() for s in bench.sources) and bench.model.idle():
            break
    assert bench.model.idle() and all(s.idle() for s in bench.sources), \
        f"loopback waited for link credits: {bench.model.pending()}"
    assert bench.link_out_flits == [0, 0]
    bench.returns_enabled = [True, True]
    await bench.drain()

    # request input stalled, request loopback and link traffic piled up: replies still flow
    bench.sink_ready[REQUEST] = 0.0
    bench.add_source_packets(REQUEST, 20, loop_fraction=0.7)
    bench.add_link_packets(REQUEST, 20)
    reply_loops = fill_class(bench, REPLY, 80)
    for _ in range(4000):
        await bench.step()
        if bench.sources[REPLY].idle() and bench.injectors[REPLY].idle() and \
                bench.model.out_check[REPLY].idle() and bench.model.in_check[REPLY].idle():
            break
    replies_done = bench.sources[REPLY].idle() and bench.injectors[REPLY].idle() and \
        bench.model.out_check[REPLY].idle() and bench.model.in_check[REPLY].idle()
    assert replies_done, f"replies blocked by the request class: {bench.model.pending()}"
    assert not bench.model.in_check[REQUEST].idle(), "request class did not stall"
    dut._log.info("reply loops %d, stalled request %s", reply_loops, bench.model.pending())
    bench.sink_ready[REQUEST] = 0.8
    await bench.drain()

    # a request packet stalled on the link for credits inside the packet: replies still leave
    bench.depth = 3
    await bench.reset(cycles=2, init_cycles=3)
    for _ in range(100):
        await bench.step()
        if bench.tile_credits[REQUEST] == bench.depth:
            break
    bench.returns_enabled[REQUEST] = False
    bench.add_source_packets(REQUEST, 1, loop_fraction=0.0, length=9)
    for _ in range(100):
        await bench.step()
    bench.add_source_packets(REPLY, 30, loop_fraction=0.0)
    for _ in range(3000):
        await bench.step()
        if bench.sources[REPLY].idle() and bench.model.out_check[REPLY].idle():
            break
    assert bench.sources[REPLY].idle() and bench.model.out_check[REPLY].idle(), \
        f"replies held behind a stalled request packet: {bench.model.pending()}"
    assert bench.model.out_check[REQUEST].open is not None, "request packet did not stall inside"
    bench.returns_enabled[REQUEST] = True
    await bench.drain()


def fill_class(bench, cls, packets):
    before = sum(1 for p in bench.sources[cls].queue if p.dest == TILE)
    bench.add_source_packets(cls, packets, loop_fraction=0.5)
    bench.add_link_packets(cls, packets)
    return sum(1 for p in bench.sources[cls].queue if p.dest == TILE) - before


@cocotb.test()
async def test_reset_mid_packet(dut):
    """Resets cut packets on all four streams; a flit in the first open cycle is served normally."""
    bench = await start(dut, 5, depth=6, max_delay=7)
    rng = random.Random(55)
    for round_number in range(8):
        set_rates(bench, 0.7, 0.7, 0.7)
        fill(bench, 30)
        # run until some stream is inside a packet, then reset
        for _ in range(rng.randint(20, 400)):
            await bench.step()
        for _ in range(200):
            if any(s.packet is not None and s.index > 0 for s in bench.sources) or any(
                    i.packet is not None and i.index > 0 for i in bench.injectors):
                break
            await bench.step()
        bench.check()
        for unit in bench.sources + bench.injectors:
            unit.queue.clear()
        await bench.reset(cycles=rng.randint(1, 5), init_cycles=rng.randint(0, 6))

        # first cycle the ports open: a looped request head, a linked reply, a network request
        loop = bench.packet(REQUEST, 1.0)
        link = bench.packet(REPLY, 0.0)
        bench.sources[REQUEST].queue.append(loop)
        bench.sources[REPLY].queue.append(link)
        bench.add_link_packets(REQUEST, 1)
        set_rates(bench, 1.0, 1.0, 1.0)
        for c in range(NUM_CLASSES):
            bench.sink_ready[c] = 1.0
        taken = len(bench.sources[REQUEST].taken_cycles)
        await bench.step()
        assert bench.open_cycle == bench.cycle, "ports did not open"
        assert len(bench.sources[REQUEST].taken_cycles) == taken + 1 and \
            bench.sources[REQUEST].taken_cycles[-1] == bench.open_cycle, \
            "looped head not taken in the first open cycle"
        await bench.drain(limit=3000)
        dut._log.info("reset round %d done at cycle %d", round_number, bench.cycle)
