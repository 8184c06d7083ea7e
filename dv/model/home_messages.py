"""Coherence messages and the widened header seen at the memory tile."""

from dataclasses import dataclass, field, fields

from dv.net.packet import (
    FLIT_BYTES,
    HEADER_FIELDS,
    OP_ACK,
    OP_RDATA,
    OP_READ,
    OP_WRITE,
    Flit,
    Header,
    data_flits,
    payload_flits,
)

# CLASSES
REQUEST = 0
REPLY = 1
PROBE = 2
NUM_CLASSES = 3
CLASS_NAMES = {REQUEST: "request", REPLY: "reply", PROBE: "probe"}

# OPCODES AND SUB-OPS
OP_COH_REQUEST = 4
OP_COH_PROBE = 5
OP_COH_REPLY = 6

GETS = "GETS"
GETM = "GETM"
PUTM = "PUTM"
PROBE_SHARE = "PROBE_SHARE"
PROBE_INV = "PROBE_INV"
DATA = "DATA"
PUT_ACK = "PUT_ACK"
PROBE_ACK = "PROBE_ACK"
UNBLOCK = "UNBLOCK"
READ = "READ"
WRITE = "WRITE"
ACK = "ACK"
RDATA = "RDATA"

# (opcode, sub-op) -> (kind, class)
ENCODINGS = {
    (OP_WRITE, 0): (WRITE, REQUEST),
    (OP_READ, 0): (READ, REQUEST),
    (OP_ACK, 0): (ACK, REPLY),
    (OP_RDATA, 0): (RDATA, REPLY),
    (OP_COH_REQUEST, 0): (GETS, REQUEST),
    (OP_COH_REQUEST, 1): (GETM, REQUEST),
    (OP_COH_REQUEST, 2): (PUTM, REQUEST),
    (OP_COH_PROBE, 0): (PROBE_SHARE, PROBE),
    (OP_COH_PROBE, 1): (PROBE_INV, PROBE),
    (OP_COH_REPLY, 0): (DATA, REPLY),
    (OP_COH_REPLY, 1): (PUT_ACK, REPLY),
    (OP_COH_REPLY, 2): (PROBE_ACK, REPLY),
    (OP_COH_REPLY, 3): (UNBLOCK, REPLY),
}
KIND_CODES = {kind: code for code, (kind, _) in ENCODINGS.items()}
KIND_CLASS = {kind: cls for (kind, cls) in ENCODINGS.values()}
LINE_KINDS = (PUTM, DATA, PROBE_ACK)  # carry a whole line when they carry data

GRANT_NONE = 0
GRANT_S = 1
GRANT_E = 2
GRANT_M = 3
GRANT_NAMES = {GRANT_NONE: "-", GRANT_S: "S", GRANT_E: "E", GRANT_M: "M"}

LINE_BYTES = 64
WORD_BYTES = 8
LINE_WORDS = LINE_BYTES // WORD_BYTES
ROWS_PER_LINE = LINE_BYTES // FLIT_BYTES

# ERROR CLASSES OF THE MEMORY TILE LOG
ERR_DIR_CORRECTED = 0
ERR_DIR_UNCORRECTED = 1
ERR_DRAM_READ = 2
ERR_DRAM_WRITE = 3
ERR_UNKNOWN_TILE = 4
ERR_STALE_REPLY = 5
ERR_POISON = 6
ERR_MALFORMED = 7
ERR_PROBE_TIMEOUT = 8
ERR_UNBLOCK_TIMEOUT = 9
ERR_RECOVERY = 10
ERR_NOT_HOMED = 11
ERR_CLASSES = 12
ERR_NAMES = (
    "DIR_CORRECTED",
    "DIR_UNCORRECTED",
    "DRAM_READ",
    "DRAM_WRITE",
    "UNKNOWN_TILE",
    "STALE_REPLY",
    "POISON",
    "MALFORMED",
    "PROBE_TIMEOUT",
    "UNBLOCK_TIMEOUT",
    "RECOVERY",
    "NOT_HOMED",
)

# HEADER
# (name, lsb, width) of coh_header_t beyond noc_header_t
COH_FIELDS = (
    ("sub_op", 169, 3),
    ("req_tag", 172, 4),
    ("req_gen", 176, 4),
    ("home_tag", 180, 5),
    ("home_gen", 185, 4),
    ("home_inc", 189, 8),
    ("grant", 197, 2),
    ("kept", 199, 1),
    ("dirty", 200, 1),
    ("word_poison", 201, 8),
    ("noncoherent", 209, 1),
)
ALL_FIELDS = HEADER_FIELDS + COH_FIELDS
COH_USED = 210


def line_of(addr):
    return addr & ~(LINE_BYTES - 1)


@dataclass
class HomeHeader:
    """noc_header_t with the coherence fields and the non-coherent bit taken from its pad."""

    dest_tile: int = 0
    source_tile: int = 0
    opcode: int = 0
    length: int = 0
    domain: int = 0
    target: int = 0
    ack_addr: int = 0
    return_addr: int = 0
    core_tag: int = 0
    incarnation: int = 0
    core: int = 0
    error: int = 0
    failure: int = 0
    sub_op: int = 0
    req_tag: int = 0
    req_gen: int = 0
    home_tag: int = 0
    home_gen: int = 0
    home_inc: int = 0
    grant: int = 0
    kept: int = 0
    dirty: int = 0
    word_poison: int = 0
    noncoherent: int = 0
    pad: int = 0  # bits 255:210 as received

    @property
    def nbytes(self):
        return self.length + 1

    @property
    def kind(self):
        """Message name, or None for an encoding that is malformed everywhere."""
        entry = ENCODINGS.get((self.opcode, self.sub_op if self.opcode >= OP_COH_REQUEST else 0))
        return entry[0] if entry else None

    @property
    def line(self):
        return line_of(self.target)

    def pack(self):
        value = 0
        for name, lsb, width in ALL_FIELDS:
            field_value = getattr(self, name)
            assert 0 <= field_value < (1 << width), f"header {name} = {field_value:#x} does not fit {width} bits"
            value |= field_value << lsb
        return value | (self.pad << COH_USED)

    @classmethod
    def unpack(cls, value):
        values = {name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in ALL_FIELDS}
        return cls(**values, pad=value >> COH_USED)

    @classmethod
    def from_header(cls, header):
        """The widened view of a dv.net.packet.Header."""
        return cls.unpack(header.pack())

    def to_header(self):
        return Header.unpack(self.pack())

    def copy(self, **changes):
        values = {item.name: getattr(self, item.name) for item in fields(self)}
        values.update(changes)
        return HomeHeader(**values)

    def differences(self, other, ignore=()):
        """Names of the fields in which two headers differ."""
        return [item.name for item in fields(self)
                if item.name not in ignore and getattr(self, item.name) != getattr(other, item.name)]

    def __str__(self):
        kind = self.kind or f"op{self.opcode}.{self.sub_op}"
        text = f"{kind} {self.source_tile}->{self.dest_tile} target {self.target:#x}"
        if kind in (READ, WRITE, ACK, RDATA):
            text += f" len {self.nbytes} ack {self.ack_addr:#x} ret {self.return_addr:#x} dom {self.domain}"
            text += f" core {self.core} tag {self.core_tag}"
            if self.noncoherent:
                text += " nc"
        if kind in (GETS, GETM, PUTM, DATA, PUT_ACK):
            text += f" req {self.req_tag}.{self.req_gen}"
        if kind in (PROBE_SHARE, PROBE_INV, DATA, PROBE_ACK, UNBLOCK):
            text += f" home {self.home_tag}.{self.home_gen}@{self.home_inc}"
        if kind == DATA:
            text += f" grant {GRANT_NAMES[self.grant]}"
        if kind == PROBE_ACK:
            text += f" kept {'S' if self.kept else 'I'}{' dirty' if self.dirty else ''}"
        if self.word_poison:
            text += f" wpoison {self.word_poison:#04x}"
        text += f" inc {self.incarnation}"
        if self.error or self.failure:
            text += " " + ("E" if self.error else "") + ("F" if self.failure else "")
        return text


@dataclass
class Message:
    """One packet: its header, its payload (None without data flits) and the poison bit of each flit."""

    header: HomeHeader
    payload: bytes = None
    poison: list = field(default_factory=list)  # per flit, head first; empty means none poisoned
    cls: int = None  # class it travels in; the opcode's class when None

    def __post_init__(self):
        if self.cls is None:
            self.cls = KIND_CLASS.get(self.header.kind, REQUEST)

    @property
    def kind(self):
        return self.header.kind

    @property
    def line(self):
        return self.header.line

    @property
    def poisoned(self):
        return any(self.poison)

    @property
    def head_poisoned(self):
        return bool(self.poison) and bool(self.poison[0])

    def flit_count(self):
        if self.payload is None:
            return 1
        return 1 + data_flits(self.header.target, len(self.payload))

    def flits(self):
        """Flits on the link, head first."""
        words = [self.header.pack()]
        if self.payload is not None:
            words += payload_flits(self.header.target, self.payload)
        poison = list(self.poison) + [0] * (len(words) - len(self.poison))
        return [Flit(self.cls, int(index == 0), int(index == len(words) - 1), int(poison[index]), word)
                for index, word in enumerate(words)]

    @classmethod
    def from_flits(cls, flits):
        """A message from the flits of one packet as they crossed the link.

        The payload holds the bytes that the flits carry for the header's target and length. A packet whose
        flit count does not match its header keeps the bytes it has, and raw_flits keeps the flits."""
        header = HomeHeader.unpack(flits[0].data)
        payload = None
        if len(flits) > 1:
            offset = header.target % FLIT_BYTES
            raw = b"".join(flit.data.to_bytes(FLIT_BYTES, "little") for flit in flits[1:])
            payload = raw[offset : offset + header.nbytes]
        message = cls(header, payload, [flit.poison for flit in flits], flits[0].cls)
        message.raw_flits = list(flits)
        return message

    def row_poisoned(self, row_address):
        """Whether the data flit that carries the 32-byte row at row_address is poisoned."""
        index = 1 + row_address // FLIT_BYTES - self.header.target // FLIT_BYTES
        return 0 < index < len(self.poison) and bool(self.poison[index])

    def __str__(self):
        marks = f" poison {''.join(str(int(bit)) for bit in self.poison)}" if self.poisoned else ""
        size = f" +{len(self.payload)}B" if self.payload is not None else ""
        return f"[{self.header}]{size}{marks} class {self.cls}"


def line_message(kind, line, data=None, **fields_):
    """A coherence message for one line; data gives the 64 bytes of a message that carries them."""
    opcode, sub_op = KIND_CODES[kind]
    header = HomeHeader(opcode=opcode, sub_op=sub_op, target=line, length=LINE_BYTES - 1 if data else 0,
                        **fields_)
    return Message(header, bytes(data) if data is not None else None)


def packet_message(kind, target, nbytes, payload=None, **fields_):
    """A READ, WRITE, ACK or RDATA."""
    opcode, _ = KIND_CODES[kind]
    header = HomeHeader(opcode=opcode, target=target, length=nbytes - 1, **fields_)
    return Message(header, bytes(payload) if payload is not None else None)


def words_mask(data_mask):
    """Word poison mask from a per-byte list of bad flags."""
    mask = 0
    for word in range(LINE_WORDS):
        if any(data_mask[word * WORD_BYTES : (word + 1) * WORD_BYTES]):
            mask |= 1 << word
    return mask
