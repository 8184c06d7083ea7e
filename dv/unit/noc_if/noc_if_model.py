"""Reference model of the link unit: what each class must deliver on the link and into the tile."""

from collections import deque
from dataclasses import dataclass, field

REQUEST = 0
REPLY = 1
NUM_CLASSES = 2
INPUT_FLITS = 8  # input buffer per class
MAX_ADVERTISED = 31  # credits the network may return per class
MAX_PACKET_FLITS = 9
FLIT_W = 256
DEST_MASK = 0x7F  # header dest_tile, bits [6:0]


@dataclass(frozen=True)
class Flit:
    head: int
    tail: int
    poison: int
    data: int


@dataclass
class Packet:
    ident: str
    cls: int
    flits: list = field(default_factory=list)

    @property
    def dest(self):
        return self.flits[0].data & DEST_MASK


def make_packet(rng, ident, cls, dest, length, tag):
    """A packet of length flits; tag (32 bits) makes every flit unique, dest lands in the header."""
    flits = []
    for index in range(length):
        data = rng.getrandbits(FLIT_W)
        data &= ~(0xFFFFFFFF << 224)
        data |= ((tag << 4) | index) << 224
        if index == 0:
            data = (data & ~DEST_MASK) | dest
        flits.append(Flit(int(index == 0), int(index == length - 1), int(rng.random() < 0.05), data))
    return Packet(ident, cls, flits)


class StreamCheck:
    """One packet stream checked flit by flit against queues of expected packets.

    A packet may come from any of the queues (the merge picks at packet boundaries), but once its head
    matched one queue's front every later flit must be the next flit of that packet.
    """

    def __init__(self, name, sources, errors):
        self.name = name
        self.sources = sources
        self.errors = errors
        self.open = None  # (packet, next index)
        self.delivered = 0

    def flit(self, cycle, flit):
        if self.open is None:
            for queue in self.sources:
                if queue and queue[0].flits[0] == flit:
                    self.open = (queue.popleft(), 0)
                    break
            else:
                fronts = [queue[0].ident if queue else None for queue in self.sources]
                self.errors.append(f"cycle {cycle}: {self.name}: flit {flit.data >> 224:#x} head={flit.head} "
                                   f"starts no expected packet (fronts {fronts})")
                return
        packet, index = self.open
        if packet.flits[index] != flit:
            self.errors.append(f"cycle {cycle}: {self.name}: packet {packet.ident} flit {index} differs "
                               f"(got {flit.data >> 224:#x} head={flit.head} tail={flit.tail})")
        index += 1
        if index == len(packet.flits):
            self.open = None
            self.delivered += 1
        else:
            self.open = (packet, index)

    def idle(self):
        return self.open is None and not any(self.sources)


class NocIfModel:
    """Expected traffic of one tile's link unit, per class.

    A packet taken from the tile's class c output goes onto the link in class c when its dest_tile is
    another tile and loops back into the class c input when it is this tile. The class c input carries
    the link's class c packets and the looped ones, each whole, merged at packet boundaries.
    """

    def __init__(self, tile, errors):
        self.tile = tile
        self.errors = errors
        self.reset()

    def reset(self):
        self.link_out = [deque() for _ in range(NUM_CLASSES)]
        self.link_in = [deque() for _ in range(NUM_CLASSES)]
        self.loop = [deque() for _ in range(NUM_CLASSES)]
        names = ("request", "reply")
        self.out_check = [StreamCheck(f"link out {names[c]}", [self.link_out[c]], self.errors)
                          for c in range(NUM_CLASSES)]
        self.in_check = [StreamCheck(f"{names[c]}_in", [self.link_in[c], self.loop[c]], self.errors)
                         for c in range(NUM_CLASSES)]

    def taken_from_tile(self, packet):
        """The unit accepted the head of packet from its class output."""
        if packet.dest == self.tile:
            self.loop[packet.cls].append(packet)
        else:
            self.link_out[packet.cls].append(packet)

    def injected(self, packet):
        """The network delivered the head of packet on the link input."""
        self.link_in[packet.cls].append(packet)

    def sent_on_link(self, cycle, cls, flit):
        self.out_check[cls].flit(cycle, flit)

    def delivered(self, cycle, cls, flit):
        self.in_check[cls].flit(cycle, flit)

    def idle(self):
        return all(check.idle() for check in self.out_check + self.in_check)

    def pending(self):
        return {
            "link_out": [len(q) for q in self.link_out],
            "link_in": [len(q) for q in self.link_in],
            "loop": [len(q) for q in self.loop],
        }
