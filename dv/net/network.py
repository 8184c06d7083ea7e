"""Cycle model of the network that joins tiles through their link ports."""

import logging
import random
from collections import deque
from dataclasses import dataclass, field

from .packet import NUM_CLASSES, Flit, Header, Packet, format_errors

MAX_ADVERTISED = 31
TILE_INPUT_FLITS = 8


@dataclass
class LinkOut:
    """What a tile drives toward the network in one cycle."""

    valid: int = 0
    cls: int = 0
    head: int = 0
    tail: int = 0
    poison: int = 0
    data: int = 0
    in_credit: int = 0  # noc_in_credit, one bit per class
    rst_n: int = 1


@dataclass
class LinkIn:
    """What the network drives toward a tile in one cycle."""

    valid: int = 0
    cls: int = 0
    head: int = 0
    tail: int = 0
    poison: int = 0
    data: int = 0
    out_credit: int = 0  # noc_out_credit, one bit per class


@dataclass
class LinkStats:
    sent_flits: list = field(default_factory=lambda: [0, 0])
    sent_packets: list = field(default_factory=lambda: [0, 0])
    delivered_flits: list = field(default_factory=lambda: [0, 0])
    delivered_packets: list = field(default_factory=lambda: [0, 0])
    credits_to_tile: list = field(default_factory=lambda: [0, 0])
    credits_from_tile: list = field(default_factory=lambda: [0, 0])
    discarded_flits: int = 0
    discarded_packets: int = 0
    poisoned_tails: int = 0
    resets: int = 0


class Hold:
    """Packets kept back by the testbench, for late or aligned delivery."""

    def __init__(self, predicate, limit=None):
        self.predicate = predicate
        self.limit = limit
        self.packets = []
        self.matched = 0
        self.active = True

    def matches(self, packet):
        if self.limit is not None and self.matched >= self.limit:
            return False
        if not self.predicate(packet.header):
            return False
        self.matched += 1
        return True


class Pause:
    """Delivery of a matching packet stopped after its first flits until resume()."""

    def __init__(self, predicate, after):
        self.predicate = predicate
        self.after = after
        self.packet = None
        self.active = True


class TileLink:
    """Network side of one tile's two links."""

    def __init__(self, tile):
        self.tile = tile
        self.stats = LinkStats()
        self.last_rst_n = 0
        self.blocked = False  # the network takes nothing from the tile's output, so it returns no credit
        self.powered = False  # no clock edge seen yet, so outputs still hold their initial values
        self.in_reset = True
        self.walk_done = False
        self.clear()

    def clear(self):
        self.tile_credits = [0, 0]  # credits the tile holds for its output
        self.credit_returns = [0, 0]  # credits still to pulse on noc_out_credit
        self.ingress = [deque(), deque()]  # (flit index, packet) in the network's input buffer
        self.open = [None, None]  # packet being received, per class
        self.dest_credits = [0, 0]  # credits the network holds for the tile's input
        self.delivering = [None, None]  # packet being delivered, per class
        self.queued = [[], []]  # packets waiting for the tile's input, per class


class Network:
    """Credit links, cut-through delivery, reordering within a class, tile resets.

    step() is called once per clock edge with what every tile drove in the cycle before the edge, and
    returns what the network drives in the cycle after it.
    """

    def __init__(self, tiles, latency=4, depth=8, jitter=0, seed=1, stall=0.0, log=None):
        assert 1 <= latency
        assert 1 <= depth <= MAX_ADVERTISED
        self.tiles = list(tiles)
        self.latency = latency
        self.depth = depth
        self.jitter = jitter  # extra head delay per packet, up to this many cycles
        self.stall = stall  # chance per cycle that an input buffer does not drain
        self.rng = random.Random(seed)
        self.log = log or logging.getLogger("cocotb.network")
        self.links = {tile: TileLink(tile) for tile in self.tiles}
        self.models = {}
        self.model_queues = {}
        self.packets = []
        self.violations = []
        self.format_violations = []
        self.on_sent = []
        self.on_delivered = []
        self.on_dropped = []
        self.cycle = 0
        self._idents = 0
        self.holds = []
        self.pauses = []
        self._first_live = 0

    # ATTACHMENT

    def attach_model(self, tile, model):
        """A Python endpoint (memory tile) at a tile number with no link of its own."""
        assert tile not in self.links
        self.models[tile] = model
        self.model_queues[tile] = []
        model.tile = tile

    def stats(self, tile):
        return self.links[tile].stats

    def violation(self, text):
        self.log.error("network: cycle %d: %s", self.cycle, text)
        self.violations.append((self.cycle, text))

    # CYCLE

    def step(self, cycle, outs):
        """outs: tile -> LinkOut sampled at the edge that starts cycle; returns tile -> LinkIn."""
        self.cycle = cycle
        for tile in self.tiles:
            self._receive(tile, outs[tile])
        for tile in self.tiles:
            self._credits_in(tile, outs[tile])
        for tile in self.tiles:
            self._drain(tile)
        for tile, model in self.models.items():
            for flits in model.poll(cycle):
                self._inject(tile, flits)
        ins = {}
        for tile in self.tiles:
            ins[tile] = self._deliver(tile)
        for tile in self.models:
            self._deliver_model(tile)
        return ins

    # RECEIVE FROM A TILE

    def _receive(self, tile, out):
        link = self.links[tile]
        if not link.powered:
            # a synchronous reset acts from the first edge on, so the first sample shows the initial state
            link.powered = True
            link.last_rst_n = out.rst_n
            return
        was_high = link.last_rst_n
        link.last_rst_n = out.rst_n
        if out.valid:
            if link.in_reset:
                self.violation(f"tile {tile} sent a flit while in reset or before the credit exchange restarted")
            else:
                self._accept(tile, out)
        # the cycle rst_ni falls still carries what the tile drove before it saw the reset
        if was_high and not out.rst_n:
            self._reset_start(tile)
        elif not out.rst_n and out.in_credit:
            self.violation(f"tile {tile} returned a credit while in reset")

    def _accept(self, tile, out):
        link = self.links[tile]
        cls = out.cls
        if link.tile_credits[cls] <= 0:
            self.violation(f"tile {tile} sent a class {cls} flit without a credit")
        else:
            link.tile_credits[cls] -= 1
        if len(link.ingress[cls]) >= self.depth:
            self.violation(f"tile {tile} overflowed the network input buffer of class {cls}")
        flit = Flit(cls, out.head, out.tail, out.poison, out.data)
        packet = link.open[cls]
        if flit.head:
            if packet is not None:
                self.violation(f"tile {tile} started a class {cls} packet inside packet #{packet.ident}")
                self._close(tile, cls, reason="cut by a new head")
            packet = self._new_packet(tile, cls)
            link.open[cls] = packet
        elif packet is None:
            self.violation(f"tile {tile} sent a class {cls} flit outside a packet")
            return
        index = len(packet.flits)
        packet.flits.append(flit)
        packet.sent_cycles.append(self.cycle - 1)
        packet.ready.append(None)
        link.stats.sent_flits[cls] += 1
        link.ingress[cls].append((index, packet, self.cycle))
        if index == 0:
            self._route(packet)
        if flit.tail:
            link.open[cls] = None
            self._sent(packet)

    def _new_packet(self, source, cls):
        self._idents += 1
        packet = Packet(source=source, cls=cls, ident=self._idents)
        packet.ready = []
        packet.jitter = self.rng.randint(0, self.jitter) if self.jitter else 0
        self.packets.append(packet)
        return packet

    def _route(self, packet):
        dest = packet.header.dest_tile if packet.forced_dest is None else packet.forced_dest
        packet.dest = dest
        for pause in self.pauses:
            if pause.packet is None and pause.predicate(packet.header):
                pause.packet = packet
                packet.pause = pause
                self.pauses.remove(pause)
                break
        for hold in self.holds:
            if hold.active and hold.matches(packet):
                hold.packets.append(packet)
                packet.held = True
                return
        if dest in self.models:
            self.model_queues[dest].append(packet)
            return
        link = self.links.get(dest)
        if link is None:
            self.violation(f"packet #{packet.ident} to tile {dest}, which is not attached")
            packet.dropped = True
        elif link.in_reset:
            packet.dropped = True
        else:
            link.queued[packet.cls].append(packet)

    def _sent(self, packet):
        if packet.source in self.links:
            self.links[packet.source].stats.sent_packets[packet.cls] += 1
        errors = format_errors(packet)
        if errors:
            self.format_violations.append((packet, errors))
            self.log.error("network: packet %s breaks: %s", packet, "; ".join(errors))
        for listener in self.on_sent:
            listener(packet)

    def _close(self, tile, cls, reason):
        """The network's own tail (poisoned) closes a packet its sender cut."""
        link = self.links[tile]
        packet = link.open[cls]
        link.open[cls] = None
        packet.flits.append(Flit(cls, 0, 1, 1, 0))
        packet.sent_cycles.append(self.cycle - 1)
        packet.ready.append(self.cycle)
        packet.closed_by_reset = True
        link.stats.poisoned_tails += 1
        self.log.info("network: closed packet #%d of tile %d (%s)", packet.ident, tile, reason)
        self._sent(packet)

    def _inject(self, tile, flits):
        packet = self._new_packet(tile, flits[0].cls)
        packet.flits = list(flits)
        packet.sent_cycles = [self.cycle] * len(flits)
        packet.ready = [self.cycle] * len(flits)
        self._route(packet)
        self._sent(packet)

    # TESTBENCH PACKETS AND HOLDS

    def inject(self, flits, dest=None):
        """A packet made by the testbench, entering the network as if sent by its header's source tile, and
        delivered to dest if given, else to its header's destination.

        It takes no link credit and is left out of the link statistics and of the scoreboards.
        """
        header = Header.unpack(flits[0].data)
        packet = self._new_packet(header.source_tile, flits[0].cls)
        packet.injected = True
        packet.forced_dest = dest
        packet.flits = list(flits)
        packet.sent_cycles = [self.cycle] * len(flits)
        packet.ready = [self.cycle] * len(flits)
        self._route(packet)
        return packet

    def hold(self, predicate, limit=None):
        """Keep back packets whose header matches until release(); up to limit packets, then stop matching."""
        hold = Hold(predicate, limit)
        self.holds.append(hold)
        return hold

    def release(self, hold, count=None):
        """Route held packets now (the first count of them), as if they had just reached the destination."""
        packets = hold.packets if count is None else hold.packets[:count]
        hold.packets = hold.packets[len(packets):]
        if count is None:
            hold.active = False
        for packet in packets:
            packet.held = False
            packet.released = self.cycle
            for index in range(len(packet.ready)):
                packet.sent_cycles[index] = max(packet.sent_cycles[index], self.cycle - self.latency)
            self._route_now(packet)
        if not hold.active and not hold.packets and hold in self.holds:
            self.holds.remove(hold)
        return packets

    def pause(self, predicate, after):
        """Stop the next packet whose header matches after its first after flits have been delivered, until
        resume(). The rest of its class waits behind it, as on a link whose sender stalls mid-packet."""
        pause = Pause(predicate, after)
        self.pauses.append(pause)
        return pause

    @staticmethod
    def resume(pause):
        pause.active = False

    def _route_now(self, packet):
        saved, self.holds = self.holds, []
        try:
            self._route(packet)
        finally:
            self.holds = saved

    # CREDITS

    def _credits_in(self, tile, out):
        link = self.links[tile]
        if not out.rst_n or not out.in_credit:
            return
        if link.in_reset:
            # the first credit after reset ends the walk, and the exchange restarts from zero
            link.in_reset = False
            link.walk_done = True
            link.dest_credits = [0, 0]
            link.tile_credits = [0, 0]
            link.credit_returns = [self.depth, self.depth]
        for cls in range(NUM_CLASSES):
            if out.in_credit >> cls & 1:
                link.dest_credits[cls] += 1
                link.stats.credits_from_tile[cls] += 1
                if link.dest_credits[cls] > TILE_INPUT_FLITS:
                    self.violation(f"tile {tile} returned more class {cls} credits than its input buffer")

    def _drain(self, tile):
        link = self.links[tile]
        for cls in range(NUM_CLASSES):
            queue = link.ingress[cls]
            stalled = link.blocked or (self.stall and self.rng.random() < self.stall)
            if queue and queue[0][2] < self.cycle and not stalled:
                index, packet, _ = queue.popleft()
                packet.ready[index] = self.cycle
                link.credit_returns[cls] += 1

    # DELIVERY

    def _eligible(self, packet, index):
        if index >= len(packet.flits) or packet.ready[index] is None:
            return False
        if packet.pause is not None and packet.pause.active and index >= packet.pause.after:
            return False
        ready = packet.ready[index]
        return self.cycle >= max(ready, packet.sent_cycles[index] + self.latency + packet.jitter)

    def _deliver(self, tile):
        link = self.links[tile]
        result = LinkIn()
        for cls in range(NUM_CLASSES):
            if link.credit_returns[cls] > 0:
                link.credit_returns[cls] -= 1
                link.tile_credits[cls] += 1
                link.stats.credits_to_tile[cls] += 1
                result.out_credit |= 1 << cls
        if link.in_reset:
            return result
        candidates = []
        for cls in range(NUM_CLASSES):
            if link.dest_credits[cls] <= 0:
                continue
            packet = link.delivering[cls]
            if packet is not None:
                if self._eligible(packet, len(packet.delivered_cycles)):
                    candidates.append(packet)
                continue
            ready = [packet for packet in link.queued[cls] if self._eligible(packet, 0)]
            if ready:
                candidates.append(self.rng.choice(ready))
        if not candidates:
            return result
        packet = self.rng.choice(candidates)
        cls = packet.cls
        if link.delivering[cls] is None:
            link.queued[cls].remove(packet)
            link.delivering[cls] = packet
        flit = packet.flits[len(packet.delivered_cycles)]
        packet.delivered_cycles.append(self.cycle)
        link.dest_credits[cls] -= 1
        link.stats.delivered_flits[cls] += 1
        result.valid = 1
        result.cls = flit.cls
        result.head = flit.head
        result.tail = flit.tail
        result.poison = flit.poison
        result.data = flit.data
        if flit.tail:
            link.delivering[cls] = None
            link.stats.delivered_packets[cls] += 1
            for listener in self.on_delivered:
                listener(packet)
        return result

    def _deliver_model(self, tile):
        model = self.models[tile]
        queue = self.model_queues[tile]
        ready = []
        for packet in list(queue):
            if packet.dropped:
                queue.remove(packet)
            elif packet.complete and all(self._eligible(packet, index) for index in range(len(packet.flits))):
                queue.remove(packet)
                ready.append(packet)
        self.rng.shuffle(ready)
        for packet in ready:
            packet.delivered_cycles = [self.cycle] * len(packet.flits)
            model.receive(packet, self.cycle)
            for listener in self.on_delivered:
                listener(packet)

    # RESET OF ONE TILE

    def _reset_start(self, tile):
        link = self.links[tile]
        link.stats.resets += 1
        self.log.info("network: tile %d enters reset", tile)
        for cls in range(NUM_CLASSES):
            if link.open[cls] is not None:
                self._close(tile, cls, reason="sender reset")
            for index, packet, _ in link.ingress[cls]:
                packet.ready[index] = self.cycle
        for hold in self.holds:
            for packet in [packet for packet in hold.packets if packet.dest == tile]:
                hold.packets.remove(packet)
                packet.held = False
                self._drop(packet, link)
        for cls in range(NUM_CLASSES):
            cut = link.delivering[cls]
            if cut is not None:
                # a flit driven in the cycle reset fell was lost at the tile as well
                while cut.delivered_cycles and cut.delivered_cycles[-1] >= self.cycle - 1:
                    cut.delivered_cycles.pop()
                    link.stats.delivered_flits[cls] -= 1
                self._drop(cut, link)
            for packet in link.queued[cls]:
                self._drop(packet, link)
        link.clear()
        link.in_reset = True
        link.walk_done = False

    def _drop(self, packet, link):
        packet.dropped = True
        link.stats.discarded_packets += 1
        link.stats.discarded_flits += len(packet.flits) - len(packet.delivered_cycles)
        for listener in self.on_dropped:
            listener(packet)

    # QUERIES

    @staticmethod
    def _finished(packet):
        return packet.dropped or (packet.complete and packet.delivered)

    def in_flight(self):
        """Packets accepted and not yet delivered, dropped or held."""
        # finished packets at the front are skipped for good, so a long test does not rescan them every cycle
        while self._first_live < len(self.packets) and self._finished(self.packets[self._first_live]):
            self._first_live += 1
        return [packet for packet in self.packets[self._first_live :]
                if not packet.held and not self._finished(packet)]

    def idle(self):
        return not self.in_flight()

    def leftovers(self):
        """What a quiet network still holds beyond its resting state, as text; empty when at rest."""
        problems = []
        for tile, link in self.links.items():
            if link.in_reset:
                continue
            for cls in range(NUM_CLASSES):
                if link.ingress[cls] or link.open[cls] or link.delivering[cls] or link.queued[cls]:
                    problems.append(f"tile {tile} class {cls}: flits or packets left in the network")
                if link.dest_credits[cls] != TILE_INPUT_FLITS:
                    problems.append(f"tile {tile} class {cls}: the network holds {link.dest_credits[cls]} credits "
                                    f"of the tile's input, not {TILE_INPUT_FLITS}")
                if link.tile_credits[cls] + link.credit_returns[cls] != self.depth:
                    problems.append(f"tile {tile} class {cls}: the tile holds {link.tile_credits[cls]} output "
                                    f"credits with {link.credit_returns[cls]} to return, not {self.depth}")
        for hold in self.holds:
            if hold.packets:
                problems.append(f"{len(hold.packets)} packets still held")
        for tile, model in self.models.items():
            if self.model_queues[tile] or getattr(model, "outbox", None):
                problems.append(f"model tile {tile} has packets waiting")
        return problems

    def flits_sent(self, tile=None):
        links = [self.links[tile]] if tile is not None else self.links.values()
        return sum(sum(link.stats.sent_flits) for link in links)

    def summary(self):
        lines = []
        for tile, link in self.links.items():
            stats = link.stats
            lines.append(
                f"tile {tile}: sent {stats.sent_packets} packets {stats.sent_flits} flits, delivered "
                f"{stats.delivered_packets} packets {stats.delivered_flits} flits, discarded {stats.discarded_flits}"
                f" flits, poisoned tails {stats.poisoned_tails}, credits to {stats.credits_to_tile}"
                f" from {stats.credits_from_tile}, resets {stats.resets}"
            )
        return "\n".join(lines)
