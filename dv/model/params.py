from dataclasses import dataclass

PADDR_W = 40
LINE_BYTES = 64
ROW_BYTES = 32
WORD_BYTES = 8
NUM_WAYS = 16
NUM_BANKS = 8
NUM_REGIONS = 64
NUM_DOMAINS = 16
NUM_COUNTER_SLOTS = 64
NUM_XFER_SLOTS = 64
NUM_TILES = 128
REGION_MIN_LOG2 = 10
TILE_BIT = 39
TILE_LSB = 32
ALIAS_BIT = 31
CORE_IDS = 8

# Line states
ST_INVALID = 0
ST_CLEAN = 1
ST_DIRTY = 2
ST_EVICTING = 3
ST_SCRATCHPAD = 4
ST_COMMAND = 5
ST_COUNTER = 6
ST_QUEUE = 7
STATE_NAMES = {
    ST_INVALID: "INVALID",
    ST_CLEAN: "CLEAN",
    ST_DIRTY: "DIRTY",
    ST_EVICTING: "EVICTING",
    ST_SCRATCHPAD: "SCRATCHPAD",
    ST_COMMAND: "COMMAND",
    ST_COUNTER: "COUNTER",
    ST_QUEUE: "QUEUE",
}

# Region kinds
KIND_CACHEABLE = 0
KIND_SCRATCHPAD = 1
KIND_NONCACHEABLE = 2
KIND_RESERVED = 3

# AXI responses
OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

# Error classes of the log
ERR_ECC_CORRECTED = 0
ERR_ECC_UNCORRECTED = 1
ERR_LOCAL_ACCESS = 2
ERR_REMOTE_ACCESS = 3
ERR_REPLY_DROPPED = 4
ERR_STALE_REPLY = 5
ERR_POISON = 6
ERR_MALFORMED = 7
ERR_TIMEOUT = 8
ERR_SLOTS_EXHAUSTED = 9
ERR_FIRE_OVERFLOW = 10
ERR_COMMAND_REFUSED = 11
NUM_ERR_CLASSES = 12

# Requesters, as the error source names them
REQ_CORE = 0
REQ_NI_IN = 1
REQ_NI_OUT = 2
REQ_MISS = 3

# Event line words, row 0
CMD_SIZE_WORD = 0
CMD_SOURCE_WORD = 1
CMD_DEST_WORD = 2
CMD_ACK_WORD = 3
COUNTER_VALUE_WORD = 0
COUNTER_SET_WORD = 1
COUNTER_NOTIFY_WORD = 2
COUNTER_STATUS_WORD = 3

ID_VALUE = 0x5C4E0100


@dataclass(frozen=True)
class Geometry:
    sets: int = 512

    @property
    def set_bits(self):
        return self.sets.bit_length() - 1

    @property
    def tag_lsb(self):
        return 6 + self.set_bits

    @property
    def tag_bits(self):
        return PADDR_W - 1 - self.tag_lsb

    @property
    def way_bytes(self):
        return self.sets * LINE_BYTES

    @property
    def max_spm_log2(self):
        return self.way_bytes.bit_length() - 1

    def set_of(self, addr):
        return (addr >> 6) & (self.sets - 1)

    def bank_of(self, addr):
        return (addr >> 6) & (NUM_BANKS - 1)
