"""Bit layouts of the home agent's header and records, as the memory tile and coherence specifications give them."""

TILE_W = 7
PADDR_W = 40
TILE_BIT = 39
TILE_LSB = 32

# Header fields from bit 0 upwards (interface specification, Header; coherence specification, Header)
HEADER = [
    ("dest_tile", 7),
    ("source_tile", 7),
    ("opcode", 3),
    ("length", 9),
    ("domain", 4),
    ("target", 40),
    ("ack_addr", 40),
    ("return_addr", 40),
    ("core_tag", 8),
    ("incarnation", 8),
    ("core", 1),
    ("error", 1),
    ("failure", 1),
    ("sub_op", 3),
    ("req_tag", 4),
    ("req_gen", 4),
    ("home_tag", 5),
    ("home_gen", 4),
    ("home_inc", 8),
    ("grant", 2),
    ("kept", 1),
    ("dirty", 1),
    ("word_poison", 8),
    ("noncoherent", 1),
]

# Records of the package, most significant field first
REQUEST = [
    ("kind", 3),
    ("refuse", 2),
    ("target", 40),
    ("length", 9),
    ("last_line", 2),
    ("source_tile", 7),
    ("tile_index", 4),
    ("domain", 4),
    ("incarnation", 8),
    ("req_tag", 4),
    ("req_gen", 4),
    ("ack_addr", 40),
    ("return_addr", 40),
    ("core_tag", 8),
    ("failure", 1),
    ("error", 1),
    ("core", 1),
    ("word_poison", 8),
]

ANSWER = [
    ("unblock", 1),
    ("home_tag", 5),
    ("home_gen", 4),
    ("home_inc", 8),
    ("source_tile", 7),
    ("tile_known", 1),
    ("tile_index", 4),
    ("line", 33),
    ("incarnation", 8),
    ("kept", 1),
    ("dirty", 1),
    ("word_poison", 8),
    ("domain", 4),
]

CONFIG = [
    ("enable", 1),
    ("recovery", 1),
    ("first_tile", 7),
    ("count_log2", 2),
    ("index", 3),
    ("probe_timeout", 32),
    ("unblock_timeout", 32),
    ("incarnation", 8),
    ("tile_valid", 16),
    ("tile_number", 112),
]

REPORT = [("cls", 4), ("addr", 40), ("tile", 7), ("domain", 4)]
ROW_ADDR = [("pool", 2), ("index", 8)]
COUNTS = [("gets", 1), ("getm", 1), ("putm", 1), ("putm_stale", 1), ("probe", 1), ("eviction", 1),
          ("read", 1), ("write", 1)]

# Encodings
OP_WRITE, OP_READ, OP_ACK, OP_RDATA, OP_COH_REQUEST, OP_COH_PROBE, OP_COH_REPLY = range(7)
SUB_GETS, SUB_GETM, SUB_PUTM = range(3)
SUB_PROBE_ACK, SUB_UNBLOCK = 2, 3
KIND_GETS, KIND_GETM, KIND_PUTM, KIND_READ, KIND_WRITE = range(5)
REFUSE_NONE, REFUSE_NOT_HOMED, REFUSE_UNKNOWN_TILE, REFUSE_RECOVERY = range(4)
POOL_ENTRY, POOL_NC_READ, POOL_NC_WRITE = range(3)
(ERR_DIR_CORRECTED, ERR_DIR_UNCORRECTED, ERR_DRAM_READ, ERR_DRAM_WRITE, ERR_UNKNOWN_TILE, ERR_STALE_REPLY,
 ERR_POISON, ERR_MALFORMED, ERR_PROBE_TIMEOUT, ERR_UNBLOCK_TIMEOUT, ERR_RECOVERY, ERR_NOT_HOMED) = range(12)


def pack_lsb(layout, fields):
    """Fields listed from bit 0 upwards."""
    word, position = 0, 0
    for name, width in layout:
        value = fields.get(name, 0)
        assert 0 <= value < 1 << width, f"{name}={value:#x} does not fit {width} bits"
        word |= value << position
        position += width
    return word


def unpack_lsb(layout, word):
    fields, position = {}, 0
    for name, width in layout:
        fields[name] = word >> position & ((1 << width) - 1)
        position += width
    return fields


def pack_msb(layout, fields):
    """Fields listed from the most significant downwards, as a packed struct declares them."""
    return pack_lsb(list(reversed(layout)), fields)


def unpack_msb(layout, word):
    return unpack_lsb(list(reversed(layout)), word)


def config_word(enable=1, recovery=0, first_tile=0, count_log2=0, index=0, tiles=()):
    """tiles: the caching-tile table as (entry, tile number) pairs of its valid entries."""
    valid, numbers = 0, 0
    for entry, tile in tiles:
        valid |= 1 << entry
        numbers |= tile << (TILE_W * entry)
    return pack_msb(CONFIG, dict(enable=enable, recovery=recovery, first_tile=first_tile, count_log2=count_log2,
                                 index=index, probe_timeout=100, unblock_timeout=100, tile_valid=valid,
                                 tile_number=numbers))
