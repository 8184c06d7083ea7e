import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from dv.net.packet import Flit

REQUEST = 0
REPLY = 1
PROBE = 2
CLASSES = 3
CLASS_NAMES = ("request", "reply", "probe", "class 3")
INPUT_FLITS = 8  # the memory tile's input buffer per class
MAX_ADVERTISED = 31


@dataclass
class LinkSample:
    """What the memory tile drove in the cycle before an edge."""

    valid: int = 0
    cls: int = 0
    head: int = 0
    tail: int = 0
    poison: int = 0
    data: int = 0
    in_credit: int = 0
    rst_n: int = 1


@dataclass
class LinkDrive:
    """What the network drives toward the memory tile in the cycle after an edge."""

    valid: int = 0
    cls: int = 0
    head: int = 0
    tail: int = 0
    poison: int = 0
    data: int = 0
    out_credit: int = 0


@dataclass
class InPacket:
    """A packet on its way into the memory tile."""

    flits: list
    ident: int
    queued: int  # cycle it entered the network
    due: int  # first cycle its head may be delivered
    tag: object = None
    delivered: list = field(default_factory=list)  # cycle of each delivered flit
    dropped: bool = False

    @property
    def cls(self):
        return self.flits[0].cls

    @property
    def done(self):
        return len(self.delivered) == len(self.flits)


@dataclass
class OutPacket:
    """A packet the memory tile sent, as the network closed it."""

    flits: list
    ident: int
    sent: list = field(default_factory=list)  # cycle of each flit
    closed_by_reset: bool = False
    due: int = 0

    @property
    def cls(self):
        return self.flits[0].cls

    @property
    def header(self):
        return self.flits[0].data

    @property
    def poisoned(self):
        return any(flit.poison for flit in self.flits)


class Filter:
    """Outgoing packets kept back (hold) or lost (drop) by the testbench."""

    def __init__(self, predicate, limit, drop):
        self.predicate = predicate
        self.limit = limit
        self.drop = drop
        self.packets = []
        self.active = True

    def takes(self, packet):
        if not self.active or (self.limit is not None and len(self.packets) >= self.limit):
            return False
        if not self.predicate(packet):
            return False
        self.packets.append(packet)
        return True


class HomeNetwork:
    """Network side of the memory tile's link: three classes with their own credits.

    Packets sent toward the memory tile wait latency plus a random jitter and then go out in any order
    within their class; the flits of one packet stay together in their class while the classes interleave.
    Packets the memory tile sends are checked against the link rules, taken into an input buffer of credits
    flits per class that drains with probability 1 - stall per cycle, and handed to the listeners once
    whole. A reset of the memory tile discards what is on its way in, closes what it was sending with a
    poisoned tail and restarts the credit exchange after the walk.
    """

    def __init__(self, seed=1, latency=4, jitter=8, credits=8, stall=0.0, gaps=0.0, log=None):
        assert 1 <= credits <= MAX_ADVERTISED
        self.rng = random.Random(seed * 7919 + 3)
        self.latency = latency
        self.jitter = jitter
        self.credits = credits  # credits given to the memory tile's output per class
        self.stall = [stall] * CLASSES  # chance per cycle that a class's input buffer does not drain
        self.gaps = gaps  # chance of an idle cycle on the way in
        self.log = log or logging.getLogger("cocotb.tb.network")
        self.cycle = 0
        self.violations = []
        self.listeners = []  # called with each whole OutPacket at its due cycle
        self.dropped_listeners = []  # called with each InPacket the network discards
        self.filters = []
        self.in_holds = []  # InFilter of packets kept back on their way in
        self.arrived = []  # packets whose tail the memory tile took at the last edge
        self.whole = []  # packets the memory tile finished sending at the last edge
        self._tail_driven = None
        self.sent_in = []  # every InPacket
        self.received = []  # every OutPacket, whole
        self.flits_in = [0] * CLASSES
        self.flits_out = [0] * CLASSES
        self.credits_from_tile = [0] * CLASSES
        self.credit_cycles = []  # (cycle, noc_in_credit) of every cycle with a credit returned
        self.first_credit_cycle = None
        self.resets = 0
        self._ident = 0
        self.in_reset = True
        self.powered = False
        self.last_rst_n = 0
        self._clear()

    def _clear(self):
        # packets waiting for the memory tile's input, per class; class 3 only for tests, sent without credit
        self.pending = [[] for _ in range(CLASSES + 1)]
        self.delivering = [None] * (CLASSES + 1)
        self.to_tile = [0] * CLASSES  # credits held for the memory tile's input
        self.tile_credits = [0] * CLASSES  # credits the memory tile holds for its output
        self.credit_returns = [0] * CLASSES  # credits still to pulse on noc_out_credit
        self.ingress = [deque() for _ in range(CLASSES)]  # flits of the memory tile not yet drained
        self.open = [None] * CLASSES
        self.outbox = []  # whole packets waiting for their due cycle

    def violation(self, text):
        self.log.error("link, cycle %d: %s", self.cycle, text)
        self.violations.append((self.cycle, text))

    # TOWARD THE MEMORY TILE

    def send(self, flits, tag=None, delay=None, at_open=False):
        """Queue a packet toward the memory tile; it may overtake others of its class. With at_open, a
        packet queued in the reset or walk waits for the first credit instead of being discarded."""
        self._ident += 1
        extra = self.rng.randint(0, self.jitter) if delay is None else delay
        due = self.cycle + (0 if at_open else self.latency + extra)
        packet = InPacket(list(flits), self._ident, self.cycle, due, tag)
        self.sent_in.append(packet)
        if self.in_reset and not at_open:
            self._drop(packet)
            return packet
        for entry in self.in_holds:
            if entry.takes(packet):
                return packet
        self.pending[packet.cls].append(packet)
        return packet

    def hold_in(self, predicate, limit=None):
        """Keep back packets on their way in that predicate(InPacket) accepts, until release_in()."""
        entry = Filter(predicate, limit, drop=False)
        self.in_holds.append(entry)
        return entry

    def release_in(self, entry, count=None):
        """Let held packets go (the first count of them), in the order they were held."""
        packets = entry.packets if count is None else entry.packets[:count]
        entry.packets = entry.packets[len(packets) :]
        if count is None:
            entry.active = False
            if entry in self.in_holds:
                self.in_holds.remove(entry)
        for packet in packets:
            packet.due = self.cycle
            if self.in_reset:
                self._drop(packet)
            else:
                self.pending[packet.cls].append(packet)
        return packets

    def _drop(self, packet):
        packet.dropped = True
        for listener in self.dropped_listeners:
            listener(packet)

    def _deliver(self):
        drive = LinkDrive()
        for cls in range(CLASSES):
            if self.credit_returns[cls]:
                self.credit_returns[cls] -= 1
                self.tile_credits[cls] += 1
                drive.out_credit |= 1 << cls
        if self.in_reset or (self.gaps and self.rng.random() < self.gaps):
            return drive
        candidates = []
        for cls in range(CLASSES + 1):
            if cls < CLASSES and self.to_tile[cls] <= 0:
                continue
            if self.delivering[cls] is not None:
                candidates.append(self.delivering[cls])
                continue
            ready = [packet for packet in self.pending[cls] if packet.due <= self.cycle]
            if ready:
                candidates.append(self.rng.choice(ready))
        if not candidates:
            return drive
        packet = self.rng.choice(candidates)
        cls = packet.cls
        if self.delivering[cls] is None:
            self.pending[cls].remove(packet)
            self.delivering[cls] = packet
        flit = packet.flits[len(packet.delivered)]
        packet.delivered.append(self.cycle)
        if cls < CLASSES:
            self.to_tile[cls] -= 1
            self.flits_in[cls] += 1
        drive.valid = 1
        drive.cls = flit.cls
        drive.head = flit.head
        drive.tail = flit.tail
        drive.poison = flit.poison
        drive.data = flit.data
        if packet.done:
            self.delivering[cls] = None
            self._tail_driven = packet
        return drive

    # FROM THE MEMORY TILE

    def _receive(self, sample):
        cls = sample.cls
        if self.in_reset:
            self.violation("flit sent during reset or the walk")
            return
        if cls >= CLASSES:
            self.violation("flit of class 3")
            return
        if self.tile_credits[cls] <= 0:
            self.violation(f"{CLASS_NAMES[cls]} flit sent without a credit")
        else:
            self.tile_credits[cls] -= 1
        self.ingress[cls].append(self.cycle)
        self.flits_out[cls] += 1
        flit = Flit(cls, sample.head, sample.tail, sample.poison, sample.data)
        packet = self.open[cls]
        if flit.head:
            if packet is not None:
                self.violation(f"{CLASS_NAMES[cls]} head inside packet #{packet.ident}")
            self._ident += 1
            packet = OutPacket([], self._ident)
            self.open[cls] = packet
        elif packet is None:
            self.violation(f"{CLASS_NAMES[cls]} flit outside a packet")
            return
        packet.flits.append(flit)
        packet.sent.append(self.cycle - 1)
        if flit.tail:
            self.open[cls] = None
            self._whole(packet)

    def _whole(self, packet):
        packet.due = self.cycle + self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        self.received.append(packet)
        self.whole.append(packet)
        for entry in self.filters:
            if entry.takes(packet):
                return
        self.outbox.append(packet)

    def _drain(self):
        for cls in range(CLASSES):
            queue = self.ingress[cls]
            if queue and queue[0] < self.cycle and not (self.stall[cls] and self.rng.random() < self.stall[cls]):
                queue.popleft()
                self.credit_returns[cls] += 1

    def _hand_over(self):
        due = [packet for packet in self.outbox if packet.due <= self.cycle]
        if not due:
            return
        self.outbox = [packet for packet in self.outbox if packet.due > self.cycle]
        self.rng.shuffle(due)
        for packet in due:
            for listener in self.listeners:
                listener(packet)

    def _credits(self, sample, was_high):
        if not sample.in_credit:
            return
        if not sample.rst_n and not was_high:
            self.violation("credit returned during reset")
            return
        if self.in_reset:
            # the first credit after reset ends the walk; the exchange restarts from zero
            self.in_reset = False
            self.first_credit_cycle = self.cycle
            self.to_tile = [0] * CLASSES
            self.tile_credits = [0] * CLASSES
            self.credit_returns = [self.credits] * CLASSES
        if sample.in_credit >> 3:
            self.violation("credit of class 3")
        self.credit_cycles.append((self.cycle, sample.in_credit))
        for cls in range(CLASSES):
            if sample.in_credit >> cls & 1:
                self.to_tile[cls] += 1
                self.credits_from_tile[cls] += 1
                if self.to_tile[cls] > INPUT_FLITS:
                    self.violation(f"more {CLASS_NAMES[cls]} credits returned than the input buffer holds")

    def _reset_start(self):
        self.resets += 1
        self.log.info("link: memory tile enters reset at cycle %d", self.cycle)
        cut = self.delivering[CLASSES]
        if cut is not None:
            self._drop(cut)
        for cls in range(CLASSES):
            packet = self.open[cls]
            if packet is not None:
                packet.flits.append(Flit(cls, 0, 1, 1, 0))
                packet.sent.append(self.cycle)
                packet.closed_by_reset = True
                self.open[cls] = None
                self._whole(packet)
            cut = self.delivering[cls]
            if cut is not None:
                # a flit driven in the cycle reset fell is lost at the memory tile as well
                while cut.delivered and cut.delivered[-1] >= self.cycle - 1:
                    cut.delivered.pop()
                self._drop(cut)
            for packet in self.pending[cls]:
                self._drop(packet)
        for packet in self.pending[CLASSES]:
            self._drop(packet)
        outbox = self.outbox
        self._clear()
        self.outbox = outbox
        self.in_reset = True

    def step(self, cycle, sample):
        """One clock edge: sample is what the memory tile drove before it; returns what to drive after it."""
        self.cycle = cycle
        if not self.powered:
            self.powered = True
            self.last_rst_n = sample.rst_n
            return LinkDrive()
        was_high = self.last_rst_n
        self.last_rst_n = sample.rst_n
        self.arrived = []
        self.whole = []
        # a tail driven before this edge is in the memory tile's input unless the reset took it
        tail, self._tail_driven = self._tail_driven, None
        if tail is not None and sample.rst_n:
            self.arrived.append(tail)
        elif tail is not None:
            tail.delivered.pop()
            self._drop(tail)
        # the cycle rst_ni falls still carries what the memory tile drove before it saw the reset
        if sample.valid:
            self._receive(sample)
        self._credits(sample, was_high)
        if was_high and not sample.rst_n:
            self._reset_start()
        self._drain()
        self._hand_over()
        return self._deliver()

    # TESTBENCH CONTROLS

    def hold(self, predicate, limit=None):
        """Keep back outgoing packets that predicate(OutPacket) accepts, until release()."""
        entry = Filter(predicate, limit, drop=False)
        self.filters.append(entry)
        return entry

    def drop(self, predicate, limit=None):
        """Lose outgoing packets that predicate accepts, as a reset of their destination would."""
        entry = Filter(predicate, limit, drop=True)
        self.filters.append(entry)
        return entry

    def release(self, entry):
        entry.active = False
        if entry in self.filters:
            self.filters.remove(entry)
        if not entry.drop:
            for packet in entry.packets:
                packet.due = self.cycle
                self.outbox.append(packet)

    def block(self, cls, blocked=True):
        """Stop (or restart) draining one class of the memory tile's output."""
        self.stall[cls] = 1.0 if blocked else 0.0

    def set_stall(self, stall):
        self.stall = [stall] * CLASSES

    # QUERIES

    def in_flight(self):
        inbound = sum(len(queue) for queue in self.pending) + sum(packet is not None for packet in self.delivering)
        inbound += int(self._tail_driven is not None)
        return inbound + len(self.outbox) + sum(packet is not None for packet in self.open)

    def idle(self):
        return not self.in_flight() and not any(self.ingress)

    def leftovers(self):
        """What a quiet link still holds beyond its resting state, as text."""
        problems = []
        if self.in_reset:
            return problems
        for cls in range(CLASSES):
            if self.pending[cls] or self.delivering[cls] or self.open[cls] or self.ingress[cls]:
                problems.append(f"{CLASS_NAMES[cls]}: packets left on the link")
            if self.to_tile[cls] != INPUT_FLITS:
                problems.append(f"{CLASS_NAMES[cls]}: network holds {self.to_tile[cls]} credits of the input")
            if self.tile_credits[cls] + self.credit_returns[cls] != self.credits:
                problems.append(f"{CLASS_NAMES[cls]}: memory tile holds {self.tile_credits[cls]} output credits")
        return problems


class LinkPins:
    """The noc_* pins and rst_ni of scn_mem_top."""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        dut = self.dut
        dut.noc_in_valid.value = 0
        dut.noc_in_class.value = 0
        dut.noc_in_head.value = 0
        dut.noc_in_tail.value = 0
        dut.noc_in_poison.value = 0
        dut.noc_in_data.value = 0
        dut.noc_out_credit.value = 0

    def sample(self):
        dut = self.dut
        valid = int(dut.noc_out_valid.value)
        return LinkSample(
            valid=valid,
            cls=int(dut.noc_out_class.value) if valid else 0,
            head=int(dut.noc_out_head.value) if valid else 0,
            tail=int(dut.noc_out_tail.value) if valid else 0,
            poison=int(dut.noc_out_poison.value) if valid else 0,
            data=int(dut.noc_out_data.value) if valid else 0,
            in_credit=int(dut.noc_in_credit.value),
            rst_n=int(dut.rst_ni.value),
        )

    def drive(self, drive):
        dut = self.dut
        dut.noc_in_valid.value = drive.valid
        if drive.valid:
            dut.noc_in_class.value = drive.cls
            dut.noc_in_head.value = drive.head
            dut.noc_in_tail.value = drive.tail
            dut.noc_in_poison.value = drive.poison
            dut.noc_in_data.value = drive.data
        dut.noc_out_credit.value = drive.out_credit


class LinkDriver:
    """Steps the network once per clock edge against the pins."""

    def __init__(self, dut, network):
        self.pins = LinkPins(dut)
        self.network = network
        self.clock = dut.clk_i
        self.cycle = 0

    def start(self):
        self.pins.idle()
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            self.pins.drive(self.network.step(self.cycle, self.pins.sample()))
