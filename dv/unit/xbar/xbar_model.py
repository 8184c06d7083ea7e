"""Requester and bank pipeline models for the crossbar testbench."""

import os
import random
from collections import deque

# Sets of the build; bank set and tag fields share 30 bits of bank_req_t
SETS = int(os.environ.get("SCN_SETS", "512"))
BANK_SET_W = SETS.bit_length() - 1 - 3

# bank_req_t, least significant field first
RTAG_LSB, DATA_LSB, STRB_LSB, OWNER_LSB = 0, 8, 264, 296
ROW_LSB, BANK_SET_LSB, WAY_LSB, CACHED_LSB, OP_LSB = 300, 301, 331, 335, 336
TAG_LSB = BANK_SET_LSB + BANK_SET_W
REQ_W = 356  # uncached flag at 339, then the beat offset, the access domain and the source tile on top
# bank_rsp_t
RSP_DATA_LSB, RSP_RESP_LSB, RSP_RTAG_LSB, RSP_REQUESTER_LSB = 0, 256, 258, 266
RSP_W = 272  # uncorrectable word flags on top

NUM_BANKS = 8
QUEUE_DEPTH = 2
FIFO_DEPTH = 6
ROW_MASK = (1 << 256) - 1
WORD_MASK = (1 << 64) - 1
FULL_STRB = (1 << 32) - 1

CORE, NI_IN, NI_OUT, MISS = 0, 1, 2, 3
READ, WRITE, ACK_ADD, CTRL_READ, CTRL_WRITE, FILL, EVICT_READ, MAINT = range(8)
OKAY, ERROR = 0, 1

READS_D1 = {READ, WRITE, ACK_ADD, EVICT_READ}
WRITES_D3 = {WRITE, ACK_ADD, CTRL_WRITE, FILL}
BOTH_ROWS = {CTRL_WRITE}


# Counted cycles within which a scrubber that asks for a slot gets one
SCRUB_BOUND = 67


def starvation_bound(num_req, scrub_patience=64):
    """Counted cycles a queue head may wait, as the architecture derives it: the bound without scrub
    checks, plus seven cycles for each urgent scrub check that can fall into the wait."""
    queue_bound = 4 * num_req * QUEUE_DEPTH + 3
    return (scrub_patience * (queue_bound + 7) + 21) // (scrub_patience - 7)


class Op:
    """One bank op from issue to response."""

    def __init__(self, requester, bank, op, row, bank_set, way, strb, data, rtag, seq):
        self.requester = requester
        self.bank = bank
        self.op = op
        self.row = row
        self.bank_set = bank_set
        self.way = way
        self.strb = strb
        self.data = data
        self.rtag = rtag
        self.seq = seq
        self.owner = seq & 0xF
        self.tag = (seq * 2654435761) & ((1 << (WAY_LSB - TAG_LSB)) - 1)
        self.cached = seq & 1
        self.packed = (
            (rtag << RTAG_LSB)
            | (data << DATA_LSB)
            | (strb << STRB_LSB)
            | (self.owner << OWNER_LSB)
            | (row << ROW_LSB)
            | (bank_set << BANK_SET_LSB)
            | (self.tag << TAG_LSB)
            | (way << WAY_LSB)
            | (self.cached << CACHED_LSB)
            | (op << OP_LSB)
        )
        self.accept_cycle = None
        self.grants = []
        self.executed = False
        self.answer = None
        self.answered = False
        self.result = None
        self.wait = 0

    def rows(self):
        return (0, 1) if self.op in BOTH_ROWS else (self.row,)

    def reads(self):
        return self.op in READS_D1

    def writes(self):
        return self.op in WRITES_D3

    def keys(self):
        return [(self.bank_set, self.way, row) for row in self.rows()]

    def __repr__(self):
        return f"op(req={self.requester} bank={self.bank} op={self.op} row={self.row} set={self.bank_set} way={self.way} rtag={self.rtag} seq={self.seq})"


class ScrubOp:
    """A patrol check: reads one half in T2 and may write it in D3, answers nothing."""

    requester = None
    executed = False
    result = None

    def __init__(self, bank, row):
        self.bank = bank
        self.row = row
        self.grants = []

    def rows(self):
        return (self.row,)

    def reads(self):
        return True

    def writes(self):
        return True

    def __repr__(self):
        return f"scrub(bank={self.bank} row={self.row})"


class ScrubberModel:
    """A bank's patrol scrubber as the specification describes it: after each check it waits INTERVAL
    cycles, then asks for a slot, which it must get within SCRUB_BOUND counted cycles; after its last row
    it waits until every bank has finished the pass."""

    def __init__(self, bank, interval, checks_per_pass):
        self.bank = bank
        self.interval = interval
        self.checks_per_pass = checks_per_pass
        self.reset()

    def reset(self):
        self.checks = 0
        self.wait = 0
        self.parked = False
        self.waited = 0
        self.longest = 0

    def step(self, enabled, granted, counted, resume, cycle, errors):
        """One cycle: enabled says the bank is ready, counted that it is ready with a free credit."""
        asking = enabled and not self.parked and self.wait == 0
        if granted:
            if not asking:
                errors.append(f"cycle {cycle}: bank {self.bank} scrub grant without a request")
            self.checks += 1
            self.wait = self.interval
            self.parked = self.checks % self.checks_per_pass == 0
            self.waited = 0
            return
        if self.wait:
            self.wait -= 1
        if resume:
            self.parked = False
        if asking and counted:
            self.waited += 1
            self.longest = max(self.longest, self.waited)
            if self.waited == SCRUB_BOUND + 1:
                errors.append(f"cycle {cycle}: bank {self.bank} scrub request waited past {SCRUB_BOUND} counted cycles")


def merge(old, data, strb):
    """Byte-strobed merge of a 32-byte row."""
    mask = 0
    for byte in range(32):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (data & mask)


def apply_op(op, old_rows):
    """New contents of the rows an op writes, from the rows it read."""
    if op.op == WRITE:
        return {op.keys()[0]: merge(old_rows[op.keys()[0]], op.data, op.strb)}
    if op.op == ACK_ADD:
        old = old_rows[op.keys()[0]]
        word = ((old & WORD_MASK) + (op.data & WORD_MASK)) & WORD_MASK
        return {op.keys()[0]: (old & ~WORD_MASK) | word}
    if op.op == FILL:
        return {op.keys()[0]: op.data}
    if op.op == CTRL_WRITE:
        return {key: 0 for key in op.keys()}
    return {}


def initial_row(bank, key):
    return random.Random(hash((bank, key))).getrandbits(256)


class BankModel:
    """Ideal bank pipeline: X, T1, T2 (nack), D1 (read and answer), D2, D3 (write)."""

    def __init__(self, index, rng, nack_rate, log):
        self.index = index
        self.rng = rng
        self.nack_rate = nack_rate
        self.log = log
        self.reset(0)

    def reset(self, init_cycles):
        self.stages = deque([None] * 5, maxlen=5)  # T1, T2, D1, D2, D3: op granted 1..5 cycles ago
        self.fifo = deque()
        self.ram = {}
        self.reference = {}
        self.ready_in = init_cycles
        self.nack = 0
        self.kill_x = False
        self.executed_core = []
        self.executed = []
        self.outstanding = 0
        self.returned = deque([0, 0], maxlen=2)
        self.scrubs = 0

    def row(self, store, key):
        if key not in store:
            store[key] = initial_row(self.index, key)
        return store[key]

    @property
    def ready(self):
        return self.ready_in == 0

    def free_credits_lagged(self):
        """Credits the crossbar may count as free, leaving out those returned in the last two cycles."""
        return FIFO_DEPTH - self.outstanding - sum(self.returned)

    def start_cycle(self, errors):
        """Nack decision in T2, D1 read and answer, D3 write; returns the FIFO head."""
        returned = 0
        self.nack = 0
        self.kill_x = False
        t1, t2, d1, d2, d3 = self.stages

        # T2
        if t2 is not None and t2.requester is not None:
            if t2.requester == CORE and self.rng.random() < self.nack_rate:
                self.nack = 1
                self.kill_x = True
                self.stages[1] = None
                returned += 1
                if t1 is not None and t1.requester == CORE:
                    self.stages[0] = None
                    returned += 1
            else:
                self.execute(t2, errors)

        # The RAM takes the read address in T2, so the port check is T2 against the D3 write
        t2_live = self.stages[1]
        if t2_live is not None and t2_live.reads() and d3 is not None and d3.writes():
            if set(t2_live.rows()) & set(d3.rows()):
                errors.append(f"bank {self.index}: T2 read and D3 write of one half in a cycle: {t2_live} and {d3}")

        # D1 read with forwarding from D2 and D3
        if d1 is not None and d1.requester is not None:
            old = {}
            for key in d1.keys():
                if d2 is not None and d2.result and key in d2.result:
                    old[key] = d2.result[key]
                elif d3 is not None and d3.result and key in d3.result:
                    old[key] = d3.result[key]
                else:
                    old[key] = self.row(self.ram, key)
            d1.result = apply_op(d1, old)
            data = old[d1.keys()[0]] if d1.op in (READ, EVICT_READ) else 0
            if d1.op in (READ, EVICT_READ) and data != d1.answer[1]:
                errors.append(f"bank {self.index}: read of {d1} sees other data than grant order gives")
            self.fifo.append(d1)
            if len(self.fifo) > FIFO_DEPTH:
                errors.append(f"bank {self.index}: output FIFO overflow")

        # D3
        if d3 is not None and d3.result:
            self.ram.update(d3.result)

        self.returned.append(returned)
        self.outstanding -= returned
        return self.fifo[0] if self.fifo else None

    def execute(self, op, errors):
        """The op passes T2: it executes in grant order."""
        if op.executed:
            errors.append(f"bank {self.index}: {op} executed twice")
        op.executed = True
        old = {key: self.row(self.reference, key) for key in op.keys()}
        self.reference.update(apply_op(op, old))
        data = old[op.keys()[0]] if op.op in (READ, EVICT_READ) else 0
        op.answer = (OKAY, data)
        self.executed.append(op)
        if op.requester == CORE:
            self.executed_core.append(op)

    def end_cycle(self, granted, popped, cycle, errors):
        """Take this cycle's grant into X and the FIFO pop, then advance the pipe."""
        if granted is not None and granted.requester is None:
            granted.grants.append(cycle)
            self.scrubs += 1
            if not self.ready:
                errors.append(f"bank {self.index}: scrub grant while not ready")
        elif granted is not None:
            granted.grants.append(cycle)
            self.outstanding += 1
            if not self.ready:
                errors.append(f"bank {self.index}: grant while not ready")
            if self.kill_x and granted.requester == CORE:
                self.outstanding -= 1
                self.returned[-1] += 1
                granted = None
        if popped:
            if not self.fifo:
                errors.append(f"bank {self.index}: pop of an empty FIFO")
            else:
                self.fifo.popleft()
                self.outstanding -= 1
                self.returned[-1] += 1
        self.stages.appendleft(granted)
        if self.ready_in:
            self.ready_in -= 1


class Requester:
    """One requester: offers ops, holds valid until accepted, checks its returns."""

    def __init__(self, index, rng, make_op, ready_rate):
        self.index = index
        self.rng = rng
        self.make_op = make_op
        self.ready_rate = ready_rate
        self.seq = 0
        self.reset()

    def reset(self):
        self.offer = None
        self.inflight = {}
        self.free_tags = deque(range(256))
        self.bank_order = [deque() for _ in range(NUM_BANKS)]
        self.last_grant = [None] * NUM_BANKS
        self.rsp_ready = 1
        self.completed = 0

    def next_offer(self, cycle, enabled):
        """Op to drive this cycle, or None."""
        if self.offer is None and enabled and self.free_tags:
            spec = self.make_op(self, cycle)
            if spec is not None:
                bank, op, row, bank_set, way, strb, data = spec
                rtag = self.free_tags.popleft()
                self.offer = Op(self.index, bank, op, row, bank_set, way, strb, data, rtag, self.seq)
                self.seq += 1
        self.rsp_ready = 1 if self.rng.random() < self.ready_rate else 0
        return self.offer

    def accepted(self, cycle):
        op = self.offer
        self.offer = None
        op.accept_cycle = cycle
        self.inflight[op.rtag] = op
        self.bank_order[op.bank].append(op)
        return op

    def returned(self, bank_rsp, errors):
        requester = (bank_rsp >> RSP_REQUESTER_LSB) & 3
        rtag = (bank_rsp >> RSP_RTAG_LSB) & 0xFF
        resp = (bank_rsp >> RSP_RESP_LSB) & 3
        data = bank_rsp & ROW_MASK
        if requester != self.index:
            errors.append(f"requester {self.index}: return for requester {requester}")
            return
        op = self.inflight.pop(rtag, None)
        if op is None:
            errors.append(f"requester {self.index}: return with unknown rtag {rtag}")
            return
        if op.answer != (resp, data):
            errors.append(f"requester {self.index}: {op} returned other data than its bank answered")
        order = self.bank_order[op.bank]
        if not order or order[0] is not op:
            errors.append(f"requester {self.index}: {op} returned out of queue order for bank {op.bank}")
            if op in order:
                order.remove(op)
        else:
            order.popleft()
        op.answered = True
        self.free_tags.append(rtag)
        self.completed += 1
