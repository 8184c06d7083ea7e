from dataclasses import dataclass, field

from . import burst as axb
from .params import (
    ALIAS_BIT,
    COUNTER_SET_WORD,
    COUNTER_VALUE_WORD,
    ERR_ECC_UNCORRECTED,
    ERR_FIRE_OVERFLOW,
    ERR_LOCAL_ACCESS,
    ERR_SLOTS_EXHAUSTED,
    KIND_CACHEABLE,
    KIND_NONCACHEABLE,
    KIND_SCRATCHPAD,
    LINE_BYTES,
    NUM_COUNTER_SLOTS,
    NUM_XFER_SLOTS,
    NUM_ERR_CLASSES,
    NUM_REGIONS,
    OKAY,
    REGION_MIN_LOG2,
    REQ_CORE,
    ROW_BYTES,
    SLVERR,
    ST_COMMAND,
    ST_COUNTER,
    ST_QUEUE,
    ST_SCRATCHPAD,
    TILE_BIT,
    TILE_LSB,
    WORD_BYTES,
    Geometry,
)

MASK64 = (1 << 64) - 1


class Waits(Exception):
    """The op is retried until something this release never does happens; later ops to its line wait too."""
PENDING_MAX = 63
COUNT_MAX = 65535


@dataclass(frozen=True)
class Release:
    """Units built in the RTL under test; the model leaves out the rules of absent ones."""

    reconfig: bool = False
    miss: bool = False
    queues: bool = False
    network: bool = False


# REGION TABLE


@dataclass(frozen=True)
class Region:
    valid: int = 0
    kind: int = 0
    size_log2: int = 0
    base: int = 0  # byte address, bits 9:0 zero
    way: int = 0
    owner: int = 0
    local_read: int = 0
    local_write: int = 0
    remote_read: int = 0
    remote_write: int = 0

    def covers(self, addr):
        if not self.valid:
            return False
        shift = max(self.size_log2, REGION_MIN_LOG2)
        return (addr >> shift) == (self.base >> shift)

    @property
    def limit(self):
        return self.base + (1 << self.size_log2)


def region_for(base, size_log2, way, owner, read=1, write=1, remote_read=0, remote_write=0):
    return Region(1, KIND_SCRATCHPAD, size_log2, base, way, owner, read, write, remote_read, remote_write)


class RegionTable:
    def __init__(self, entries=NUM_REGIONS):
        self.entries = entries
        self.reset()

    def reset(self):
        self.shadow = [Region() for _ in range(self.entries)]
        self.active = [Region() for _ in range(self.entries)]

    def lookup(self, addr):
        """Lowest-index active entry covering addr, as (index, region), or None."""
        for index, region in enumerate(self.active):
            if region.covers(addr):
                return index, region
        return None


# LINES AND EVENTS


@dataclass
class Line:
    state: int = 0
    meta: int = 0
    data: bytearray = field(default_factory=lambda: bytearray(LINE_BYTES))
    poison: set = field(default_factory=set)  # (row, word) of uncorrectable data words
    tag_poison: bool = False  # uncorrectable tag entry


@dataclass
class Command:
    size: int
    source: int
    dest: int
    ack: int
    owner: int
    line_addr: int


@dataclass(frozen=True)
class ErrorReport:
    cls: int
    addr: int
    requester: int = REQ_CORE
    tile: int = 0
    domain: int = 0

    @property
    def source(self):
        return (self.requester << 11) | (self.tile << 4) | self.domain


class ErrorLog:
    def __init__(self):
        self.reset()

    def reset(self):
        self.status = 0
        self.count = [0] * NUM_ERR_CLASSES
        self.first = [None] * NUM_ERR_CLASSES
        self.first_class = None

    def report(self, report):
        cls = report.cls
        self.count[cls] = min(self.count[cls] + 1, COUNT_MAX)
        if not self.status >> cls & 1:
            self.first[cls] = report
        if self.status == 0:
            self.first_class = cls
        self.status |= 1 << cls

    def clear(self, mask):
        self.status &= ~mask
        if self.status == 0:
            self.first_class = None


COMMAND_FLAGS_ALL = 0xF
COUNTER_SLOT_MASK = NUM_COUNTER_SLOTS - 1
COUNTER_STICKY = 1 << 6


@dataclass
class BeatResult:
    resp: int = OKAY
    data: bytes = b""
    ignore: int = 0  # bits of data the specification leaves free


class TileModel:
    def __init__(self, tile_id=0, sets=512, release=Release(), spm=False):
        self.tile_id = tile_id
        self.geometry = Geometry(sets)
        self.release = release
        self.spm = spm
        self.regions = RegionTable()
        self.errors = ErrorLog()
        self.reset()

    # RESET

    def reset(self):
        """Tile reset: no line valid, table invalid, slots free, log empty. Data RAM contents are kept."""
        self.regions.reset()
        self.errors.reset()
        # Entry removed by the last unlock walk, which drains of its counter lines still match
        self.unlocked = Region()
        kept = getattr(self, "lines", {})
        self.lines = {}
        for key, line in kept.items():
            self.lines[key] = Line(0, 0, line.data, set(line.poison))
        self.slots_used = set()
        self.pending = [0] * NUM_COUNTER_SLOTS
        self.commands = []
        self.notifications = []
        self.transfers_held = 0

    # ADDRESSES

    @property
    def window(self):
        return (1 << TILE_BIT) | (self.tile_id << TILE_LSB)

    def own_window(self, addr):
        return (addr >> TILE_BIT) & 1 and ((addr >> TILE_LSB) & 0x7F) == self.tile_id

    def line(self, addr, way):
        key = (self.geometry.set_of(addr), way)
        if key not in self.lines:
            self.lines[key] = Line()
        return self.lines[key]

    # REGION TABLE

    def commit(self, index):
        """ART_COMMIT: the shadow entry becomes active as it is; the table checks no rule."""
        self.regions.active[index] = self.regions.shadow[index]

    def scratchpad_entry_legal(self, region):
        """Size, alignment and window rules of a scratchpad entry."""
        return (
            REGION_MIN_LOG2 <= region.size_log2 <= self.geometry.max_spm_log2
            and not region.base & ((1 << region.size_log2) - 1)
            and self.own_window(region.base)
            and not (region.base >> ALIAS_BIT) & 1
        )

    def lock_region(self, index):
        """Cache-to-scratchpad reconfiguration of the shadow entry at index, run to completion."""
        region = self.regions.shadow[index]
        for addr in range(region.base, region.limit, LINE_BYTES):
            line = self.line(addr, region.way)
            self._leave(line)
            line.state = ST_SCRATCHPAD
            line.meta = 0
            line.data[:] = bytes(LINE_BYTES)
            line.poison.clear()
            line.tag_poison = False
        self.regions.active[index] = region

    def unlock_region(self, index):
        """Scratchpad-to-cache reconfiguration of the active entry at index, run to completion. The entry is
        removed first, then every locked line of its way in its sets becomes INVALID; other lines stay."""
        self.unlock_lines(self.remove_entry(index))

    def unlock_lines(self, region):
        """The unlock walk's line ops over a removed entry."""
        for addr in range(region.base, region.limit, LINE_BYTES):
            line = self.line(addr, region.way)
            if line.state < ST_SCRATCHPAD:
                continue
            self._leave(line)
            line.state = 0
            line.meta = 0
            line.poison.clear()
            line.tag_poison = False

    def remove_entry(self, index):
        """An unlock's removal: shadow and active invalid, and the entry kept for the drains of its lines."""
        region = self.regions.active[index]
        self.regions.active[index] = Region()
        self.regions.shadow[index] = Region()
        self.unlocked = region
        return region

    def drain_region(self, line_addr):
        """Entry a drain reads its counter line under: the active one, else the one the last unlock removed."""
        hit = self.regions.lookup(line_addr)
        if hit is not None:
            return hit[1]
        if self.unlocked.covers(line_addr):
            return self.unlocked
        raise NotImplementedError(f"a drain of {line_addr:#x} matches no entry, which the specification leaves open")

    # ECC
    # Single flipped bits change no answer and are not modelled. Uncorrectable words and entries are.

    def inject_data(self, addr, way, word):
        """An uncorrectable data word in the row holding addr."""
        self.line(addr, way).poison.add(((addr % LINE_BYTES) // ROW_BYTES, word))

    def inject_tag(self, addr, way):
        """An uncorrectable tag entry for the line at addr."""
        self.line(addr, way).tag_poison = True

    def ram_location(self, addr, way, row, word):
        """Error log address of a data word: {way, set, row, word, 3'b0}."""
        return (way << self.geometry.tag_lsb) | (self.geometry.set_of(addr) << 6) | (row << 5) | (word << 3)

    def _ecc_fault(self, addr, domain, log=True):
        if log:
            self.errors.report(ErrorReport(ERR_ECC_UNCORRECTED, addr, REQ_CORE, self.tile_id, domain))

    def _tag_fault(self, addr, line, domain, log=True):
        """An op on a line whose tag entry is uncorrectable fails, reported at its line (or alias) address."""
        if not line.tag_poison:
            return False
        self._ecc_fault(addr - addr % LINE_BYTES, domain, log)
        return True

    def _row_poison(self, line, row):
        return sorted(word for bad_row, word in line.poison if bad_row == row)

    # PERMISSION

    def _lookup(self, addr, write, domain, privileged, alias):
        """Region of a core beat, or None for a protection fault."""
        target = addr & ~(1 << ALIAS_BIT) if alias else addr
        hit = self.regions.lookup(target)
        if hit is None:
            return None
        region = hit[1]
        in_window = (addr >> TILE_BIT) & 1
        if self.own_window(addr):
            if region.kind != KIND_SCRATCHPAD:
                return None
        elif region.kind == KIND_NONCACHEABLE:
            pass
        elif region.kind != KIND_CACHEABLE or in_window:
            return None
        if not privileged and domain != region.owner:
            return None
        if write and not region.local_write:
            return None
        if not write and not region.local_read:
            return None
        return region

    def _fault(self, addr, domain, cls=ERR_LOCAL_ACCESS, log=True):
        if log:
            self.errors.report(ErrorReport(cls, addr, REQ_CORE, self.tile_id, domain))

    # CORE BEATS

    def read_beat(self, addr, nbytes, domain=0, privileged=False, log=True, size=None):
        """One read beat of nbytes at addr, inside one row; size is the burst's AxSIZE."""
        alias = self.own_window(addr) and (addr >> ALIAS_BIT) & 1
        region = self._lookup(addr, False, domain, privileged, alias)
        if region is None:
            self._fault(addr, domain, log=log)
            return BeatResult(SLVERR, None)
        if not self.own_window(addr):
            return self._far_beat(addr, domain, log)
        line = self.line(addr, region.way)
        locked = line.state >= ST_SCRATCHPAD
        if self._tag_fault(addr, line, domain, log):
            return BeatResult(SLVERR, None)
        if alias:
            if not locked or not self._alias_beat(addr, size):
                self._fault(addr, domain, log=log)
                return BeatResult(SLVERR, None)
            word = (line.state << self.geometry.tag_bits) | line.meta
            # Which free counter slot a line takes is not specified
            ignore = COUNTER_SLOT_MASK if line.state == ST_COUNTER else 0
            return BeatResult(OKAY, word.to_bytes(WORD_BYTES, "little")[:nbytes], ignore)
        if not locked or (line.state == ST_QUEUE and not self.release.queues):
            self._fault(addr, domain, log=log)
            return BeatResult(SLVERR, None)
        if line.state == ST_QUEUE:
            raise NotImplementedError("queue reads come with the queue unit")
        row = (addr % LINE_BYTES) // ROW_BYTES
        bad = self._row_poison(line, row)
        if bad:
            self._ecc_fault(self.ram_location(addr, region.way, row, bad[0]), domain, log)
            return BeatResult(SLVERR, None)
        offset = addr % LINE_BYTES
        return BeatResult(OKAY, bytes(line.data[offset : offset + nbytes]))

    @staticmethod
    def _alias_beat(addr, size):
        """Alias beats are 8-byte beats at 8-byte aligned addresses."""
        return (size is None or size == 3) and addr % WORD_BYTES == 0

    def write_beat(self, addr, data, strobes, domain=0, privileged=False, exclusive=False, size=None):
        """One write beat: data (32 bytes) and strobes are lanes of the row holding addr."""
        alias = self.own_window(addr) and (addr >> ALIAS_BIT) & 1
        region = self._lookup(addr, True, domain, privileged, alias)
        if region is None:
            self._fault(addr, domain)
            return SLVERR
        if not self.own_window(addr):
            return self._far_beat(addr, domain, True).resp
        if exclusive:
            return OKAY
        line = self.line(addr, region.way)
        if self._tag_fault(addr, line, domain):
            return SLVERR
        if line.state < ST_SCRATCHPAD:
            self._fault(addr, domain)
            return SLVERR
        row = (addr % LINE_BYTES) // ROW_BYTES
        if alias:
            if not self._alias_beat(addr, size):
                self._fault(addr, domain)
                return SLVERR
            return self._control_store(addr, line, region, row, data, strobes, domain)
        if strobes == 0:
            return OKAY
        # Row 1 of a command or counter line takes plain stores
        plain = line.state == ST_SCRATCHPAD or (line.state in (ST_COMMAND, ST_COUNTER) and row != 0)
        if plain and (line.state == ST_SCRATCHPAD or self._row_poison(line, row)):
            self._merge(line, row, data, strobes)
            return self._rewrite_poison(addr, line, region.way, row, strobes, domain)
        if self._row_poison(line, row):
            raise NotImplementedError("stores to event words with uncorrectable words are not modelled")
        if line.state == ST_COMMAND:
            return self._command_store(addr, line, region, row, data, strobes)
        if line.state == ST_COUNTER:
            return self._counter_store(addr, line, row, data, strobes, domain)
        if not self.release.queues:
            self._fault(addr, domain)
            return SLVERR
        raise NotImplementedError("queue stores come with the queue unit")

    def _far_beat(self, addr, domain, log):
        """DRAM-space and remote beats."""
        if not (addr >> TILE_BIT) & 1:
            if not self.release.miss:
                region = self.regions.lookup(addr)[1]
                self._fault(addr, domain, log=log and region.kind == KIND_CACHEABLE)
                return BeatResult(SLVERR, None)
            raise NotImplementedError("cacheable and non-cacheable DRAM beats come with the miss unit")
        raise NotImplementedError("remote ops come with the network interface")

    @staticmethod
    def _merge(line, row, data, strobes):
        base = row * ROW_BYTES
        for lane in range(ROW_BYTES):
            if strobes >> lane & 1:
                line.data[base + lane] = data[lane]

    def _rewrite_poison(self, addr, line, way, row, strobes, domain):
        """Words a store writes whole are good again; a word left bad fails the store, whose bytes land."""
        for word in range(ROW_BYTES // WORD_BYTES):
            if self._word_strobes(strobes, word) == 0xFF:
                line.poison.discard((row, word))
        bad = self._row_poison(line, row)
        if bad:
            self._ecc_fault(self.ram_location(addr, way, row, bad[0]), domain)
            return SLVERR
        return OKAY

    @staticmethod
    def _word_strobes(strobes, word):
        return (strobes >> (word * WORD_BYTES)) & 0xFF

    # COMMAND LINES

    def _command_store(self, addr, line, region, row, data, strobes):
        if row != 0:
            self._merge(line, row, data, strobes)
            return OKAY
        flags = line.meta & COMMAND_FLAGS_ALL
        for word in range(4):
            if self._word_strobes(strobes, word) == 0xFF:
                flags |= 1 << word
        if flags == COMMAND_FLAGS_ALL and not self.release.network:
            # Without the network interface a fired command keeps its transfer slot
            if self.transfers_held == NUM_XFER_SLOTS:
                raise Waits("no free transfer slot")
            self.transfers_held += 1
        self._merge(line, row, data, strobes)
        if flags == COMMAND_FLAGS_ALL:
            words = [int.from_bytes(line.data[8 * w : 8 * w + 8], "little") for w in range(4)]
            line_addr = addr - addr % LINE_BYTES
            self.commands.append(Command(*words, owner=region.owner, line_addr=line_addr))
            flags = 0
        line.meta = flags
        return OKAY

    # COUNTER LINES

    def _counter_store(self, addr, line, row, data, strobes, domain):
        if row != 0:
            self._merge(line, row, data, strobes)
            return OKAY
        value_strobes = self._word_strobes(strobes, COUNTER_VALUE_WORD)
        set_strobes = self._word_strobes(strobes, COUNTER_SET_WORD)
        if (value_strobes and set_strobes) or value_strobes not in (0, 0xFF):
            self._fault(addr, domain)
            return SLVERR
        if value_strobes:
            old = int.from_bytes(line.data[0:8], "little")
            self._merge(line, row, data, strobes & ~0xFF)
            self._add(addr, line, int.from_bytes(data[0:8], "little"))
            return OKAY
        self._merge(line, row, data, strobes)
        for lane in range(8):
            if set_strobes >> lane & 1:
                line.data[lane] = data[8 + lane]
        return OKAY

    def _add(self, addr, line, amount):
        old = int.from_bytes(line.data[0:8], "little")
        new = (old + amount) & MASK64
        line.data[0:8] = new.to_bytes(8, "little")
        if old != 0 and new == 0:
            slot = line.meta & COUNTER_SLOT_MASK
            if self.pending[slot] == PENDING_MAX:
                line_addr = addr - addr % LINE_BYTES
                self.errors.report(ErrorReport(ERR_FIRE_OVERFLOW, line_addr, REQ_CORE, self.tile_id, 0))
            else:
                self.pending[slot] += 1

    def ack_add(self, line_addr, way, count, failure=False):
        """An acknowledgment landing on a counter line."""
        line = self.line(line_addr, way)
        if failure:
            line.meta |= COUNTER_STICKY
            return
        self._add(line_addr, line, count)

    def drain(self, slot):
        """One pending fire of a slot leaves as notifications."""
        if self.pending[slot] == 0:
            return False
        self.pending[slot] -= 1
        self.notifications.append(slot)
        return True

    # CONTROL ALIAS

    def _control_store(self, addr, line, region, row, data, strobes, domain):
        lane = addr % ROW_BYTES
        if (strobes >> lane) & 0xFF != 0xFF:
            self._fault(addr, domain)
            return SLVERR
        value = int.from_bytes(data[lane : lane + 8], "little")
        new_state = value & 0x7
        size_code = (value >> 3) & 0x7
        if new_state < ST_SCRATCHPAD:
            self._fault(addr, domain)
            return SLVERR
        if new_state == ST_QUEUE:
            entries = 1 << (size_code + 3)
            line_addr = addr & ~(1 << ALIAS_BIT) & ~(LINE_BYTES - 1)
            if size_code > 6 or line_addr + LINE_BYTES + 8 * entries > region.limit:
                self._fault(addr, domain)
                return SLVERR
            self._leave(line)
            line.state = ST_QUEUE
            line.meta = size_code << 20
            return OKAY
        if new_state == ST_COUNTER:
            if line.state == ST_COUNTER:
                return OKAY
            free = [slot for slot in range(NUM_COUNTER_SLOTS) if slot not in self.slots_used]
            if not free:
                self.errors.report(ErrorReport(ERR_SLOTS_EXHAUSTED, addr, REQ_CORE, self.tile_id, domain))
                return SLVERR
            self._leave(line)
            line.state = ST_COUNTER
            line.meta = free[0]
            self.slots_used.add(free[0])
            return OKAY
        self._leave(line)
        line.state = new_state
        line.meta = 0
        if new_state == ST_SCRATCHPAD:
            line.data[:] = bytes(LINE_BYTES)
            line.poison.clear()
        return OKAY

    def _leave(self, line):
        """A line leaving COUNTER waits for its slot to go idle, then frees it."""
        if line.state == ST_COUNTER:
            slot = line.meta & COUNTER_SLOT_MASK
            if self.pending[slot] and not self.release.network:
                raise Waits("pending fires are not drained in this release")
            while self.drain(slot):
                pass
            self.slots_used.discard(slot)

    def slot_of(self, addr, way):
        return self.line(addr, way).meta & COUNTER_SLOT_MASK

    # BURSTS

    def burst_refused(self, addr, length, size, burst):
        """Whole-burst SLVERR: FIXED, illegal WRAP, size above 5, 4 KiB crossing."""
        if size > 5 or burst == axb.FIXED or burst == 3:
            return True
        nbytes = 1 << size
        if burst == axb.WRAP:
            return length + 1 not in (2, 4, 8, 16) or addr % nbytes != 0
        aligned = addr - addr % nbytes
        return (aligned & 0xFFF) + (length + 1) * nbytes > 0x1000

    def read_burst(self, addr, length, size, burst, domain=0, privileged=False, log=True):
        """Read burst: one (resp, 32-lane bytes or None, lane mask, free bits of the row) per beat."""
        result = []
        refused = self.burst_refused(addr, length, size, burst)
        if refused:
            self._fault(addr, domain, log=log)
        for beat in axb.beats(addr, length, size, burst if burst in (0, 1, 2) else 1):
            if refused:
                result.append((SLVERR, None, beat.lane_mask, 0))
                continue
            answer = self.read_beat(beat.addr, beat.nbytes, domain, privileged, log, size)
            lanes = None
            if answer.data is not None:
                lanes = bytearray(ROW_BYTES)
                lanes[beat.lane_lo : beat.lane_hi + 1] = answer.data
                lanes = bytes(lanes)
            result.append((answer.resp, lanes, beat.lane_mask, answer.ignore << (8 * beat.lane_lo)))
        return result

    def write_burst(self, addr, length, size, burst, wbeats, domain=0, privileged=False, exclusive=False):
        """Write burst of (32-lane data, strobes) beats: BRESP."""
        if self.burst_refused(addr, length, size, burst):
            self._fault(addr, domain)
            return SLVERR
        bresp = OKAY
        for beat, (data, strobes) in zip(axb.beats(addr, length, size, burst), wbeats):
            answer = self.write_beat(beat.addr, data, strobes & beat.lane_mask, domain, privileged, exclusive, size)
            bresp = max(bresp, answer)
        return bresp

    # QUEUES

    def enqueue(self, *args):
        raise NotImplementedError("queues come with the queue unit")

    def dequeue(self, *args):
        raise NotImplementedError("queues come with the queue unit")

    # INSPECTION

    def state_of(self, addr, way):
        return self.line(addr, way).state

    def peek(self, addr, way, nbytes):
        line = self.line(addr, way)
        offset = addr % LINE_BYTES
        return bytes(line.data[offset : offset + nbytes])
