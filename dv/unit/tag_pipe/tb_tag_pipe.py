"""Tag pipe unit tests: grants driven directly, event unit modelled, outputs checked against a
sequential model of the line states applied in grant order."""

import os
import random
from collections import deque
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge, Timer

from dv.common.ram_inject import code_positions, secded_encode

# GEOMETRY, sets per tile as the build's SCN_SETS gives them
SETS = int(os.environ.get("SCN_SETS", "512"))
NUM_WAYS = 16
SETS_PER_BANK = SETS // 8
BANK = 5
BANK_W = 3
TAG_LSB = 6 + SETS.bit_length() - 1
TAG_W = 40 - 1 - TAG_LSB
TILE_W = 7
STATE_W = 3
PAYLOAD_W = STATE_W + TAG_W
CHECK_W = 7
ENTRY_W = PAYLOAD_W + CHECK_W
SET_W = NUM_WAYS * ENTRY_W
MACRO_W = 64
ROW_BYTES = 32
WORD_BYTES = 8
SLOTS = 64
TILE = 0x2B
WINDOW_LOW_W = TAG_W - TILE_W - 1
OWN_TAG = TILE << (WINDOW_LOW_W + 1)  # tag bits of the own tile window
ALIAS_TAG = 1 << WINDOW_LOW_W  # address bit 31 among the tag bits

# STATES
INVALID, CLEAN, DIRTY, EVICTING, SCRATCHPAD, COMMAND, COUNTER, QUEUE = range(8)
# Requesters
CORE, NI_IN, NI_OUT, MISS = range(4)
# Bank ops
B_READ, B_WRITE, B_ACK_ADD, B_CTRL_READ, B_CTRL_WRITE, B_FILL, B_EVICT_READ, B_MAINT = range(8)
# Data ops
D_NONE, D_READ, D_MERGE, D_WRITE, D_ADD, D_COMMAND, D_ZERO, D_META = range(8)
# Responses
OKAY, ERROR, ECC, MISSED = range(4)
# Error classes
ERR_CORRECTED, ERR_UNCORRECTED, ERR_LOCAL, ERR_SLOTS = 0, 1, 2, 9
# Error log source of the scrubber's reports
SCRUB_SOURCE = 1 << (2 + TILE_W + 4)

FULL_ROW = (1 << ROW_BYTES) - 1
RAM_DATA_OPS = (D_READ, D_MERGE, D_WRITE, D_ADD, D_COMMAND, D_ZERO)
STRB_DATA_OPS = (D_MERGE, D_WRITE, D_ADD, D_COMMAND)

SPM = os.environ.get("TAG_PIPE_SPM") == "1"

# Ways the bench's miss unit holds: MSHR m refills way HELD_WAY + m of the last set, the write-back line
# holds way WRITE_BACK_WAY of set 0
HELD_WAY = 4
MSHRS = 2
WRITE_BACK_WAY = 9

# QUEUE, as the specification's Queue section gives it
REPLY_TAG_BIT = 7  # NI-in reply class and follow-on ops
QUEUE_TAG_BIT = 3  # NI-in request write holding a follow-on entry
ENQUEUE, DEQUEUE, FAILURE_WORD = 0, 1, 2
MASK40 = (1 << 40) - 1
MASK64 = (1 << 64) - 1


def queue_fields(meta):
    """Head, signed count and size code of a queue descriptor's metadata."""
    count = (meta >> 9) & 0x7FF
    if count & 0x400:
        count -= 0x800
    return meta & 0x1FF, count, (meta >> 20) & 7


def queue_meta(head, count, code):
    return (code << 20) | ((count & 0x7FF) << 9) | head


@dataclass
class Follow:
    """Expected follow-on record of a queue op."""

    line_set: int = 0
    deliver: int = 0
    from_entry: int = 0
    failure: int = 0
    addr: int = 0
    way: int = 0
    owner: int = 0
    value: int = 0

    def pack(self):
        return (
            self.line_set << 115
            | self.deliver << 114
            | self.from_entry << 113
            | self.failure << 112
            | self.addr << 72
            | self.way << 68
            | self.owner << 64
            | self.value
        )


# SECDED, extended Hamming as the specification gives it
POSITIONS = code_positions(PAYLOAD_W)


def parity(value):
    return bin(value).count("1") & 1


def encode(payload):
    return secded_encode(payload, PAYLOAD_W, CHECK_W)


def decode(entry):
    """(payload, corrected, uncorrectable) of one tag entry."""
    payload = entry & ((1 << PAYLOAD_W) - 1)
    check = entry >> PAYLOAD_W
    expected = encode(payload)
    syndrome = (expected ^ check) & ((1 << (CHECK_W - 1)) - 1)
    overall = parity(expected ^ check)
    if not overall:
        return payload, False, syndrome != 0
    for index, position in enumerate(POSITIONS):
        if position == syndrome:
            payload ^= 1 << index
    return payload, True, False


def word_strobes(strb, word):
    return (strb >> (WORD_BYTES * word)) & 0xFF


@dataclass
class Op:
    requester: int
    op: int
    bank_set: int
    way: int = 1
    cached: int = 0
    tag: int = 0
    row: int = 0
    owner: int = 0
    strb: int = FULL_ROW
    data: int = 0
    rtag: int = 0
    domain: int = None  # the access's domain; the owner's when None
    offset: int = None  # the beat address in its row; the lowest enabled byte when None
    seq: int = 0
    retries: int = 0
    grant_cycle: int = 0
    busy: bool = False  # the event unit's answer while the op was in T1


@dataclass
class ScrubOp:
    """A patrol check granted in an idle cycle: row `row` of (bank_set, way)."""

    bank_set: int
    way: int
    row: int
    requester: int = None
    grant_cycle: int = 0


@dataclass
class Expect:
    nack: bool = False
    dop: int = D_NONE
    resp: int = OKAY
    way: int = None
    strb: int = 0
    data: int = 0
    slot: int = None
    meta: tuple = None
    slot_claim: bool = False
    xfer_claim: bool = False
    slot_free: int = None
    slot_drop: bool = False
    slot_denied: bool = False
    full: bool = False
    write: bool = False
    report: int = None
    addr: int = 0
    follow_claim: bool = False
    follow: Follow = None
    follow_release: bool = False
    scrub: bool = False
    claim: tuple = None  # write-back claim: victim way, state and tag, and whether it ends INVALID


@dataclass
class EventAnswer:
    slot_grant: bool = False
    slot_granted: int = 0
    slot_none_free: bool = False
    busy: bool = False
    xfer_grant: bool = False
    follow_grant: bool = False
    follow_pending: bool = False
    slot_dropped: bool = True


@dataclass
class Stats:
    nacks: int = 0
    killed: int = 0
    passed: int = 0
    dops: dict = field(default_factory=dict)
    resps: dict = field(default_factory=dict)
    reports: list = field(default_factory=list)
    bypass_t2: int = 0
    bypass_t1: int = 0
    follows: int = 0
    scrubs: int = 0
    scrub_reports: list = field(default_factory=list)


def window_line(tag, bank_set):
    """Line of the own window that a locked op names: the tile, the tag's window bits, set and bank."""
    low = tag & ((1 << WINDOW_LOW_W) - 1)
    return 1 << 39 | TILE << 32 | low << TAG_LSB | (bank_set << BANK_W | BANK) << 6


def dram_line(tag, bank_set):
    return tag << TAG_LSB | (bank_set << BANK_W | BANK) << 6


class TagModel:
    """Line states of one bank, applied in grant order."""

    def __init__(self, spm):
        self.spm = spm
        self.reset()

    def reset(self):
        init = SCRATCHPAD if self.spm else INVALID
        self.lines = [[(init, 0) for _ in range(NUM_WAYS)] for _ in range(SETS_PER_BANK)]
        self.poison = [[False] * NUM_WAYS for _ in range(SETS_PER_BANK)]
        self.flip = [False] * SETS_PER_BANK
        self.flip_ways = [set() for _ in range(SETS_PER_BANK)]  # ways with one flipped bit, for scrub reports
        self.drop_held = None  # (set, way) whose slot the bank last asked the event unit to free
        self.drop_passed = 0  # refusals of other lines since the last op of the held line
        self.wb_free = False  # the bank's write-back line, busy unless a test frees it

    def line_addr(self, op):
        return window_line(op.tag, op.bank_set)

    def scrub(self, op, from_ram):
        """A patrol check: judges the entry of its way on row 0 and checks the row of a valid line."""
        lines = self.lines[op.bank_set]
        poison = self.poison[op.bank_set]
        state = lines[op.way][0]
        exp = Expect(way=op.way, scrub=True, meta=lines[op.way])
        exp.dop = D_MERGE if state != INVALID and not poison[op.way] else D_NONE
        exp.requester = None
        exp.owner = 0
        exp.addr = op.way << TAG_LSB | (op.bank_set << BANK_W | BANK) << 6
        if op.row == 0:
            if poison[op.way]:
                exp.report = ERR_UNCORRECTED
            elif from_ram and op.way in self.flip_ways[op.bank_set]:
                exp.report = ERR_CORRECTED
                exp.write = True
                # The set write corrects every entry of the set
                self.flip[op.bank_set] = False
                self.flip_ways[op.bank_set].clear()
        return exp

    def access_addr(self, op):
        """Address of a core access: window bit, the tag bits it carries, set, bank, row and the beat address
        in the row."""
        set_bits = op.bank_set << BANK_W | BANK
        return (not op.cached) << 39 | op.tag << TAG_LSB | set_bits << 6 | op.row << 5 | beat_offset(op)

    def decide(self, requester, op, answer, pending_adds, from_ram):
        exp = Expect(strb=op.strb, data=op.data)
        lines = self.lines[op.bank_set]
        poison = self.poison[op.bank_set]
        core = requester == CORE
        new = None
        full = op.strb == FULL_ROW
        heal = False
        unreadable = False  # the data op carries the entry as the uncorrectable word decodes
        names_held = op.op == B_MAINT and self.drop_held == (op.bank_set, op.way)
        if names_held:
            self.drop_passed = 0

        if op.op == B_MAINT and requester == MISS and (op.data & 7) in (2, 3, 4):
            # Clean (2), invalidate (3) or both (4) by set and way; this bench's write-back line is busy
            code = op.data & 7
            way = op.way
            exp.way = way
            state, _ = lines[way]
            if poison[way] or state not in (CLEAN, DIRTY, EVICTING):
                pass
            elif state == EVICTING:
                exp.resp = ERROR
            elif state == DIRTY and code != 3:
                exp.resp = ERROR
            elif code != 2:
                new = (INVALID, 0)
        elif op.op == B_MAINT:
            # Region walk by set and way: lock (0) or unlock (1), never nacked
            way = op.way
            exp.way = way
            state, meta = lines[way]
            slot = meta & (SLOTS - 1)
            busy = state == COUNTER and (answer.busy or slot in pending_adds)
            busy = busy or (state == QUEUE and (queue_fields(meta)[1] < 0 or answer.follow_pending))
            code = op.data & 7
            held = (op.bank_set == SETS_PER_BANK - 1 and way - HELD_WAY in range(MSHRS)) or (
                op.bank_set == 0 and way == WRITE_BACK_WAY and not self.wb_free
            )
            if code not in (0, 1):
                exp.resp = ERROR
            elif poison[way] and held and not SPM:
                # The refill or copy-out still writes the way, so its entry waits for the walk's retry
                exp.resp = ERROR
                unreadable = True
            elif poison[way] and not (self.drop_held == (op.bank_set, way) and answer.slot_dropped):
                # The slot the entry may hold is freed by set and way first, one line of the bank at a time
                exp.resp = ERROR
                unreadable = True
                # A held line that no walk comes back to is given up once every other line of the bank could
                # have been refused in between
                stale = self.drop_passed == SETS_PER_BANK
                exp.slot_drop = self.drop_held is None or (answer.slot_dropped and stale)
                if exp.slot_drop:
                    self.drop_held = (op.bank_set, way)
                    self.drop_passed = 0
                elif not names_held and not stale:
                    self.drop_passed += 1
            elif poison[way]:
                self.drop_held = None
                heal = True
                new = (SCRATCHPAD, 0) if code == 0 else (INVALID, 0)
                exp.dop = D_ZERO if code == 0 else D_NONE
            elif code == 0 and state in (DIRTY, EVICTING):
                # A DIRTY line is written back and dropped, so the walk's retry finds it INVALID
                exp.resp = ERROR
                if state == DIRTY and not SPM and self.wb_free:
                    exp.claim = (way, DIRTY, meta, 1)
                    new = (EVICTING, meta)
            elif busy:
                exp.resp = ERROR
            elif code == 0:
                if state == COUNTER:
                    exp.slot_free = slot
                new = (SCRATCHPAD, 0)
                exp.dop = D_ZERO
            elif state >= SCRATCHPAD:
                if state == COUNTER:
                    exp.slot_free = slot
                new = (INVALID, 0)
        elif requester == MISS and op.op == B_EVICT_READ:
            # Copy-out row read of a victim, whatever its state
            exp.way = op.way
            exp.dop = D_READ
        elif requester == MISS and op.op == B_FILL and op.owner & 4:
            # End of a clean: state only
            exp.way = op.way
            new = (INVALID, 0) if op.owner & 2 else (CLEAN, lines[op.way][1])
        elif requester == MISS and op.op == B_FILL:
            exp.way = op.way
            # The row 1 fill writes the whole entry, so it writes an uncorrectable one good
            heal = bool(op.row and poison[op.way])
            unreadable = bool(poison[op.way] and not op.row)
            if op.owner & 2:
                new = (INVALID, 0)
            else:
                exp.dop = D_WRITE
                if op.row:
                    new = (DIRTY if op.owner & 1 else CLEAN, op.tag)
        elif op.cached:
            if self.spm or op.op not in (B_READ, B_WRITE):
                exp.resp = ERROR
            elif any(poison):
                exp.resp = ECC
            else:
                hits = [
                    w
                    for w in range(NUM_WAYS)
                    if lines[w][0] in (CLEAN, DIRTY, EVICTING) and lines[w][1] == op.tag
                ]
                assert len(hits) <= 1, "model state holds a tag twice"
                if not hits:
                    # the testbench's MSHRs are all busy, so a core miss waits
                    if core:
                        exp.nack = True
                    else:
                        exp.resp = MISSED
                else:
                    way = hits[0]
                    exp.way = way
                    state, tag = lines[way]
                    if state == EVICTING:
                        if core:
                            exp.nack = True
                        else:
                            exp.resp = MISSED
                    elif op.op == B_READ:
                        exp.dop = D_READ
                    else:
                        exp.dop = D_WRITE if full else D_MERGE
                        new = (DIRTY, tag)
        else:
            way = op.way
            exp.way = way
            state, meta = lines[way]
            slot = meta & (SLOTS - 1)
            if poison[way]:
                exp.resp = ECC
            elif state < SCRATCHPAD:
                exp.resp = ERROR
            elif op.op == B_READ:
                exp.dop = D_READ
            elif op.op == B_WRITE:
                if state == SCRATCHPAD:
                    exp.dop = D_WRITE if full else D_MERGE
                elif state == COMMAND:
                    if not core:
                        exp.resp = ERROR
                    elif op.row:
                        exp.dop = D_WRITE if full else D_MERGE
                    else:
                        flags = meta & 0xF
                        for word in range(4):
                            if word_strobes(op.strb, word) == 0xFF:
                                flags |= 1 << word
                        if flags == 0xF:
                            exp.xfer_claim = True
                            if answer.xfer_grant:
                                exp.dop = D_COMMAND
                                new = (COMMAND, meta & ~0xF)
                            else:
                                exp.nack = True
                        else:
                            exp.dop = D_MERGE
                            new = (COMMAND, (meta & ~0xF) | flags)
                elif state == QUEUE:
                    new = self.queue_write(requester, op, meta, answer, exp)
                elif state == COUNTER:
                    value = word_strobes(op.strb, 0)
                    setter = word_strobes(op.strb, 1)
                    if op.row:
                        exp.dop = D_WRITE if full else D_MERGE
                    elif value and (value != 0xFF or setter):
                        exp.resp = ERROR
                    elif value:
                        exp.dop = D_ADD
                        exp.slot = slot
                    elif setter:
                        exp.dop = D_MERGE
                        exp.strb = op.strb | setter
                        word1 = (op.data >> 64) & ((1 << 64) - 1)
                        exp.data = (op.data & ~((1 << 64) - 1)) | word1
                    else:
                        exp.dop = D_MERGE
                else:
                    exp.resp = ERROR
            elif op.op == B_ACK_ADD:
                if state == COUNTER and op.row == 0:
                    exp.dop = D_ADD
                    exp.strb = 0xFF
                    exp.slot = slot
                    if (op.data >> 64) & 1:
                        # failure acknowledgment: sticky error bit above the slot
                        new = (COUNTER, meta | SLOTS)
                else:
                    exp.resp = ERROR
            elif op.op == B_CTRL_READ:
                if core:
                    exp.dop = D_META
                else:
                    exp.resp = ERROR
            elif op.op == B_CTRL_WRITE:
                words = [w for w in range(4) if op.strb == 0xFF << (8 * w)]
                value = (op.data >> (64 * words[0])) & 0x3F if words else 0
                target = value & 7
                if not core or not words or target < SCRATCHPAD or (target == QUEUE and value >> 3 > 6):
                    # A queue's size code is at most 6
                    exp.resp = ERROR
                elif state == COUNTER and target == COUNTER:
                    pass
                elif state == COUNTER and (answer.busy or slot in pending_adds):
                    exp.nack = True
                elif state == QUEUE and queue_fields(meta)[1] < 0 and target != QUEUE:
                    exp.resp = ERROR
                elif state == QUEUE and answer.follow_pending:
                    # A late body write or delivery read of the line would meet its next use
                    exp.nack = True
                elif target == COUNTER:
                    exp.slot_claim = True
                    if answer.slot_grant:
                        new = (COUNTER, answer.slot_granted)
                    elif answer.slot_none_free:
                        exp.resp = ERROR
                        exp.slot_denied = True
                    else:
                        exp.nack = True
                else:
                    if state == COUNTER:
                        exp.slot_free = slot
                    meta_new = (value >> 3) << 20 if target == QUEUE else 0
                    new = (target, meta_new)
                    if target == SCRATCHPAD:
                        exp.dop = D_ZERO
            else:
                exp.resp = ERROR

        reserved = requester == NI_IN and not (op.rtag >> REPLY_TAG_BIT) & 1 and (op.rtag >> QUEUE_TAG_BIT) & 1
        exp.follow_release = bool(reserved and exp.follow is None)

        if exp.way is not None and not unreadable:
            exp.meta = new if new is not None else lines[exp.way]

        if not exp.nack:
            change = new is not None and new != lines[exp.way]
            if new is not None:
                lines[exp.way] = new
            correct = from_ram and self.flip[op.bank_set]
            exp.write = change or correct or heal
            if exp.write:
                self.flip[op.bank_set] = False
                self.flip_ways[op.bank_set].clear()
            # A locked op meets only its own entry, a cached op every entry it compares
            if from_ram and (any(poison) if op.cached else poison[op.way]):
                exp.report = ERR_UNCORRECTED
            elif correct:
                exp.report = ERR_CORRECTED
            elif exp.slot_denied:
                exp.report = ERR_SLOTS
            elif core and op.op != B_MAINT and exp.resp == ERROR and not exp.full:
                exp.report = ERR_LOCAL
            if exp.report in (ERR_LOCAL, ERR_SLOTS):
                # Both are logged at the access's address, the alias address for a control alias store
                exp.addr = self.access_addr(op)
            elif op.cached or line_op(requester, op):
                exp.addr = dram_line(op.tag, op.bank_set)
            else:
                exp.addr = self.line_addr(op)
                if op.op in (B_CTRL_READ, B_CTRL_WRITE):
                    exp.addr |= 1 << 31  # control alias accesses are reported at their alias address
            if heal:
                poison[exp.way] = False
        return exp

    def queue_write(self, requester, op, meta, answer, exp):
        """A write to a QUEUE line: plain words, or the enqueue and dequeue rules of the table."""
        core = requester == CORE
        reply = requester == NI_IN and (op.rtag >> REPLY_TAG_BIT) & 1
        reserved = requester == NI_IN and not reply and (op.rtag >> QUEUE_TAG_BIT) & 1
        queue_words = op.row == 0 and op.strb & 0xFFFF
        head, count, code = queue_fields(meta)
        if reply:
            exp.resp = ERROR
            return None
        if not queue_words:
            if requester in (CORE, NI_IN):
                exp.dop = D_WRITE if op.strb == FULL_ROW else D_MERGE
            else:
                exp.resp = ERROR
            return None
        enqueue = op.row == 0 and op.strb == 0xFF
        dequeue = op.row == 0 and op.strb == 0xFF00
        if not (enqueue or dequeue) or not (core or reserved) or code > 6:
            exp.resp = ERROR
            return None
        entries = 8 << code
        line = self.line_addr(op)
        follow = Follow(line_set=op.bank_set << 3 | BANK, way=op.way, owner=op.owner)

        def entry_addr(index):
            return line + 64 + 8 * (index % entries)

        if enqueue:
            item = op.data & MASK64
            follow.value = item
            if count == entries:
                exp.resp = ERROR if core else MISSED
                exp.full = True
                return None
            if count < 0:
                follow.deliver = 1
                follow.from_entry = 1
                follow.addr = entry_addr(head)
                head, count = (head + 1) % entries, count + 1
            else:
                follow.addr = entry_addr(head + count)
                count += 1
        else:
            response = (op.data >> 64) & MASK40
            side = (op.data >> 192) & MASK64
            # A response in any tile window. The core port and NI-in stamp the dequeue as it issues and pass
            # the stamp in the side word.
            ok = response >> 39 and (core or not (side >> 8) & 1)
            stamp = side & 0xFF
            if not ok:
                exp.resp = ERROR
                return None
            follow.value = op.owner << 48 | stamp << 40 | (response & ~7)
            if count > 0:
                follow.deliver = 1
                follow.addr = entry_addr(head)
                head, count = (head + 1) % entries, count - 1
            elif count == -entries:
                follow.deliver = 1
                follow.failure = 1
                follow.addr = line + 8 * FAILURE_WORD
            else:
                follow.addr = entry_addr(head - count)
                count -= 1
        if core:
            exp.follow_claim = True
            if not answer.follow_grant:
                exp.nack = True
                return None
        exp.follow = follow
        return (QUEUE, queue_meta(head, count, code))


class Bench:
    def __init__(self, dut, seed, limit=200000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TagModel(SPM)
        self.stats = Stats()
        self.limit = limit
        self.cycle_count = 0
        self.seq = 0
        self.p_slot = 0.7
        self.p_busy = 0.3
        self.p_xfer = 0.6
        self.p_follow = 0.7
        self.p_pending = 0.0
        self.p_idle = 0.0
        self.drop_delay = (1, 6)  # cycles the event unit takes for a drop
        self.drop_done = 0  # cycle from which the bank's last drop is done
        self.drops = []
        self.scrub_on = False
        self.scrub_grants = []
        self.clear()

    def clear(self):
        self.core = deque()
        self.other = deque()
        self.x = None
        self.t1 = None
        self.t2 = None
        self.d1_expect = None
        self.written_set = None  # set the op now in D1 writes
        self.pending_adds = [None, None]
        self.writes = deque()
        self.pool = set(range(SLOTS))
        self.follows = []
        self.trace = []  # what each op did at T2, as the design answered
        self.freed = []
        self.claims = []  # write-back lines claimed, as the miss unit takes them from the claim

    # RAM BACKDOOR
    def _macro(self, column):
        return self.dut.u_pipe.u_tag_ram.g_macros.g_row[0].g_col[column].u_macro

    def read_set(self, bank_set):
        word = 0
        for column in range((SET_W + MACRO_W - 1) // MACRO_W):
            word |= int(self._macro(column).mem[bank_set].value) << (column * MACRO_W)
        return word & ((1 << SET_W) - 1)

    def write_set(self, bank_set, word):
        for column in range((SET_W + MACRO_W - 1) // MACRO_W):
            self._macro(column).mem[bank_set].value = (word >> (column * MACRO_W)) & (
                (1 << MACRO_W) - 1
            )

    def encode_set(self, lines):
        word = 0
        for way, (state, tag) in enumerate(lines):
            payload = state << TAG_W | tag
            word |= (encode(payload) << PAYLOAD_W | payload) << (way * ENTRY_W)
        return word

    def preload(self, bank_set, lines):
        """Backdoor load of one set while the pipe is idle."""
        self.write_set(bank_set, self.encode_set(lines))
        self.model.lines[bank_set] = list(lines)

    def lock_set(self, bank_set):
        """Ways 1..15 of a set locked as SCRATCHPAD, as a region lock leaves them."""
        first = SCRATCHPAD if SPM else INVALID
        self.preload(bank_set, [(first, 0)] + [(SCRATCHPAD, 0)] * (NUM_WAYS - 1))

    def flip_bits(self, bank_set, way, bits):
        word = self.read_set(bank_set)
        for bit in bits:
            word ^= 1 << (way * ENTRY_W + bit)
        self.write_set(bank_set, word)

    def inject(self, bank_set, way, bits):
        """Flip entry bits and tell the model: one bit is correctable, two poison the entry."""
        self.flip_bits(bank_set, way, bits)
        if len(bits) == 1:
            self.model.flip[bank_set] = True
            self.model.flip_ways[bank_set].add(way)
        else:
            self.model.poison[bank_set][way] = True

    # CLOCK AND RESET
    async def start(self):
        dut = self.dut
        # Reset is low before the first clock edge, so no assertion sees random state.
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.tile_id_i.value = TILE
        dut.data_ready_i.value = 1
        self.idle_inputs()
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.grant_i.value = 0
        dut.grant_requester_i.value = 0
        dut.grant_op_i.value = 0
        dut.grant_cached_i.value = 0
        dut.grant_way_i.value = 0
        dut.grant_tag_i.value = 0
        dut.grant_bank_set_i.value = 0
        dut.grant_row_i.value = 0
        dut.grant_owner_i.value = 0
        dut.grant_strb_i.value = 0
        dut.grant_data_i.value = 0
        dut.grant_rtag_i.value = 0
        dut.slot_grant_i.value = 0
        dut.slot_none_free_i.value = 0
        dut.slot_granted_i.value = 0
        dut.busy_i.value = 0
        dut.xfer_grant_i.value = 0
        dut.follow_grant_i.value = 0
        dut.slot_dropped_i.value = 1
        dut.scrub_enable_i.value = 0
        dut.scrub_interval_i.value = 0
        dut.scrub_grant_i.value = 0
        dut.wb_free_i.value = 0

    async def reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            self.tick()
        self.dut.rst_ni.value = 1
        self.clear()
        self.model.reset()
        self.drop_done = 0
        await self.wait_ready()

    async def wait_ready(self):
        for _ in range(SETS_PER_BANK + 20):
            await RisingEdge(self.dut.clk_i)
            self.tick()
            # A scrubber is parked only after it has checked its last row
            assert not int(self.dut.scrub_parked_o.value), "scrubber parked after reset"
            if int(self.dut.ready_o.value):
                return
        raise AssertionError("ready never rose after reset")

    def tick(self):
        self.cycle_count += 1
        assert self.cycle_count < self.limit, "cycle watchdog"

    # TRAFFIC
    def push(self, op):
        op.seq = self.seq
        self.seq += 1
        if op.rtag == 0:
            op.rtag = op.seq & 0xFF
        (self.core if op.requester == CORE else self.other).append(op)

    def pick(self):
        if self.rng.random() < self.p_idle:
            return None
        heads = [queue for queue in (self.core, self.other) if queue]
        if not heads:
            return None
        queue = min(heads, key=lambda q: q[0].seq)
        return queue.popleft()

    def drive(self, op):
        dut = self.dut
        if op is None:
            dut.grant_i.value = 0
            return
        dut.grant_i.value = 1
        dut.grant_requester_i.value = op.requester
        dut.grant_op_i.value = op.op
        dut.grant_cached_i.value = op.cached
        dut.grant_way_i.value = op.way
        dut.grant_tag_i.value = op.tag
        dut.grant_bank_set_i.value = op.bank_set
        dut.grant_row_i.value = op.row
        dut.grant_owner_i.value = op.owner
        dut.grant_domain_i.value = access_domain(op)
        dut.grant_offset_i.value = beat_offset(op)
        dut.grant_strb_i.value = op.strb
        dut.grant_data_i.value = op.data
        dut.grant_rtag_i.value = op.rtag

    def answer(self):
        answer = EventAnswer()
        answer.slot_grant = bool(self.pool) and self.rng.random() < self.p_slot
        answer.slot_granted = (
            self.rng.choice(sorted(self.pool)) if self.pool else self.rng.randrange(SLOTS)
        )
        answer.slot_none_free = not self.pool or (
            not answer.slot_grant and self.rng.random() < 0.5
        )
        answer.busy = self.rng.random() < self.p_busy
        answer.xfer_grant = self.rng.random() < self.p_xfer
        answer.follow_grant = self.rng.random() < self.p_follow
        answer.follow_pending = self.rng.random() < self.p_pending
        answer.slot_dropped = self.cycle_count >= self.drop_done
        dut = self.dut
        dut.slot_dropped_i.value = int(answer.slot_dropped)
        dut.follow_pending_i.value = int(answer.follow_pending)
        dut.slot_grant_i.value = int(answer.slot_grant)
        dut.slot_none_free_i.value = int(answer.slot_none_free)
        dut.slot_granted_i.value = answer.slot_granted
        dut.busy_i.value = int(answer.busy)
        dut.xfer_grant_i.value = int(answer.xfer_grant)
        dut.follow_grant_i.value = int(answer.follow_grant)
        dut.wb_free_i.value = int(self.model.wb_free)
        return answer

    async def cycle(self):
        """One clock cycle from just after a rising edge to the next one."""
        dut = self.dut
        ready = int(dut.ready_o.value)
        op = self.pick() if ready else None
        self.drive(op)
        scrub = None
        if op is None and ready and self.scrub_on:
            # The scrubber's state of this cycle is seen once the edge has been evaluated
            await ReadWrite()
        if op is None and ready and self.scrub_on and int(dut.scrub_request_o.value):
            half = int(dut.scrub_half_addr_o.value)
            scrub = ScrubOp(half >> 4, half & 0xF, int(dut.scrub_row_o.value))
            self.scrub_grants.append((self.cycle_count, scrub))
            op = scrub
        dut.scrub_grant_i.value = int(scrub is not None)
        answer = self.answer()
        if op is not None:
            op.grant_cycle = self.cycle_count
        self.x = op

        await ReadOnly()
        self.check_d1()
        self.check_t1(answer)
        self.check_t2(answer)

        await RisingEdge(dut.clk_i)
        self.tick()

    def check_d1(self):
        dut = self.dut
        exp = self.d1_expect
        slot_free = int(dut.slot_free_o.value)
        err_valid = int(dut.err_valid_o.value)
        want_free = exp is not None and exp.slot_free is not None
        assert slot_free == int(want_free), f"slot_free {slot_free}, expected {want_free}"
        if want_free:
            freed = int(dut.slot_freed_o.value)
            assert freed == exp.slot_free, f"slot freed {freed}, expected {exp.slot_free}"
            assert freed not in self.pool, f"slot {freed} freed twice"
            self.pool.add(freed)
            self.freed.append(freed)
        want_report = exp is not None and exp.report is not None
        assert err_valid == int(want_report), f"err valid {err_valid}, expected {want_report}"
        if want_report:
            cls = int(dut.err_cls_o.value)
            addr = int(dut.err_addr_o.value)
            source = int(dut.err_source_o.value)
            assert cls == exp.report, f"err class {cls}, expected {exp.report}"
            assert addr == exp.addr, f"err addr {addr:#x}, expected {exp.addr:#x}"
            if exp.scrub:
                want_source = SCRUB_SOURCE
            else:
                want_source = exp.requester << (TILE_W + 4) | TILE << 4 | exp.owner
            assert source == want_source, f"err source {source:#x}, expected {want_source:#x}"
            self.stats.reports.append((cls, addr))
            if exp.scrub:
                self.stats.scrub_reports.append((cls, addr))
        scrub_corrected = int(dut.scrub_tag_corrected_o.value)
        scrub_uncorrectable = int(dut.scrub_tag_uncorrectable_o.value)
        want_scrub = want_report and exp.scrub
        assert scrub_corrected == int(want_scrub and exp.report == ERR_CORRECTED), "scrub corrected pulse"
        assert scrub_uncorrectable == int(want_scrub and exp.report == ERR_UNCORRECTED), "scrub poison pulse"


    def from_ram(self, op):
        """No write to the op's set landed in the three cycles the RAM read could miss."""
        while self.writes and self.writes[0][0] < op.grant_cycle - 3:
            self.writes.popleft()
        newer = [c for c, s in self.writes if s == op.bank_set and c >= op.grant_cycle - 3]
        if newer:
            if max(newer) == op.grant_cycle - 1:
                self.stats.bypass_t2 += 1
            else:
                self.stats.bypass_t1 += 1
        return not newer

    def check_t1(self, answer):
        """The busy query names the slot of the op's line as T1 sees it, and T2 takes the answer."""
        op = self.t1
        if op is None or isinstance(op, ScrubOp):
            return
        op.busy = answer.busy
        state, meta = self.model.lines[op.bank_set][op.way]
        if op.op in (B_CTRL_WRITE, B_MAINT) and state == COUNTER and not self.model.poison[op.bank_set][op.way]:
            busy_slot = int(self.dut.busy_slot_o.value)
            want = meta & (SLOTS - 1)
            assert busy_slot == want, f"busy slot {busy_slot}, expected {want}: op seq {op.seq} {op}"

    def check_t2(self, answer):
        dut = self.dut
        nack = int(dut.nack_o.value)
        valid = int(dut.dp_valid_o.value)
        slot_claim = int(dut.slot_claim_o.value)
        xfer_claim = int(dut.xfer_claim_o.value)
        follow_claim = int(dut.follow_claim_o.value)
        follow_push = int(dut.follow_push_o.value)
        follow_release = int(dut.follow_release_o.value)
        slot_drop = int(dut.slot_drop_o.value)
        claim = int(dut.claim_o.value)
        op = self.t2
        self.d1_expect = None
        written_set = self.written_set
        self.written_set = None
        adds = [slot for slot in self.pending_adds if slot is not None]
        self.pending_adds = [None, self.pending_adds[0]]

        if op is None:
            assert not nack and not valid, "nack or data op without an op in T2"
            assert not slot_claim and not xfer_claim, "claim without an op in T2"
            assert not (follow_claim or follow_push or follow_release), "follow-on without an op in T2"
            assert not slot_drop, "drop without an op in T2"
            assert not claim, "claim without an op in T2"
        elif isinstance(op, ScrubOp):
            exp = self.model.scrub(op, self.from_ram(op))
            tag = f"scrub {op}"
            assert not nack and valid, f"scrub check nacked or missing: {tag}"
            assert not slot_claim and not xfer_claim, f"scrub check claimed a slot: {tag}"
            assert not slot_drop, f"scrub check dropped a line: {tag}"
            assert not claim, f"scrub check claimed: {tag}"
            assert int(dut.dp_scrub_o.value) == 1, f"scrub flag missing: {tag}"
            got = (int(dut.dp_op_o.value), int(dut.dp_half_addr_o.value), int(dut.dp_row_o.value),
                   int(dut.dp_strb_o.value))
            want = (exp.dop, op.bank_set << 4 | op.way, op.row, 0)
            assert got == want, f"scrub data op {got}, expected {want}: {tag}"
            self.stats.scrubs += 1
            if exp.write:
                self.writes.append((op.grant_cycle, op.bank_set))
                self.written_set = op.bank_set
            self.d1_expect = exp
        else:
            assert int(dut.dp_scrub_o.value) == 0, "scrub flag on a queue op"
            # A set written by the op ahead may hold another slot than T1 asked for, so it counts as busy.
            seen = replace(answer, busy=op.busy or written_set == op.bank_set)
            exp = self.model.decide(op.requester, op, seen, adds, self.from_ram(op))
            exp.requester = op.requester
            exp.owner = access_domain(op) if op.requester == CORE else 0 if line_op(op.requester, op) else op.owner
            tag = f"op seq {op.seq} {op}"
            assert nack == int(exp.nack), f"nack {nack}, expected {exp.nack}: {tag}"
            assert slot_claim == int(exp.slot_claim), f"slot claim {slot_claim}: {tag}"
            assert xfer_claim == int(exp.xfer_claim), f"xfer claim {xfer_claim}: {tag}"
            assert follow_claim == int(exp.follow_claim), f"follow claim {follow_claim}: {tag}"
            want_push = exp.follow is not None and not exp.nack
            assert follow_push == int(want_push), f"follow push {follow_push}: {tag}"
            assert follow_release == int(exp.follow_release), f"follow release {follow_release}: {tag}"
            assert slot_drop == int(exp.slot_drop), f"slot drop {slot_drop}, expected {exp.slot_drop}: {tag}"
            want_claim = exp.claim is not None and not exp.nack
            assert claim == int(want_claim), f"claim {claim}, expected {want_claim}: {tag}"
            seen_claim = self.check_claim(op, exp) if claim else None
            self.trace.append((
                op.requester, op.op, op.bank_set, op.way, op.data & 7, nack, valid,
                int(dut.dp_op_o.value) if valid else None,
                int(dut.dp_resp_o.value) if valid else None,
                (int(dut.dp_meta_state_o.value), int(dut.dp_meta_tag_o.value)) if valid else None,
                slot_drop, seen_claim,
            ))
            if slot_drop:
                # The event unit answers not done from the next cycle until it has freed the slot
                self.drop_done = self.cycle_count + 2 + self.rng.randint(*self.drop_delay)
                self.drops.append((op.bank_set, op.way))
            if want_push:
                record = int(dut.follow_record_o.value)
                assert record == exp.follow.pack(), f"follow record {record:#x}, expected {exp.follow}: {tag}"
                self.follows.append(exp.follow)
                self.stats.follows += 1
            if slot_claim:
                line = int(dut.slot_line_o.value)
                want = self.model.line_addr(op)
                assert line == want, f"slot line {line:#x}, expected {want:#x}"
                if answer.slot_grant:
                    self.pool.discard(answer.slot_granted)
            if op.op in (B_CTRL_WRITE, B_MAINT):
                query = (int(dut.follow_query_way_o.value), int(dut.follow_query_set_o.value))
                assert query == (op.way, op.bank_set), f"pending query for {query}: {tag}"
            if exp.nack:
                assert not valid, f"data op with nack: {tag}"
                self.stats.nacks += 1
                # A cached op on an EVICTING line would retry forever with no miss unit, so the
                # bench gives it up after a few nacks.
                op.retries += 1
                replay = [op] if not (op.cached and op.retries > 4) else []
                if self.t1 is not None and self.t1.requester == CORE:
                    replay.append(self.t1)
                    self.t1 = None
                if self.x is not None and self.x.requester == CORE:
                    replay.append(self.x)
                    self.x = None
                self.stats.killed += len(replay) - (1 if replay and replay[0] is op else 0)
                for victim in reversed(replay):
                    self.core.appendleft(victim)
            else:
                assert valid, f"no data op: {tag}"
                self.compare(op, exp)
                self.stats.passed += 1
                self.stats.dops[exp.dop] = self.stats.dops.get(exp.dop, 0) + 1
                self.stats.resps[exp.resp] = self.stats.resps.get(exp.resp, 0) + 1
                if exp.write:
                    self.writes.append((op.grant_cycle, op.bank_set))
                    self.written_set = op.bank_set
                if exp.dop == D_ADD:
                    self.pending_adds[0] = exp.slot
                self.d1_expect = exp

        self.t2 = self.t1
        self.t1 = self.x
        self.x = None

    def check_claim(self, op, exp):
        """A set and way op's claim of the write-back line: a maintenance claim of its own way, whose
        victim entry gives the line written back. The write-back line is busy from the next cycle."""
        dut = self.dut
        got = (int(dut.claim_victim_way_o.value), int(dut.claim_victim_state_o.value),
               int(dut.claim_victim_tag_o.value), int(dut.claim_drop_o.value))
        assert got == exp.claim, f"claim victim {got}, expected {exp.claim}: op seq {op.seq} {op}"
        kind = (int(dut.claim_maint_o.value), int(dut.claim_alloc_o.value), int(dut.claim_bank_set_o.value))
        assert kind == (1, 0, op.bank_set), f"claim maint, alloc, set {kind}: op seq {op.seq} {op}"
        self.model.wb_free = False
        line = dram_line(got[2], kind[2])
        self.claims.append(line)
        return got, line

    def compare(self, op, exp):
        dut = self.dut
        tag = f"op seq {op.seq} {op}"
        got = {
            "op": int(dut.dp_op_o.value),
            "resp": int(dut.dp_resp_o.value),
            "requester": int(dut.dp_requester_o.value),
            "rtag": int(dut.dp_rtag_o.value),
            "owner": int(dut.dp_owner_o.value),
            "domain": int(dut.dp_domain_o.value),
            "row": int(dut.dp_row_o.value),
        }
        want = {
            "op": exp.dop,
            "resp": exp.resp,
            "requester": op.requester,
            "rtag": op.rtag,
            "owner": op.owner,
            "domain": exp.owner,
            "row": op.row,
        }
        assert got == want, f"data op {got}, expected {want}: {tag}"
        if exp.dop in RAM_DATA_OPS:
            half = int(dut.dp_half_addr_o.value)
            want_half = op.bank_set << 4 | exp.way
            assert half == want_half, f"half address {half:#x}, expected {want_half:#x}: {tag}"
        if exp.dop in STRB_DATA_OPS:
            strb = int(dut.dp_strb_o.value)
            data = int(dut.dp_data_o.value)
            assert strb == exp.strb, f"strobes {strb:#x}, expected {exp.strb:#x}: {tag}"
            assert data == exp.data, f"data mismatch: {tag}"
        if exp.dop == D_ADD:
            slot = int(dut.dp_slot_o.value)
            assert slot == exp.slot, f"slot {slot}, expected {exp.slot}: {tag}"
        if exp.meta is not None and exp.resp != ECC:
            meta = (int(dut.dp_meta_state_o.value), int(dut.dp_meta_tag_o.value))
            assert meta == exp.meta, f"meta {meta}, expected {exp.meta}: {tag}"

    async def drain(self, extra=6):
        """Run until every queued op has passed T2 and D1, granting no scrub check meanwhile."""
        scrub_on = self.scrub_on
        self.scrub_on = False
        for _ in range(2000):
            if not self.core and not self.other and self.x is None:
                if self.t1 is None and self.t2 is None:
                    break
            await self.cycle()
        else:
            raise AssertionError("ops never drained")
        for _ in range(extra):
            await self.cycle()
        self.scrub_on = scrub_on

    # RANDOM CONTENT
    def random_lines(self, tags):
        lines = []
        used_tags = set()
        for way in range(NUM_WAYS):
            locked = SPM or (way != 0 and self.rng.random() < 0.6)
            if locked:
                state = self.rng.choice([SCRATCHPAD, COMMAND, COUNTER, QUEUE])
                meta = 0
                if state == COMMAND:
                    meta = self.rng.randrange(15)
                elif state == COUNTER:
                    if not self.pool:
                        state = SCRATCHPAD
                    else:
                        slot = self.rng.choice(sorted(self.pool))
                        self.pool.discard(slot)
                        meta = slot
                elif state == QUEUE:
                    code = self.rng.choice([0, 0, 1, 6])
                    entries = 8 << code
                    count = self.rng.choice([0, entries, -entries, self.rng.randrange(-entries, entries + 1)])
                    meta = queue_meta(self.rng.randrange(entries), count, code)
                lines.append((state, meta))
            else:
                state = self.rng.choice([INVALID, CLEAN, DIRTY, CLEAN, DIRTY, EVICTING])
                free = [t for t in tags if t not in used_tags]
                if state != INVALID and free:
                    tag = self.rng.choice(free)
                    used_tags.add(tag)
                else:
                    state = INVALID
                    tag = self.rng.randrange(1 << TAG_W)
                lines.append((state, tag))
        return lines

    def random_op(self, sets, tags):
        rng = self.rng
        requester = rng.choice([CORE, CORE, CORE, NI_IN, NI_OUT, MISS])
        bank_set = rng.choice(sets)
        kind = rng.random()
        op = Op(requester=requester, op=B_READ, bank_set=bank_set)
        op.way = rng.randrange(NUM_WAYS) if rng.random() < 0.1 else rng.randrange(1, NUM_WAYS)
        op.tag = rng.randrange(1 << TAG_W)
        op.row = int(rng.random() < 0.25)
        op.owner = rng.randrange(16)
        op.data = rng.getrandbits(256)
        op.strb = rng.choice(
            [
                FULL_ROW,
                0xFF,
                0xFF00,
                0xFFFF,
                0xFF0000,
                0xFF000000,
                0x0F,
                rng.getrandbits(32),
                0xFF00FF,
            ]
        )
        if kind < 0.2:
            op.op = B_READ
        elif kind < 0.45:
            op.op = B_WRITE
            if rng.random() < 0.5:
                op.strb = 0xFF << (8 * rng.randrange(4))
                if rng.random() < 0.5:
                    op.strb = rng.choice([0xFF, 0xFF00])
                    op.row = 0
                # Response addresses in the own window and in other tiles' windows
                response = 1 << 39 | rng.choice([TILE, rng.randrange(128)]) << 32 | rng.getrandbits(31)
                op.data = (op.data & ~(MASK64 << 64)) | response << 64
                if op.requester == NI_IN and rng.random() < 0.7:
                    op.rtag = rng.getrandbits(8) & ~(1 << REPLY_TAG_BIT) | 1 << QUEUE_TAG_BIT
                    op.data &= ~(1 << 200)
        elif kind < 0.55:
            op.op = B_ACK_ADD
            op.strb = 0xFF
            op.row = int(rng.random() < 0.1)
        elif kind < 0.62:
            op.op = B_CTRL_READ
            op.requester = CORE if rng.random() < 0.9 else op.requester
        elif kind < 0.85:
            op.op = B_CTRL_WRITE
            op.requester = CORE if rng.random() < 0.9 else op.requester
            word = rng.randrange(4)
            op.strb = 0xFF << (8 * word) if rng.random() < 0.9 else rng.getrandbits(32)
            state = rng.choice([SCRATCHPAD, COMMAND, COUNTER, COUNTER, QUEUE, rng.randrange(8)])
            value = rng.getrandbits(58) << 6 | rng.randrange(8) << 3 | state
            op.data = value << (64 * word)
        elif kind < 0.97 and not SPM:
            op.op = rng.choice([B_READ, B_WRITE])
            op.cached = 1
            op.tag = rng.choice(tags)
        else:
            op.op = rng.choice([B_FILL, B_EVICT_READ, B_MAINT])
            # The miss unit fills and copies out only ways it chose as victims, never a locked line
            locked = self.model.lines[bank_set][op.way][0] in (SCRATCHPAD, COMMAND, COUNTER, QUEUE)
            if requester == MISS and op.op != B_MAINT and locked:
                op.op = B_MAINT
        if requester == CORE and rng.random() < 0.3:
            # a privileged access of another domain, its beat address at or below its first strobe
            op.domain = rng.randrange(16)
            op.offset = rng.randint(0, beat_offset(op))
        return op


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def ctrl_write(bank_set, way, state, word=0, size_code=0, row=0):
    value = size_code << 3 | state
    return Op(
        requester=CORE,
        op=B_CTRL_WRITE,
        bank_set=bank_set,
        way=way,
        row=row,
        strb=0xFF << (8 * word),
        data=value << (64 * word),
    )


def enqueue(bank_set, way, item, requester=CORE, rtag=0):
    if requester == NI_IN:
        rtag = rtag | 1 << QUEUE_TAG_BIT
    return Op(requester=requester, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFF, data=item, rtag=rtag)


def dequeue(bank_set, way, response, requester=CORE, side=0):
    data = response << 64 | side << 192
    rtag = 1 << QUEUE_TAG_BIT if requester == NI_IN else 0
    return Op(requester=requester, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFF00, data=data, rtag=rtag)


def line_op(requester, op):
    """A refill or copy-out op of the miss unit, which names its DRAM line and carries fill flags as owner."""
    return requester == MISS and op.op in (B_FILL, B_EVICT_READ)


def access_domain(op):
    return op.owner if op.domain is None else op.domain


def beat_offset(op):
    if op.offset is not None:
        return op.offset
    return (op.strb & -op.strb).bit_length() - 1 if op.strb else 0


def own_address(offset):
    return 1 << 39 | TILE << 32 | offset


def ctrl_read(bank_set, way):
    return Op(requester=CORE, op=B_CTRL_READ, bank_set=bank_set, way=way)


def first_cycle_grant(bench):
    """After ready the next cycle() call grants in the first cycle with ready high."""
    assert int(bench.dut.ready_o.value) == 1


@cocotb.test()
async def init_walk(dut):
    """Every set reads back as the build's initial state after the walk."""
    bench = await setup(dut, 11)
    init = SCRATCHPAD if SPM else INVALID
    for bank_set in range(SETS_PER_BANK):
        word = bench.read_set(bank_set)
        for way in range(NUM_WAYS):
            payload, corrected, uncorrectable = decode((word >> (way * ENTRY_W)) & ((1 << ENTRY_W) - 1))
            assert not corrected and not uncorrectable, f"set {bank_set} way {way} bad code"
            assert payload == init << TAG_W, f"set {bank_set} way {way} payload {payload:#x}"
    # Ready waits for the data bank as well
    dut.data_ready_i.value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(SETS_PER_BANK + 40):
        await RisingEdge(dut.clk_i)
        assert int(dut.ready_o.value) == 0, "ready before the data bank is done"
    dut.data_ready_i.value = 1
    await bench.wait_ready()
    # A grant in the first cycle after ready
    first_cycle_grant(bench)
    bench.push(ctrl_read(3, 2))
    await bench.drain()
    assert bench.stats.passed == 1


@cocotb.test()
async def back_to_back_bypass(dut):
    """State changes on one set every cycle, with every gap that selects another bypass path."""
    bench = await setup(dut, 12)
    bench.p_slot = 1.0
    bench.p_busy = 0.0
    bank_set = 7
    bench.lock_set(bank_set)
    sequence = [SCRATCHPAD, COMMAND, COUNTER, QUEUE, COUNTER, SCRATCHPAD, COMMAND]
    for gap in range(5):
        for index, state in enumerate(sequence):
            way = 1 + (index % 2)
            ops = [
                ctrl_write(bank_set, way, state, word=index % 4, size_code=index % 8),
                ctrl_read(bank_set, way),
                ctrl_read(bank_set, 3 - way),
            ]
            for op in ops:
                bench.push(op)
                for _ in range(1 + gap):
                    await bench.cycle()
        await bench.drain()
    assert bench.stats.bypass_t2 > 0 and bench.stats.bypass_t1 > 0
    dut._log.info(f"bypass T2 {bench.stats.bypass_t2} T1 {bench.stats.bypass_t1}")


@cocotb.test()
async def alias_transitions(dut):
    """Every control alias transition between locked states, refusals and slot exhaustion."""
    bench = await setup(dut, 13)
    bench.p_busy = 0.0
    locked = [SCRATCHPAD, COMMAND, COUNTER, QUEUE]
    bank_set = 9
    bench.lock_set(bank_set)
    for source in locked:
        for target in locked + [INVALID, CLEAN]:
            bench.p_slot = 1.0
            bench.push(ctrl_write(bank_set, 4, source))
            bench.push(ctrl_write(bank_set, 4, target, word=3))
            bench.push(ctrl_read(bank_set, 4))
            await bench.drain()
            want = target if target in locked else source
            assert bench.model.lines[bank_set][4][0] == want
    # Entering COUNTER with no free slot
    bench.p_slot = 0.0
    bench.push(ctrl_write(bank_set, 5, SCRATCHPAD))
    bench.push(ctrl_write(bank_set, 5, COUNTER))
    await bench.drain()
    assert bench.model.lines[bank_set][5][0] == SCRATCHPAD
    assert any(cls == ERR_SLOTS for cls, _ in bench.stats.reports)
    # Refused stores: non-core, partial word, two words, unlocked line
    refused = [
        Op(requester=NI_IN, op=B_CTRL_WRITE, bank_set=bank_set, way=4, strb=0xFF, data=COMMAND),
        Op(requester=CORE, op=B_CTRL_WRITE, bank_set=bank_set, way=4, strb=0x0F, data=COMMAND),
        Op(requester=CORE, op=B_CTRL_WRITE, bank_set=bank_set, way=4, strb=0xFFFF, data=COMMAND),
        Op(requester=NI_OUT, op=B_CTRL_READ, bank_set=bank_set, way=4),
    ]
    if not SPM:
        refused.append(ctrl_write(bank_set, 0, SCRATCHPAD))
        refused.append(ctrl_read(bank_set, 0))
    for op in refused:
        bench.push(op)
    errors = bench.stats.resps.get(ERROR, 0)
    await bench.drain()
    assert bench.stats.resps.get(ERROR, 0) == errors + len(refused)


@cocotb.test()
async def command_reverse(dut):
    """Arguments in reverse order, a firing store without a transfer slot, one stored again."""
    bench = await setup(dut, 14)
    bank_set = 12
    way = 6
    bench.lock_set(bank_set)
    bench.p_slot = 1.0
    bench.push(ctrl_write(bank_set, way, COMMAND))
    await bench.drain()

    def store(word, row=0):
        return Op(
            requester=CORE,
            op=B_WRITE,
            bank_set=bank_set,
            way=way,
            row=row,
            strb=0xFF << (8 * word),
            data=bench.rng.getrandbits(256),
        )

    for word in (3, 2, 1):
        bench.push(store(word))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (COMMAND, 0b1110)
    # The firing store is nacked while no transfer slot is free, then fires
    bench.p_xfer = 0.0
    bench.push(store(0))
    for _ in range(6):
        await bench.cycle()
    assert bench.stats.nacks > 0
    bench.p_xfer = 1.0
    await bench.drain()
    assert bench.stats.dops.get(D_COMMAND, 0) == 1
    assert bench.model.lines[bank_set][way] == (COMMAND, 0)
    # One argument again starts the next command, row 1 stores never count
    bench.push(store(2))
    bench.push(store(0, row=1))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (COMMAND, 0b0100)
    # One 32-byte store writes all four and fires
    bench.push(Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=FULL_ROW, data=5))
    await bench.drain()
    assert bench.stats.dops.get(D_COMMAND, 0) == 2


@cocotb.test()
async def counter_leave_busy(dut):
    """Leaving COUNTER while busy: nack, and the core ops in T1 and X die and replay in order."""
    bench = await setup(dut, 15)
    bank_set = 20
    way = 9
    bench.lock_set(bank_set)
    bench.p_slot = 1.0
    bench.p_busy = 0.0
    bench.push(ctrl_write(bank_set, way, COUNTER))
    await bench.drain()
    assert bench.model.lines[bank_set][way][0] == COUNTER
    bench.p_busy = 1.0
    bench.push(ctrl_write(bank_set, way, SCRATCHPAD))
    bench.push(Op(requester=CORE, op=B_ACK_ADD, bank_set=bank_set, way=way, strb=0xFF, data=1))
    bench.push(Op(requester=NI_IN, op=B_ACK_ADD, bank_set=bank_set, way=way, strb=0xFF, data=2))
    bench.lock_set(bank_set + 1)
    bench.push(ctrl_read(bank_set + 1, way))
    for _ in range(8):
        await bench.cycle()
    assert bench.stats.nacks >= 2
    assert bench.stats.killed >= 2
    bench.p_busy = 0.0
    await bench.drain()
    assert bench.model.lines[bank_set][way][0] == SCRATCHPAD
    # An add right ahead keeps the slot busy without the event unit saying so
    bench.push(ctrl_write(bank_set, way, COUNTER))
    await bench.drain()
    nacks = bench.stats.nacks
    bench.push(Op(requester=NI_IN, op=B_ACK_ADD, bank_set=bank_set, way=way, strb=0xFF, data=3))
    bench.push(ctrl_write(bank_set, way, SCRATCHPAD))
    await bench.drain()
    assert bench.stats.nacks > nacks
    assert bench.model.lines[bank_set][way][0] == SCRATCHPAD


@cocotb.test()
async def tag_ecc_counter(dut):
    """A correctable tag error on a locked counter line, then an uncorrectable one."""
    bench = await setup(dut, 16)
    bank_set = 33
    way = 11
    bench.lock_set(bank_set)
    bench.p_slot = 1.0
    bench.p_busy = 0.0
    bench.push(ctrl_write(bank_set, way, COUNTER))
    await bench.drain()
    slot = bench.model.lines[bank_set][way][1]
    for bit in (0, 5, TAG_W + 1, PAYLOAD_W + 2):
        bench.flip_bits(bank_set, way, [bit])
        bench.model.flip[bank_set] = True
        bench.push(Op(requester=NI_IN, op=B_ACK_ADD, bank_set=bank_set, way=way, strb=0xFF, data=7))
        bench.push(Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFF, data=9))
        await bench.drain()
        assert bench.stats.reports[-1][0] == ERR_CORRECTED
        word = bench.read_set(bank_set)
        payload, corrected, uncorrectable = decode((word >> (way * ENTRY_W)) & ((1 << ENTRY_W) - 1))
        assert not corrected and not uncorrectable, "corrected tag not written back"
        assert payload == COUNTER << TAG_W | slot
    assert bench.stats.dops.get(D_ADD, 0) == 8
    # Two flipped bits: the way answers BrspEcc and stays poisoned
    bench.flip_bits(bank_set, way, [1, 2])
    bench.model.poison[bank_set][way] = True
    bench.push(Op(requester=NI_IN, op=B_ACK_ADD, bank_set=bank_set, way=way, strb=0xFF, data=7))
    bench.push(ctrl_write(bank_set, 2, COMMAND))
    bench.push(ctrl_read(bank_set, way))
    await bench.drain()
    assert bench.stats.resps.get(ECC, 0) == 2
    assert ERR_UNCORRECTED in [cls for cls, _ in bench.stats.reports]


@cocotb.test()
async def tag_ecc_cached(dut):
    """Tag errors met by cached ops report the line's DRAM address."""
    bench = await setup(dut, 18)
    bank_set = 41
    tag = (1 << TAG_W) - 3
    lines = [(INVALID, 0)] * NUM_WAYS
    lines[6] = (CLEAN, tag)
    lines[7] = (DIRTY, 0x5A5A5A)
    bench.preload(bank_set, lines)
    # Backdoor writes land at the end of the time step, so the flips below wait a cycle
    await bench.cycle()
    want = dram_line(tag, bank_set)
    # One flipped bit in the hit way, then one in another way of the set
    for way, bit in ((6, 3), (7, TAG_W + 2)):
        bench.flip_bits(bank_set, way, [bit])
        bench.model.flip[bank_set] = True
        bench.push(Op(requester=CORE, op=B_READ, bank_set=bank_set, cached=1, tag=tag))
        await bench.drain()
        assert bench.stats.reports[-1] == (ERR_CORRECTED, want)
    # Two flipped bits: the set is poisoned for cached ops
    bench.flip_bits(bank_set, 7, [4, 9])
    bench.model.poison[bank_set][7] = True
    bench.push(Op(requester=MISS, op=B_WRITE, bank_set=bank_set, cached=1, tag=tag, owner=3))
    await bench.drain()
    assert bench.stats.reports[-1] == (ERR_UNCORRECTED, want)
    assert len(bench.stats.reports) == 3


@cocotb.test()
async def walk_meets_held_way(dut):
    """Unlock, then lock, of uncorrectable entries. In the cache build a way that an MSHR refills or the
    write-back line holds is refused and stays uncorrectable; every other way is rewritten."""
    bench = await setup(dut, 27)
    last = SETS_PER_BANK - 1
    lines = [(INVALID, 0)] * NUM_WAYS
    lines[HELD_WAY] = (EVICTING, 0x123456)
    lines[HELD_WAY + 1] = (EVICTING, 0x654321)
    lines[2] = (CLEAN, 0x0ABCDE)
    bench.preload(last, lines)
    lines = [(INVALID, 0)] * NUM_WAYS
    lines[WRITE_BACK_WAY] = (EVICTING, 0x0F0F0F)
    bench.preload(0, lines)
    await bench.cycle()
    held = [(last, HELD_WAY), (last, HELD_WAY + 1), (0, WRITE_BACK_WAY)]
    free = [(last, 2), (0, 3)]
    # Each flip reads the set back, so it waits for the one before to land
    for bank_set, way in held + free:
        bench.inject(bank_set, way, [1, 6])
        await bench.cycle()
    # A way the walk may rewrite is refused until the event unit has freed its line's slot, then rewritten by
    # a retry. The spm build has no refills, so every way is such a way there.
    rewritten = held + free if SPM else free
    for code in (1, 0):
        for bank_set, way in held + free:
            bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=code))
        await bench.drain()
        for _ in range(len(rewritten)):
            for bank_set, way in rewritten:
                if entry_of(bench, bank_set, way)[2]:
                    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=code))
            await bench.drain(extra=12)
    for bank_set, way in held + free:
        refused = not SPM and (bank_set, way) in held
        assert entry_of(bench, bank_set, way)[2] == refused, f"entry ({bank_set}, {way}) poisoned {not refused}"
    # Each line asks once, after the line before it in the bank is rewritten
    assert sorted(bench.drops) == sorted(rewritten), f"drops {bench.drops}"
    assert bench.stats.resps.get(ERROR, 0) >= (0 if SPM else 2 * len(held)) + len(rewritten)


@cocotb.test()
async def walk_drops_counter_line(dut):
    """Interface specification, Where requests meet: an unlock op meets the uncorrectable entry of a COUNTER line.
    It is refused and asks the event unit to free the line's slot by set and way, and only the retry after that
    is done rewrites the entry INVALID. The line is locked, made COUNTER and turns uncorrectable again, and its
    next unlock asks again rather than reuse the earlier answer."""
    bench = await setup(dut, 31)
    bank_set = 12
    way = 6
    bench.lock_set(bank_set)
    bench.p_slot = 1.0
    bench.p_busy = 0.0
    bench.drop_delay = (30, 30)
    unlock = Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=1)
    for round_index in range(2):
        bench.push(ctrl_write(bank_set, way, COUNTER))
        await bench.drain()
        assert bench.model.lines[bank_set][way][0] == COUNTER
        bench.inject(bank_set, way, [2, 9])
        await bench.cycle()
        errors = bench.stats.resps.get(ERROR, 0)
        bench.push(replace(unlock))
        await bench.drain()
        assert bench.drops == [(bank_set, way)] * (round_index + 1), f"drops {bench.drops}"
        assert entry_of(bench, bank_set, way)[2], "entry rewritten before its slot was freed"
        # A retry while the event unit works asks nothing more and is refused
        bench.push(replace(unlock))
        await bench.drain()
        assert entry_of(bench, bank_set, way)[2], "entry rewritten while the drop was not done"
        assert bench.stats.resps.get(ERROR, 0) == errors + 2
        for _ in range(40):
            await bench.cycle()
        bench.push(replace(unlock))
        await bench.drain()
        assert entry_of(bench, bank_set, way) == (INVALID << TAG_W, False, False)
        assert len(bench.drops) == round_index + 1
        bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=0))
        await bench.drain()
        assert bench.model.lines[bank_set][way][0] == SCRATCHPAD


@cocotb.test()
async def walk_drops_lines_in_turn(dut):
    """Interface specification, Where requests meet: an unlock walk meets three uncorrectable entries of the
    bank and retries them in turn, each retry long after the event unit has finished the last drop. Every
    line asks for its drop once, waits while another line's drop is not yet used, and is rewritten within
    four turns. A line whose walk never comes back holds the bank's drop until as many refusals of other lines
    as the bank has sets have passed, and then the waiting line takes it over."""
    bench = await setup(dut, 33)
    bench.p_busy = 0.0
    bench.drop_delay = (1, 1)

    def unlock(bank_set, way):
        return Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=1)

    async def make_bad(lines):
        for bank_set, way in lines:
            bench.lock_set(bank_set)
            await bench.cycle()
            bench.inject(bank_set, way, [2, 9])
            await bench.cycle()

    # One walk, three bad lines
    bad = [(5, 4), (9, 4), (13, 4)]
    await make_bad(bad)
    for _ in range(len(bad) + 1):
        for bank_set, way in bad:
            if entry_of(bench, bank_set, way)[2]:
                bench.push(unlock(bank_set, way))
                await bench.drain(extra=12)
    left = [line for line in bad if entry_of(bench, *line)[2]]
    assert not left, f"entries {left} still uncorrectable, drops {bench.drops}"
    assert bench.drops == bad, f"drops {bench.drops}"

    # A drop left by an aborted walk
    abandoned, waiting = (20, 7), (24, 7)
    await make_bad([abandoned, waiting])
    bench.drops = []
    bench.push(unlock(*abandoned))
    await bench.drain(extra=12)
    for _ in range(SETS_PER_BANK):
        bench.push(unlock(*waiting))
        await bench.drain(extra=0)
    assert bench.drops == [abandoned], f"drops {bench.drops}"
    for _ in range(2):
        bench.push(unlock(*waiting))
        await bench.drain(extra=12)
    assert bench.drops == [abandoned, waiting], f"drops {bench.drops}"
    assert entry_of(bench, *waiting) == (INVALID << TAG_W, False, False)

    # The aborted line's next walk asks again and rewrites it
    for _ in range(2):
        bench.push(unlock(*abandoned))
        await bench.drain(extra=12)
    assert bench.drops == [abandoned, waiting, abandoned], f"drops {bench.drops}"
    assert entry_of(bench, *abandoned) == (INVALID << TAG_W, False, False)


@cocotb.test()
async def fill_rewrites_bad_entry(dut):
    """Review row R55: the ways of both MSHRs turn uncorrectable under their refills. A row 0 fill leaves its
    entry bad, a row 1 fill writes it good and DIRTY with the fill's tag, and a dropping row 1 fill writes
    the other good and INVALID. The bad entry is reported at the line's DRAM address, with domain 0."""
    bench = await setup(dut, 29)
    last = SETS_PER_BANK - 1
    tag = (1 << TAG_W) - 1  # the line both MSHRs of the bench hold
    lines = [(INVALID, 0)] * NUM_WAYS
    lines[HELD_WAY] = (EVICTING, tag)
    lines[HELD_WAY + 1] = (EVICTING, 0x0ABCDE)
    bench.preload(last, lines)
    await bench.cycle()
    for way in (HELD_WAY, HELD_WAY + 1):
        bench.inject(last, way, [1, 6])
        await bench.cycle()
    bench.push(Op(requester=MISS, op=B_FILL, bank_set=last, way=HELD_WAY, tag=tag, row=0, owner=1, rtag=2))
    await bench.drain()
    assert entry_of(bench, last, HELD_WAY)[2], "the row 0 fill rewrote the entry"
    bench.push(Op(requester=MISS, op=B_FILL, bank_set=last, way=HELD_WAY, tag=tag, row=1, owner=1, rtag=3))
    await bench.drain()
    bench.push(Op(requester=MISS, op=B_FILL, bank_set=last, way=HELD_WAY + 1, tag=tag, row=1, owner=2,
                  rtag=1 << 2 | 3))
    await bench.drain()
    assert entry_of(bench, last, HELD_WAY) == (DIRTY << TAG_W | tag, False, False)
    assert entry_of(bench, last, HELD_WAY + 1) == (INVALID << TAG_W, False, False)
    line = dram_line(tag, last)
    assert bench.stats.reports == [(ERR_UNCORRECTED, line)] * 3, f"reports {bench.stats.reports}"


REGION_OWNER = 5


def walk_op(bank_set, way, code, tag):
    """A line op of the reconfiguration walk: its line by set and way, the region's address bits above the set."""
    return Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=code, tag=tag, owner=REGION_OWNER)


def walk_tags(rng):
    """Tags of regions in the own window, with low window bits at both ends of the field and between."""
    top = (1 << WINDOW_LOW_W) - 1
    lows = [1, top, 1 << (WINDOW_LOW_W - 1), top ^ 1, rng.randrange(2, top - 1)]
    return [OWN_TAG | low for low in lows]


@cocotb.test()
async def walk_tag_error_at_line(dut):
    """Interface specification, Error log: lock and unlock ops of the walk carry their region's tag and report
    the tag errors they meet at the line's address. An uncorrectable entry is refused once while its slot is
    dropped and rewritten by the retry, and both ops report it. A corrected entry is reported once."""
    bench = await setup(dut, 35)
    bench.p_busy = 0.0
    rng = bench.rng
    tags = walk_tags(rng)
    sets = rng.sample(range(1, SETS_PER_BANK - 1), len(tags))
    sent = []

    # Uncorrectable entries, a lock and an unlock line in each set
    lines = []
    for tag, bank_set in zip(tags, sets):
        bench.lock_set(bank_set)
        await bench.cycle()
        ways = rng.sample(range(1, NUM_WAYS), 2)
        for code, way in enumerate(ways):
            bench.inject(bank_set, way, [1, 6])
            await bench.cycle()
            lines.append((bank_set, way, code, tag))
    for bank_set, way, code, tag in lines:
        attempts = 0
        while entry_of(bench, bank_set, way)[2] and attempts < 4:
            op = walk_op(bank_set, way, code, tag)
            bench.push(op)
            sent.append((ERR_UNCORRECTED, op))
            attempts += 1
            await bench.drain(extra=12)
        assert attempts == 2, f"line ({bank_set}, {way}) took {attempts} walk ops"
        assert not entry_of(bench, bank_set, way)[2], f"line ({bank_set}, {way}) not rewritten"
        assert bench.model.lines[bank_set][way] == ((SCRATCHPAD, 0) if code == 0 else (INVALID, 0))

    # One flipped bit in the named entry
    for index, (tag, bank_set) in enumerate(zip(tags, sets)):
        bench.lock_set(bank_set)
        await bench.cycle()
        way = rng.randrange(1, NUM_WAYS)
        bench.inject(bank_set, way, [rng.randrange(ENTRY_W)])
        await bench.cycle()
        op = walk_op(bank_set, way, index % 2, tag)
        bench.push(op)
        sent.append((ERR_CORRECTED, op))
        await bench.drain()

    want = [(cls, window_line(op.tag, op.bank_set)) for cls, op in sent]
    assert bench.stats.reports == want, f"reports {[(c, hex(a)) for c, a in bench.stats.reports]}"


async def walk_effects(bench, tag):
    """Walk ops carrying `tag` over DIRTY, COUNTER and QUEUE lines from reset: the design's answers, freed
    slots, write-back claims and reports, and the lines' final states."""
    await bench.reset()
    bench.rng = random.Random(37)
    bench.p_busy = 0.0
    bench.p_slot = 1.0
    bench.p_follow = 1.0
    bench.p_pending = 0.0
    reports = len(bench.stats.reports)

    # DIRTY: refused while the write-back line is busy, then written back from its own entry
    dirty_set, dirty_way, dirty_tag = 5, 2, 0x05A5A5
    lines = [(INVALID, 0)] * NUM_WAYS
    lines[dirty_way] = (DIRTY, dirty_tag)
    lines[dirty_way + 1] = (CLEAN, 0x0C3C3C)
    bench.preload(dirty_set, lines)
    await bench.cycle()
    bench.push(walk_op(dirty_set, dirty_way, 0, tag))
    await bench.drain()
    bench.model.wb_free = True
    bench.push(walk_op(dirty_set, dirty_way, 0, tag))
    await bench.drain()
    bench.model.wb_free = False
    if not SPM:
        # The miss unit ends the write-back INVALID
        bench.push(Op(requester=MISS, op=B_FILL, bank_set=dirty_set, way=dirty_way, tag=dirty_tag, row=1, owner=6))
    bench.push(walk_op(dirty_set, dirty_way, 0, tag))
    bench.push(walk_op(dirty_set, dirty_way + 1, 0, tag))
    await bench.drain()

    # COUNTER: refused while its slot is busy or an add is ahead, then its slot freed by lock and by unlock
    counter_set, counter_way = 9, 6
    bench.lock_set(counter_set)
    bench.push(ctrl_write(counter_set, counter_way, COUNTER))
    await bench.drain()
    bench.p_busy = 1.0
    bench.push(walk_op(counter_set, counter_way, 0, tag))
    await bench.drain()
    bench.p_busy = 0.0
    bench.push(Op(requester=NI_IN, op=B_ACK_ADD, bank_set=counter_set, way=counter_way, strb=0xFF, data=1))
    bench.push(walk_op(counter_set, counter_way, 1, tag))
    await bench.drain()
    bench.push(walk_op(counter_set, counter_way, 0, tag))
    bench.push(ctrl_write(counter_set, counter_way + 1, COUNTER))
    await bench.drain()
    bench.push(walk_op(counter_set, counter_way + 1, 1, tag))
    await bench.drain()

    # QUEUE: refused with a read parked or a record pending, then locked and unlocked
    queue_set, queue_way = 11, 3
    bench.lock_set(queue_set)
    bench.push(ctrl_write(queue_set, queue_way, QUEUE, size_code=1))
    bench.push(dequeue(queue_set, queue_way, own_address(0x80)))
    bench.push(walk_op(queue_set, queue_way, 0, tag))
    bench.push(walk_op(queue_set, queue_way, 1, tag))
    await bench.drain()
    bench.push(ctrl_write(queue_set, queue_way, QUEUE, size_code=2))
    bench.push(enqueue(queue_set, queue_way, 0x77))
    await bench.drain()
    bench.p_pending = 1.0
    bench.push(walk_op(queue_set, queue_way, 1, tag))
    await bench.drain()
    bench.p_pending = 0.0
    bench.push(walk_op(queue_set, queue_way, 0, tag))
    bench.push(ctrl_write(queue_set, queue_way + 1, QUEUE))
    bench.push(enqueue(queue_set, queue_way + 1, 0x78))
    bench.push(walk_op(queue_set, queue_way + 1, 1, tag))
    await bench.drain()

    states = [bench.model.lines[bank_set][way][0] for bank_set, way in (
        (dirty_set, dirty_way), (dirty_set, dirty_way + 1), (counter_set, counter_way),
        (counter_set, counter_way + 1), (queue_set, queue_way), (queue_set, queue_way + 1))]
    return {
        "trace": bench.trace,
        "freed": bench.freed,
        "claims": bench.claims,
        "reports": bench.stats.reports[reports:],
        "states": states,
        "written_back": dram_line(dirty_tag, dirty_set),
    }


@cocotb.test()
async def walk_tag_keeps_effects(dut):
    """A region's tag in the walk's ops changes nothing but the address of a tag error: the same lock and
    unlock ops over DIRTY, COUNTER and QUEUE lines answer alike with tag 0 and with the tag. In the cache
    build a lock that takes the free write-back line claims it for the line its entry names."""
    bench = await setup(dut, 36)
    tag = walk_tags(bench.rng)[-1]
    plain = await walk_effects(bench, 0)
    tagged = await walk_effects(bench, tag)
    for key in plain:
        assert tagged[key] == plain[key], f"{key} with tag {tag:#x}: {tagged[key]}, with tag 0: {plain[key]}"

    first = DIRTY if SPM else SCRATCHPAD
    assert tagged["states"] == [first, SCRATCHPAD, SCRATCHPAD, INVALID, SCRATCHPAD, INVALID], tagged["states"]
    assert tagged["claims"] == ([] if SPM else [tagged["written_back"]]), tagged["claims"]
    assert len(tagged["freed"]) == 2 and not tagged["reports"]
    refused = [entry for entry in tagged["trace"] if entry[:2] == (MISS, B_MAINT) and entry[8] == ERROR]
    assert len(refused) == (8 if SPM else 7), f"{len(refused)} walk ops refused"


@cocotb.test()
async def random_traffic(dut):
    """Random ops on a few sets from random content, with a reset in mid-traffic."""
    bench = await setup(dut, int(os.environ.get("TAG_PIPE_SEED", "17")))
    bench.p_pending = 0.2
    rng = bench.rng
    tags = [rng.randrange(1 << TAG_W) for _ in range(6)]
    for phase in range(3):
        bench.p_idle = [0.0, 0.3, 0.1][phase]
        sets = rng.sample(range(SETS_PER_BANK), 3)
        for bank_set in range(SETS_PER_BANK):
            bench.preload(bank_set, bench.random_lines(tags))
        for _ in range(1500):
            while len(bench.core) + len(bench.other) < 4:
                bench.push(bench.random_op(sets, tags))
            await bench.cycle()
        if phase < 2:
            # Reset in mid-traffic, then a grant in the first cycle after ready
            await bench.reset()
            first_cycle_grant(bench)
            bench.push(bench.random_op(sets, tags))
        else:
            await bench.drain()
    stats = bench.stats
    dut._log.info(
        f"passed {stats.passed} nacks {stats.nacks} killed {stats.killed} dops {stats.dops} "
        f"resps {stats.resps} bypass T2 {stats.bypass_t2} T1 {stats.bypass_t1}"
    )
    assert stats.nacks >= 5 and stats.killed >= 5
    assert stats.follows >= 20, f"only {stats.follows} queue follow-on records"
    for dop in (D_READ, D_MERGE, D_WRITE, D_ADD, D_COMMAND, D_ZERO, D_META):
        assert stats.dops.get(dop, 0) > 0, f"data op {dop} never seen"


async def queue_setup(dut, seed, bank_set, way, code):
    bench = await setup(dut, seed)
    bench.lock_set(bank_set)
    bench.p_idle = 0.0
    bench.p_follow = 1.0
    bench.push(ctrl_write(bank_set, way, QUEUE, size_code=code))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (QUEUE, code << 20)
    return bench


def line_of(bank_set, way):
    return window_line(0, bank_set)


@cocotb.test()
async def queue_fifo_wrap(dut):
    """Reads park before any write, the body fills with parked reads and wraps, both sides stay in
    FIFO order, and both full cases refuse or fail as the Queue table says."""
    bank_set, way, code = 12, 6, 0
    entries = 8 << code
    bench = await queue_setup(dut, 21, bank_set, way, code)
    line = line_of(bank_set, way)
    # Two enqueues first, so the parked reads later wrap the body
    for item in (0x11, 0x12):
        bench.push(enqueue(bank_set, way, item))
    for _ in range(2):
        bench.push(dequeue(bank_set, way, own_address(0x100)))
    await bench.drain()
    # Core and NI-in reads park until the body is full of them
    responses = [own_address(0x1000 + 8 * n) for n in range(entries)]
    for n, response in enumerate(responses):
        if n % 2:
            bench.push(dequeue(bank_set, way, response, requester=NI_IN, side=0x40 + n))
        else:
            bench.push(dequeue(bank_set, way, response))
    bench.push(dequeue(bank_set, way, own_address(0x2000)))
    await bench.drain()
    head, count, _ = queue_fields(bench.model.lines[bank_set][way][1])
    assert (head, count) == (2, -entries)
    parked = bench.follows[4 : 4 + entries]
    assert [f.addr for f in parked] == [line + 64 + 8 * ((2 + n) % entries) for n in range(entries)]
    assert not any(f.deliver for f in parked)
    failed = bench.follows[4 + entries]
    assert failed.deliver and failed.failure and failed.addr == line + 16
    # A network enqueue to a full queue of items is refused without an error; here reads are parked,
    # so every enqueue meets the oldest parked read.
    items = [0x500 + n for n in range(entries)]
    for n, item in enumerate(items):
        bench.push(enqueue(bank_set, way, item, requester=NI_IN if n % 3 == 0 else CORE))
    await bench.drain()
    matched = bench.follows[5 + entries :]
    assert [f.value for f in matched] == items
    assert all(f.deliver and f.from_entry for f in matched)
    assert [f.addr for f in matched] == [f.addr for f in parked], "reads matched out of FIFO order"
    # Fill with items, then one more of each kind
    start = len(bench.follows)
    for n in range(entries):
        bench.push(enqueue(bank_set, way, 0x900 + n))
    bench.push(enqueue(bank_set, way, 0xBAD))
    bench.push(enqueue(bank_set, way, 0xBAD, requester=NI_IN))
    await bench.drain()
    assert len(bench.follows) == start + entries
    assert bench.stats.resps.get(MISSED, 0) == 1
    _, count, _ = queue_fields(bench.model.lines[bank_set][way][1])
    assert count == entries


@cocotb.test()
async def queue_nack_keeps_order(dut):
    """Design review R2: two core enqueues to one queue, the first nacked for want of a follow-on
    entry. The second, already in T1, dies with it, and both retry in order."""
    bank_set, way = 30, 3
    bench = await queue_setup(dut, 22, bank_set, way, 1)
    bench.p_follow = 0.0
    bench.push(enqueue(bank_set, way, 0xA1))
    bench.push(enqueue(bank_set, way, 0xA2))
    bench.push(dequeue(bank_set, way, own_address(0x40)))
    for _ in range(10):
        await bench.cycle()
    assert bench.stats.nacks >= 2 and bench.stats.killed >= 1
    assert not bench.follows
    bench.p_follow = 0.5
    await bench.drain()
    assert [f.value for f in bench.follows[:2]] == [0xA1, 0xA2]
    assert bench.follows[2].deliver and bench.follows[2].addr == line_of(bank_set, way) + 64


@cocotb.test()
async def queue_leave_parked(dut):
    """Leaving QUEUE while reads are parked: the control alias store answers an error and changes
    nothing, the walk's ops are refused; once no read is parked both proceed."""
    bank_set, way = 7, 11
    bench = await queue_setup(dut, 23, bank_set, way, 2)
    bench.push(dequeue(bank_set, way, own_address(0x80)))
    bench.push(ctrl_write(bank_set, way, SCRATCHPAD))
    bench.push(ctrl_write(bank_set, way, COUNTER))
    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=0))
    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=1))
    await bench.drain()
    assert bench.model.lines[bank_set][way][0] == QUEUE
    assert bench.stats.resps.get(ERROR, 0) == 4
    # Setting the queue up again forgets the parked read
    bench.push(ctrl_write(bank_set, way, QUEUE, size_code=2))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (QUEUE, 2 << 20)
    bench.push(enqueue(bank_set, way, 0x77))
    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=0))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (SCRATCHPAD, 0)


@cocotb.test()
async def queue_leave_records_pending(dut):
    """Review row R36: while the event unit reports a follow-on record of the line, a control alias store
    that leaves QUEUE or sets it up again is nacked and replayed, and the walk's ops are refused; once no
    record waits, both proceed. Each asks for the line by its own way and set."""
    bank_set, way = 9, 13
    bench = await queue_setup(dut, 27, bank_set, way, 1)
    bench.push(enqueue(bank_set, way, 0x55))
    await bench.drain()
    bench.p_pending = 1.0
    nacks = bench.stats.nacks
    bench.push(ctrl_write(bank_set, way, SCRATCHPAD))
    for _ in range(12):
        await bench.cycle()
    assert bench.stats.nacks >= nacks + 2, "the store left QUEUE with a record pending"
    assert bench.model.lines[bank_set][way][0] == QUEUE
    bench.p_pending = 0.0
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (SCRATCHPAD, 0)

    bench.push(ctrl_write(bank_set, way, QUEUE, size_code=1))
    await bench.drain()
    bench.p_pending = 1.0
    errors = bench.stats.resps.get(ERROR, 0)
    bench.push(ctrl_write(bank_set, way, QUEUE, size_code=2))
    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=0))
    bench.push(Op(requester=MISS, op=B_MAINT, bank_set=bank_set, way=way, data=1))
    for _ in range(12):
        await bench.cycle()
    assert bench.model.lines[bank_set][way] == (QUEUE, 1 << 20)
    bench.p_pending = 0.0
    await bench.drain()
    assert bench.stats.resps.get(ERROR, 0) == errors + 2, "a walk op passed with a record pending"
    assert bench.model.lines[bank_set][way] == (QUEUE, 2 << 20)


@cocotb.test()
async def queue_replies_and_plain_words(dut):
    """Replies never meet a queue rule (design review R7): an RDATA row on the enqueue word answers an
    error. Plain words merge, reads return rows, and a reserved NI-in write that is no queue op gives
    its entry back."""
    bank_set, way = 40, 5
    bench = await queue_setup(dut, 24, bank_set, way, 0)
    bench.lock_set(bank_set + 1)
    reply_tag = 1 << REPLY_TAG_BIT
    bench.push(Op(requester=NI_IN, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFF, data=5, rtag=reply_tag))
    bench.push(Op(requester=NI_IN, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFF0000, data=1 << 128, rtag=0x10))
    bench.push(Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, row=1, strb=FULL_ROW))
    bench.push(Op(requester=NI_OUT, op=B_READ, bank_set=bank_set, way=way))
    bench.push(enqueue(bank_set + 1, way, 9, requester=NI_IN))
    bench.push(Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFFFF, data=3))
    bench.push(dequeue(bank_set, way, 0x1234, requester=CORE))
    bench.push(dequeue(bank_set, way, own_address(8), requester=NI_IN, side=1 << 8))
    await bench.drain()
    assert not bench.follows
    assert bench.model.lines[bank_set][way] == (QUEUE, 0)
    assert bench.stats.resps.get(ERROR, 0) == 4


@cocotb.test()
async def queue_dequeues_stamped_here(dut):
    """A local core dequeue may answer to another tile, and a core remote dequeue is carried out: each
    parks with the stamp its side word carries, which the core port or NI-in took as the dequeue issued,
    wherever it answers. A core remote dequeue with an ack address still breaks the line rule."""
    bank_set, way = 52, 3
    bench = await queue_setup(dut, 26, bank_set, way, 0)
    peer = 1 << 39 | 0x21 << 32 | 0x2000
    third = 1 << 39 | 0x44 << 32 | 0x3008
    core_side = 1 << 9 | 0x21 << 10
    bench.push(dequeue(bank_set, way, peer, requester=CORE, side=core_side | 0x6A))
    bench.push(dequeue(bank_set, way, peer + 8, requester=NI_IN, side=core_side | 0x6B))
    bench.push(dequeue(bank_set, way, third, requester=NI_IN, side=core_side | 0x6C))
    bench.push(dequeue(bank_set, way, own_address(0x100), requester=NI_IN, side=core_side | 0x6D))
    bench.push(dequeue(bank_set, way, peer + 16, requester=NI_IN, side=core_side | 1 << 8 | 0x6E))
    await bench.drain()
    stamps = [((follow.value >> 40) & 0xFF, follow.value & MASK40) for follow in bench.follows]
    assert stamps == [(0x6A, peer), (0x6B, peer + 8), (0x6C, third), (0x6D, own_address(0x100))]
    assert queue_fields(bench.model.lines[bank_set][way][1])[1] == -4
    assert bench.stats.resps.get(ERROR, 0) == 1


@cocotb.test()
async def queue_failure_keeps_stamp(dut):
    """Protocol model counterexample, reply to a third tile: reads from other tiles fill the ring with
    parked reads, then a network dequeue whose response address lies on a third tile gets the failure value
    with its own domain and the stamp NI-in gave it, because the response is not on the packet's source tile."""
    bank_set, way = 50, 2
    bench = await queue_setup(dut, 25, bank_set, way, 0)
    for n in range(8):
        bench.push(dequeue(bank_set, way, 1 << 39 | (n + 1) << 32 | 0x40, requester=NI_IN, side=n))
    third = 1 << 39 | 0x33 << 32 | 0x1238
    stamp = 0x5A
    op = dequeue(bank_set, way, third, requester=NI_IN, side=stamp)
    op.owner = 9
    bench.push(op)
    await bench.drain()
    failed = bench.follows[-1]
    assert failed.deliver and failed.failure
    assert failed.value == 9 << 48 | stamp << 40 | (third & ~7)
    assert queue_fields(bench.model.lines[bank_set][way][1])[1] == -8
async def scrub_pass(bench, limit=20000):
    """Cycles until the scrubber has checked every row of the bank once more."""
    start = bench.stats.scrubs
    rows = SETS_PER_BANK * NUM_WAYS * 2
    for _ in range(limit):
        await bench.cycle()
        if bench.stats.scrubs - start >= rows:
            return
    raise AssertionError(f"scrub pass not done in {limit} cycles")


def entry_of(bench, bank_set, way):
    word = bench.read_set(bank_set)
    return decode((word >> (way * ENTRY_W)) & ((1 << ENTRY_W) - 1))


@cocotb.test()
async def scrub_walk(dut):
    """An idle bank's scrubber visits every row: single tag errors rewritten and reported once, a
    poisoned entry reported once a pass and left poisoned."""
    bench = await setup(dut, 23)
    tags = [bench.rng.randrange(1 << TAG_W) for _ in range(4)]
    for bank_set in range(SETS_PER_BANK):
        bench.preload(bank_set, bench.random_lines(tags))
    await bench.cycle()
    singles = [(3, 5, 2), (10, 0, TAG_W + 1), (63, 15, PAYLOAD_W + 3)]
    for bank_set, way, bit in singles:
        bench.inject(bank_set, way, [bit])
    bench.inject(20, 7, [1, 6])
    dut.scrub_enable_i.value = 1
    dut.scrub_interval_i.value = 0
    bench.scrub_on = True
    await scrub_pass(bench)
    await scrub_pass(bench)
    await bench.drain()
    reports = bench.stats.scrub_reports
    for bank_set, way, _ in singles:
        at = way << TAG_LSB | (bank_set << BANK_W | BANK) << 6
        assert reports.count((ERR_CORRECTED, at)) == 1, f"entry ({bank_set}, {way}) not reported once"
        _, corrected, uncorrectable = entry_of(bench, bank_set, way)
        assert not corrected and not uncorrectable, f"entry ({bank_set}, {way}) not rewritten"
    poisoned = 7 << TAG_LSB | (20 << BANK_W | BANK) << 6
    assert reports.count((ERR_UNCORRECTED, poisoned)) == 2, "poisoned entry not reported once a pass"
    assert entry_of(bench, 20, 7)[2], "poisoned entry turned into a valid codeword"
    assert len(reports) == len(singles) + 2


@cocotb.test()
async def scrub_interval(dut):
    """Checks are at least the interval apart, and none is asked for while the scrubber is off."""
    bench = await setup(dut, 24)
    dut.scrub_interval_i.value = 9
    bench.scrub_on = True
    for _ in range(40):
        await bench.cycle()
    assert bench.stats.scrubs == 0, "scrub check while disabled"
    dut.scrub_enable_i.value = 1
    grants = []
    for _ in range(200):
        await bench.cycle()
        if int(dut.scrub_checked_o.value):
            grants.append(bench.cycle_count)
    gaps = {b - a for a, b in zip(grants, grants[1:])}
    assert grants and min(gaps) == 10, f"check gaps {sorted(gaps)[:5]}"

    # Reset with checks in flight: the walk starts again at row 0 of set 0. The bench sees an input it
    # drives only from the next cycle on, so the first check comes in the second cycle here.
    dut.scrub_interval_i.value = 0
    for _ in range(7):
        await bench.cycle()
    await bench.reset()
    assert (int(dut.scrub_half_addr_o.value), int(dut.scrub_row_o.value)) == (0, 0), "walk not reset"
    dut.scrub_enable_i.value = 1
    ready_cycle = bench.cycle_count
    for _ in range(4):
        await bench.cycle()
    cycle, first = next((cycle, op) for cycle, op in bench.scrub_grants if cycle >= ready_cycle)
    assert cycle <= ready_cycle + 1, f"first check {cycle - ready_cycle} cycles after reset"
    assert (first.bank_set, first.way, first.row) == (0, 0, 0), f"first check after reset at {first}"


@cocotb.test()
async def scrub_random_traffic(dut):
    """Scrub checks in the idle slots of random traffic with tag errors injected on the busy sets,
    locked counters among them: every op and check matches the grant-order model."""
    bench = await setup(dut, 25)
    rng = bench.rng
    tags = [rng.randrange(1 << TAG_W) for _ in range(6)]
    sets = rng.sample(range(SETS_PER_BANK), 3)
    for bank_set in range(SETS_PER_BANK):
        bench.preload(bank_set, bench.random_lines(tags))
    await bench.cycle()
    dut.scrub_enable_i.value = 1
    dut.scrub_interval_i.value = 0
    bench.scrub_on = True
    bench.p_idle = 0.4
    for round_index in range(12):
        # Inject only while nothing is in flight, so the model sees the RAM as the pipe does
        await bench.drain(extra=4)
        bank_set = rng.choice(sets)
        bench.inject(bank_set, rng.randrange(NUM_WAYS), [rng.randrange(ENTRY_W)])
        for _ in range(400):
            while len(bench.core) + len(bench.other) < 3:
                bench.push(bench.random_op(sets, tags))
            await bench.cycle()
    await bench.drain()
    stats = bench.stats
    dut._log.info(f"scrubs {stats.scrubs} scrub reports {len(stats.scrub_reports)} passed {stats.passed}")
    assert stats.scrubs > 1000
    assert stats.passed > 2000


@cocotb.test()
async def refusals_logged(dut):
    """A core op refused at its line reports one local access error at its own address, the alias address
    for a control alias store. A full queue and a nacked op that retries report nothing."""
    bank_set, way = 20, 9
    bench = await queue_setup(dut, 26, bank_set, way, 0)
    line = line_of(bank_set, way)
    alias = line | 1 << 31
    own = OWN_TAG
    both_words = Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0xFFFF)
    part_word = Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0xF0)
    dram_reply = dequeue(bank_set, way, 0x2000)
    no_state = ctrl_write(bank_set, way, INVALID, word=2)
    no_state.tag = own | ALIAS_TAG
    for op in (both_words, part_word, dram_reply):
        op.tag = own
        op.owner = 6
        bench.push(op)
    bench.push(no_state)
    await bench.drain()
    assert bench.stats.reports == [
        (ERR_LOCAL, line),
        (ERR_LOCAL, line + 4),
        (ERR_LOCAL, line + 8),
        (ERR_LOCAL, alias + 16),
    ]

    # A privileged access of another domain is logged with its own domain and at its beat address, which
    # may lie below its first strobe (the monitor checks the source of every report)
    unaligned = Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0xF000, domain=11, offset=9)
    unaligned.tag = own
    unaligned.owner = 6
    bench.push(unaligned)
    bench.push(Op(requester=CORE, op=B_WRITE, bank_set=bank_set, way=way, strb=0x0C, domain=12, offset=1,
                  tag=own, owner=6))
    await bench.drain()
    assert bench.stats.reports[4:] == [(ERR_LOCAL, line + 9), (ERR_LOCAL, line + 1)]
    del bench.stats.reports[4:]

    # Leaving QUEUE with a read parked
    bench.push(dequeue(bank_set, way, own_address(0x40)))
    leave = ctrl_write(bank_set, way, SCRATCHPAD)
    leave.tag = own | ALIAS_TAG
    bench.push(leave)
    await bench.drain()
    assert bench.stats.reports[4:] == [(ERR_LOCAL, alias)]
    assert bench.model.lines[bank_set][way] == (QUEUE, queue_meta(0, -1, 0))

    # Full queue of items, then a dequeue nacked for want of a follow-on entry
    errors = bench.stats.resps.get(ERROR, 0)
    bench.push(ctrl_write(bank_set, way, QUEUE))
    for item in range(9):
        bench.push(enqueue(bank_set, way, 0x300 + item))
    await bench.drain()
    assert queue_fields(bench.model.lines[bank_set][way][1])[1] == 8
    assert bench.stats.resps.get(ERROR, 0) == errors + 1
    assert len(bench.stats.reports) == 5
    errors += 1
    nacks = bench.stats.nacks
    bench.p_follow = 0.0
    bench.push(dequeue(bank_set, way, own_address(0x80)))
    for _ in range(10):
        await bench.cycle()
    assert bench.stats.nacks > nacks
    bench.p_follow = 1.0
    await bench.drain()
    assert bench.stats.resps.get(ERROR, 0) == errors
    assert len(bench.stats.reports) == 5


@cocotb.test()
async def queue_size_code_refused(dut):
    """A control alias store of QUEUE with size code 7 answers SLVERR, leaves the line as it was and is
    logged as a local access at its alias address; size code 6 is taken."""
    bank_set, way = 22, 7
    bench = await setup(dut, 27)
    bench.lock_set(bank_set)
    alias = line_of(bank_set, way) | 1 << 31
    for state, word, row in ((SCRATCHPAD, 3, 1), (QUEUE, 0, 0)):
        if state == QUEUE:
            bench.push(ctrl_write(bank_set, way, QUEUE, size_code=2))
            await bench.drain()
            del bench.stats.reports[:]
        before = bench.model.lines[bank_set][way]
        errors = bench.stats.resps.get(ERROR, 0)
        store = ctrl_write(bank_set, way, QUEUE, word=word, size_code=7, row=row)
        store.tag = OWN_TAG | ALIAS_TAG
        store.owner = 3
        bench.push(store)
        bench.push(ctrl_read(bank_set, way))
        await bench.drain()
        assert bench.stats.resps.get(ERROR, 0) == errors + 1, "size code 7 not refused"
        assert bench.model.lines[bank_set][way] == before
        assert bench.stats.reports == [(ERR_LOCAL, alias + 32 * row + 8 * word)], bench.stats.reports
        del bench.stats.reports[:]
    bench.push(ctrl_write(bank_set, way, QUEUE, word=2, size_code=6))
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (QUEUE, 6 << 20)
    assert not bench.stats.reports


@cocotb.test()
async def slots_exhausted_at_beat(dut):
    """With every counter slot held, an alias store of COUNTER to word 7 of a line answers SLVERR and logs
    SLOTS_EXHAUSTED at the beat's alias address, not at word 0 of the line."""
    bank_set, way = 24, 5
    bench = await setup(dut, 28)
    bench.lock_set(bank_set)
    bench.pool.clear()
    alias = line_of(bank_set, way) | 1 << 31
    store = ctrl_write(bank_set, way, COUNTER, word=3, row=1)
    store.tag = OWN_TAG | ALIAS_TAG
    store.owner = 4
    bench.push(store)
    await bench.drain()
    assert bench.model.lines[bank_set][way] == (SCRATCHPAD, 0)
    assert bench.stats.resps.get(ERROR, 0) == 1
    assert bench.stats.reports == [(ERR_SLOTS, alias + 0x38)], bench.stats.reports
