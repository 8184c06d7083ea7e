import logging
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.model import burst as axb
from dv.model.link_tile import LinkTileModel
from dv.net.link import LinkPins, NetworkDriver
from dv.net.memory_tile import MemoryTile
from dv.net.network import Network
from dv.net.packet import make_packet

from .env import TILE_ID, TopEnv, TopTest, WatchdogExpired
from .scoreboard import CoreScoreboard

PEER_TILES = (9, 10, 11)
MEMORY_TILE = 12
NETWORK_LATENCY = 4
MEMORY_TILE_LATENCY = 20


class PeerTile:
    """Another tile on the network, played by the testbench: it sends the packets a test gives it and keeps
    every packet the tile under test sends to it."""

    def __init__(self, log):
        self.tile = None
        self.log = log
        self.received = []
        self.outbox = []
        self.listeners = []

    def send(self, header, payload=None, poison_flits=()):
        self.outbox.append(make_packet(header, payload, poison_flits))

    def receive(self, packet, cycle):
        self.log.info("peer %d got %s", self.tile, packet)
        self.received.append(packet)
        for listener in self.listeners:
            listener(packet)

    def poll(self, cycle):
        ready, self.outbox = self.outbox, []
        return ready


class LinkScoreboard(CoreScoreboard):
    """Core scoreboard that leaves free the bytes a reply or loopback packet may still be changing.

    A test marks such a range unsettled when the model has already applied the packet, polls it until it
    reads as the model says, and settles it again.
    """

    def reset(self):
        super().reset()
        self.unsettled = []

    def unsettle(self, addr, nbytes):
        self.unsettled.append((addr, addr + nbytes))

    def settle(self, addr=None):
        self.unsettled = [] if addr is None else [span for span in self.unsettled if span[0] != addr]

    def _free_bits(self, beat):
        row = beat.addr - beat.addr % axb.BUS_BYTES
        bits = 0
        for lane in range(beat.lane_lo, beat.lane_hi + 1):
            if any(low <= row + lane < high for low, high in self.unsettled):
                bits |= 0xFF << (8 * lane)
        return bits

    def _evaluate_read(self, ar, log=True):
        result = super()._evaluate_read(ar, log)
        if not self.unsettled:
            return result
        beats = axb.beats(ar.addr, ar.len, ar.size, ar.burst if ar.burst in (0, 1, 2) else 1)
        for options, beat in zip(result, beats):
            free = self._free_bits(beat)
            options[:] = [(resp, lanes, mask, ignore | free) for resp, lanes, mask, ignore in options]
        return result


class LinkTopEnv(TopEnv):
    """The single-tile environment with the tile's link joined to a network model, peer tiles and a memory tile."""

    model_class = LinkTileModel
    scoreboard_class = LinkScoreboard

    def build_phase(self):
        super().build_phase()
        self.network = None
        self.driver = None
        self.peers = {}
        self.memory_tile = None
        self.checked_packets = 0

    def start(self):
        super().start()
        log = logging.getLogger("cocotb.network")
        log.setLevel(logging.WARNING)
        self.network = Network([TILE_ID], latency=NETWORK_LATENCY, seed=self.seed, log=log)
        for tile in PEER_TILES:
            peer = PeerTile(logging.getLogger(f"cocotb.peer{tile}"))
            self.network.attach_model(tile, peer)
            self.peers[tile] = peer
        self.memory_tile = MemoryTile(latency=MEMORY_TILE_LATENCY, log=logging.getLogger("cocotb.memory_tile"))
        self.network.attach_model(MEMORY_TILE, self.memory_tile)
        self.driver = NetworkDriver(self.dut.clk_i, {TILE_ID: LinkPins(self.dut, "")}, self.network)
        self.driver.start()

    # PACKETS INTO THE TILE

    def send(self, header, payload=None):
        """A packet from a peer tile: the model receives it now, the tile when the network delivers it."""
        self.log.info("peer %d sends %s", header.source_tile, header)
        self.peers[header.source_tile].send(header, payload)
        self.model.receive(header, payload)

    def inject(self, header, payload=None):
        """A packet from a peer that the model does not see (its outcome is checked by the test)."""
        self.peers[header.source_tile].send(header, payload)

    def received(self):
        return [packet for peer in self.peers.values() for packet in peer.received]

    # PACKETS OUT OF THE TILE

    async def wait_packets(self, count, limit=20000):
        """Until the peers hold count packets and the network is idle."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if len(self.received()) >= count and self.network.idle():
                return
        raise WatchdogExpired(f"{len(self.received())} packets reached the peers in {limit} cycles, "
                              f"{count} expected")

    async def check_sent(self, quiet=40, limit=20000):
        """Every packet the model expects has left the tile, and no other: then both lists are cleared."""
        await self.wait_packets(len(self.model.sent), limit)
        await ClockCycles(self.dut.clk_i, quiet)
        seen = Counter()
        shown = {}
        for packet in self.received():
            header = packet.header
            payload = packet.payload()[0] if len(packet.flits) > 1 else None
            key = (header.pack(), payload)
            seen[key] += 1
            shown[key] = f"{header} payload {payload.hex() if payload else '-'}"
        expected = Counter()
        for sent in self.model.sent:
            key = sent.key()
            expected[key] += 1
            shown.setdefault(key, f"{sent.header} payload {sent.payload.hex() if sent.payload else '-'}")
        missing = expected - seen
        extra = seen - expected
        if missing or extra:
            lines = [f"missing: {shown[key]}" for key in list(missing)[:6]]
            lines += [f"unexpected: {shown[key]}" for key in list(extra)[:6]]
            raise AssertionError("packets sent by the tile differ from the model:\n" + "\n".join(lines))
        self.checked_packets += sum(expected.values())
        self.model.sent.clear()
        for peer in self.peers.values():
            peer.received.clear()

    # UNSETTLED BYTES

    async def poll_until_model(self, addr, nbytes, size=5, limit=200, domain=3, gap=8):
        """Read a range until it equals the model, then check it normally from then on."""
        self.scoreboard.unsettle(addr, nbytes)
        data = None
        for _ in range(limit):
            length = _beats(addr, nbytes, size)
            event = self.axi.init_read(addr, nbytes, arid=7, size=size, user=domain)
            await self.wait_for(event, f"poll of {addr:#x}")
            data = event.data.data
            expected = self.model.read_burst(addr, length - 1, size, axb.INCR, domain, False, False)
            if _lanes_equal(addr, data, expected, size):
                self.scoreboard.settle(addr)
                return data
            await ClockCycles(self.dut.clk_i, gap)
        raise AssertionError(f"{addr:#x}: read {data.hex() if data else None} after {limit} polls, the model "
                             f"expects {_expected_hex(addr, nbytes, self.model, size, domain)}")

    def link_problems(self):
        problems = []
        if self.network.violations:
            problems.append(f"link protocol: {self.network.violations[:4]}")
        if self.network.format_violations:
            problems.append("packet format: " + "; ".join(
                f"{packet}: {errors}" for packet, errors in self.network.format_violations[:4]))
        left = [str(packet) for packet in self.received()]
        if left:
            problems.append(f"packets from the tile not checked against the model: {left[:4]}")
        if self.model.sent:
            problems.append("packets the model expects and the tile never sent: "
                            + "; ".join(str(sent.header) for sent in self.model.sent[:4]))
        if self.memory_tile.errors:
            problems.append(f"memory tile: {self.memory_tile.errors[:4]}")
        return problems


def _lanes_equal(addr, data, expected, size):
    """Read data (bytes from addr) against the model's beats (lane data, lane mask, free bits)."""
    position = 0
    for resp, lanes, mask, ignore in expected:
        if resp != 0 or lanes is None:
            return False
        for lane in range(32):
            if not mask >> lane & 1:
                continue
            if position >= len(data):
                return True
            if not (ignore >> (8 * lane)) & 0xFF == 0xFF and data[position] != lanes[lane]:
                return False
            position += 1
    return True


def _beats(addr, nbytes, size):
    return (addr % (1 << size) + nbytes + (1 << size) - 1) >> size


def _expected_hex(addr, nbytes, model, size, domain):
    length = _beats(addr, nbytes, size)
    beats = model.read_burst(addr, length - 1, size, axb.INCR, domain, False, False)
    out = bytearray()
    for resp, lanes, mask, _ in beats:
        for lane in range(32):
            if mask >> lane & 1 and lanes is not None:
                out.append(lanes[lane])
    return out[:nbytes].hex()


class LinkTest(TopTest):
    """Top-level test with the link driven: at the end no packet may be left unchecked."""

    env_class = LinkTopEnv

    async def run_phase(self):
        await super().run_phase()
        problems = self.env.link_problems()
        cocotb.log.info("%d packets from the tile checked against the model", self.env.checked_packets)
        assert not problems, "\n".join(problems)
