"""Packets of the network link as the interface specification lays them out."""

from dataclasses import dataclass, field, fields

WRITE, READ, ACK, RDATA = 0, 1, 2, 3
ROW = 32
BLOCK = 256

# (name, lsb, width) of the header flit
HEADER_LAYOUT = (
    ("dest_tile", 0, 7),
    ("source_tile", 7, 7),
    ("opcode", 14, 3),
    ("length", 17, 9),
    ("domain", 26, 4),
    ("target", 30, 40),
    ("ack_addr", 70, 40),
    ("return_addr", 110, 40),
    ("core_tag", 150, 8),
    ("incarnation", 158, 8),
    ("core", 166, 1),
    ("error", 167, 1),
    ("failure", 168, 1),
)


@dataclass
class Header:
    dest_tile: int = 0
    source_tile: int = 0
    opcode: int = WRITE
    length: int = 0  # bytes minus one
    domain: int = 0
    target: int = 0
    ack_addr: int = 0
    return_addr: int = 0
    core_tag: int = 0
    incarnation: int = 0
    core: int = 0
    error: int = 0
    failure: int = 0

    def pack(self):
        word = 0
        for name, lsb, width in HEADER_LAYOUT:
            word |= (getattr(self, name) & ((1 << width) - 1)) << lsb
        return word

    @classmethod
    def unpack(cls, word):
        return cls(**{name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in HEADER_LAYOUT})

    def copy(self, **changes):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(changes)
        return Header(**values)


@dataclass
class Flit:
    head: int
    tail: int
    poison: int
    data: int


@dataclass
class Packet:
    header: Header
    payload: bytes = b""
    flits: list = field(default_factory=list)
    label: str = ""


def data_flit_count(lane, length_field):
    return ((lane & 31) + length_field) // ROW + 1


def payload_rows(address, payload):
    """Data flit words of a payload aligned to its address."""
    lane = address % ROW
    count = data_flit_count(lane, len(payload) - 1)
    buffer = bytearray(count * ROW)
    buffer[lane : lane + len(payload)] = payload
    return [int.from_bytes(buffer[k * ROW : (k + 1) * ROW], "little") for k in range(count)]


def build(header, payload=b"", data_flits=True, label=""):
    """Head flit and data flits; READ, ACK and failure RDATA without data are one flit."""
    rows = payload_rows(header.target, payload) if (data_flits and payload) else []
    flits = [Flit(1, int(not rows), 0, header.pack())]
    for index, row in enumerate(rows):
        flits.append(Flit(0, int(index == len(rows) - 1), 0, row))
    return Packet(header, payload, flits, label)


def cut(packet, keep_data):
    """The network's close of a packet cut by a reset: one extra poisoned tail."""
    flits = [Flit(f.head, 0, f.poison, f.data) for f in packet.flits[: 1 + keep_data]]
    flits.append(Flit(0, 1, 1, 0))
    return Packet(packet.header, packet.payload, flits, packet.label + " cut")


def window(tile, offset):
    return (1 << 39) | (tile << 32) | offset
