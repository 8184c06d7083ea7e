"""Transaction model of the network input, written from the interface specification."""

from dataclasses import dataclass

from packets import ACK, BLOCK, RDATA, READ, ROW, WRITE, Flit, Header, data_flit_count

# Bank ops, responses, line states and error classes as the package numbers them
BOP_READ, BOP_WRITE, BOP_ACK_ADD = 0, 1, 2
OKAY, ERROR, ECC, REFUSED = 0, 1, 2, 3  # REFUSED: a full queue turned an enqueue away
INVALID, SCRATCHPAD, COMMAND, COUNTER, QUEUE = 0, 4, 5, 6, 7
KIND_SCRATCHPAD = 1
REMOTE_ACCESS, REPLY_DROPPED, STALE_REPLY, POISON, MALFORMED = 3, 4, 5, 6, 7
REQUESTER_NI_IN = 1
MASK64 = (1 << 64) - 1


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


@dataclass
class Region:
    kind: int = KIND_SCRATCHPAD
    size_log2: int = 10
    base: int = 0  # byte address
    way: int = 1
    owner: int = 0
    local_perm: int = 3  # {read, write}
    remote_perm: int = 3
    valid: int = 1

    def pack(self):
        word = self.remote_perm & 3
        word |= (self.local_perm & 3) << 2
        word |= (self.owner & 15) << 4
        word |= (self.way & 15) << 8
        word |= ((self.base >> 10) & ((1 << 30) - 1)) << 12
        word |= (self.size_log2 & 63) << 42
        word |= (self.kind & 3) << 48
        word |= (self.valid & 1) << 50
        return word

    def matches(self, addr):
        size = max(self.size_log2, 10)
        return self.valid and (addr >> size) == (self.base >> size)


def lookup(regions, addr):
    for region in regions:
        if region.matches(addr):
            return region
    return None


def row_key(addr, way):
    """(bank, bank set, way, row) holding the byte at addr in a locked way."""
    return (bits(addr, 8, 6), bits(addr, 14, 9), way, bits(addr, 5, 5))


def strobe_mask(strb):
    mask = 0
    for lane in range(ROW):
        if (strb >> lane) & 1:
            mask |= 0xFF << (8 * lane)
    return mask


@dataclass(frozen=True)
class BankOp:
    op: int
    bank: int
    bank_set: int
    way: int
    row: int
    tag: int
    owner: int
    strb: int
    data: int

    def key(self):
        """Fields that define the op; a read's strobes and data mean nothing."""
        if self.op == BOP_READ:
            return (self.op, self.bank, self.bank_set, self.way, self.row, self.tag, self.owner)
        if self.op == BOP_ACK_ADD:
            return (self.op, self.bank, self.bank_set, self.way, self.row, self.tag, self.owner,
                    self.strb, self.data)
        return (self.op, self.bank, self.bank_set, self.way, self.row, self.tag, self.owner,
                self.strb, self.data & strobe_mask(self.strb))


class LineMemory:
    """Locked lines with their state, as the bank pipeline answers NI-in ops."""

    def __init__(self):
        self.rows = {}
        self.states = {}
        self.sticky = {}
        self.bad_rows = set()
        self.queue_full = set()

    def copy(self):
        other = LineMemory()
        other.rows = dict(self.rows)
        other.states = dict(self.states)
        other.sticky = dict(self.sticky)
        other.bad_rows = set(self.bad_rows)
        other.queue_full = set(self.queue_full)
        return other

    def set_line(self, addr, way, state, row0=0, row1=0):
        bank, bank_set, _, _ = row_key(addr, way)
        self.states[(bank, bank_set, way)] = state
        self.rows[(bank, bank_set, way, 0)] = row0
        self.rows[(bank, bank_set, way, 1)] = row1
        self.sticky[(bank, bank_set, way)] = 0

    def apply(self, op, reserved=False):
        """reserved: a request-class write that holds a follow-on entry, the only kind a queue takes."""
        line = (op.bank, op.bank_set, op.way)
        key = line + (op.row,)
        state = self.states.get(line, INVALID)
        old = self.rows.get(key, 0)
        mask = strobe_mask(op.strb)
        if op.op == BOP_READ:
            if state in (SCRATCHPAD, COMMAND, COUNTER, QUEUE):
                return (ECC if key in self.bad_rows else OKAY), old
            return ERROR, 0
        if op.op == BOP_ACK_ADD:
            if state != COUNTER or op.row != 0:
                return ERROR, 0
            value = (old + (op.data & MASK64)) & MASK64
            self.rows[key] = (old & ~MASK64) | value
            if (op.data >> 64) & 1:
                self.sticky[line] = 1
            return OKAY, 0
        if op.op == BOP_WRITE:
            if state == SCRATCHPAD or (state == COUNTER and op.row == 1):
                self.rows[key] = (old & ~mask) | (op.data & mask)
                return OKAY, 0
            if state == COUNTER:
                value_touched = op.strb & 0xFF
                set_touched = (op.strb >> 8) & 0xFF
                if value_touched and (value_touched != 0xFF or set_touched):
                    return ERROR, 0
                new = (old & ~mask) | (op.data & mask)
                if value_touched:
                    new = (new & ~MASK64) | ((old + op.data) & MASK64)
                elif set_touched:
                    set_mask = strobe_mask(op.strb & 0xFF00) >> 64
                    new = (new & ~set_mask) | ((op.data >> 64) & set_mask)
                self.rows[key] = new
                return OKAY, 0
            if state == QUEUE and reserved and op.row == 0 and op.strb in (0xFF, 0xFF00):
                # Queue words hold nothing; the tag pipe's rule is tested with the tag pipe.
                return (REFUSED if op.strb == 0xFF and line in self.queue_full else OKAY), 0
            return ERROR, 0
        return ERROR, 0


@dataclass
class CoreReply:
    error: int
    tag: int
    data: int


class NiInModel:
    """Expected bank ops, replies, core completions and error reports of one tile's NI-in."""

    def __init__(self, tile, incarnation, regions, memory):
        self.tile = tile
        self.incarnation = incarnation
        self.regions = regions
        self.memory = memory
        self.request_ops = []
        self.reply_writes = []
        self.reply_adds = []  # (op, writes of the same packet)
        self.replies = []  # list of flit lists
        self.reply_marks = []  # request ops that must have answered before each reply
        self.core = []
        self.errors = []
        self.reservations = 0

    # CHECKS
    def allowed(self, addr, domain, write):
        region = lookup(self.regions, addr)
        if region is None or region.kind != KIND_SCRATCHPAD or region.owner != domain:
            return None
        perm = region.remote_perm & 1 if write else (region.remote_perm >> 1) & 1
        own = bits(addr, 39, 39) and bits(addr, 38, 32) == self.tile and not bits(addr, 31, 31)
        return region if (perm and own) else None

    def malformed(self, header, head, reply_class):
        op = header.opcode
        if reply_class and op not in (ACK, RDATA):
            return True
        if not reply_class and op not in (WRITE, READ):
            return True
        if header.dest_tile != self.tile or header.length > 255:
            return True
        if op in (WRITE, READ, RDATA) and (header.target % BLOCK) + header.length >= BLOCK:
            return True
        if bits(header.target, 39, 39) and bits(header.target, 38, 32) != header.dest_tile:
            return True
        if not header.core and op != ACK and header.ack_addr and not bits(header.ack_addr, 39, 39):
            return True
        if op == READ and not header.core:
            if header.ack_addr and bits(header.ack_addr, 38, 32) != bits(header.return_addr, 38, 32):
                return True
            if not bits(header.return_addr, 39, 39):
                return True
            if (header.return_addr % BLOCK) + header.length >= BLOCK:
                return True
        failure = header.failure or header.error
        if op in (READ, ACK):
            return not head.tail
        if op == RDATA and failure:
            return False
        return bool(head.tail)

    def report(self, cls, addr, header):
        source = (REQUESTER_NI_IN << 11) | (header.source_tile << 4) | header.domain
        self.errors.append((cls, addr, source))

    def bank_op(self, op, addr, way, domain, strb, data):
        return BankOp(op, bits(addr, 8, 6), bits(addr, 14, 9), way, bits(addr, 5, 5),
                      bits(addr, 38, 15), domain, strb, data)

    @staticmethod
    def strobes(header, index, count):
        first = header.target % ROW
        last = (first + header.length) % ROW
        strb = (1 << ROW) - 1
        if index == 0:
            strb &= ~((1 << first) - 1)
        if index == count - 1:
            strb &= (1 << (last + 1)) - 1
        return strb

    @staticmethod
    def queue_candidate(header):
        """An 8-byte WRITE of word 0 or 1 of a line holds a follow-on entry."""
        return header.opcode == WRITE and header.length == 7 and header.target % 64 in (0, 8)

    def land_flits(self, header, flits, region, ops):
        """Cut-through writes of the data flits; returns (responses, poison, malformed)."""
        count = data_flit_count(header.target % ROW, header.length)
        reserved = self.queue_candidate(header)
        bad = False
        poison = False
        responses = []
        for index, flit in enumerate(flits):
            last = index == count - 1
            mismatch = bad or (bool(flit.tail) != last) or index >= count
            if region is not None and not flit.poison and not mismatch:
                addr = (header.target // ROW + index) * ROW
                op = self.bank_op(BOP_WRITE, addr, region.way, header.domain,
                                  self.strobes(header, index, count), flit.data)
                ops.append(op)
                if reserved:
                    self.reservations += 1
                responses.append(self.memory.apply(op, reserved)[0])
            bad = mismatch
            poison = poison or bool(flit.poison)
        return responses, poison, bad and not poison

    def head_drop(self, flits, reply_class):
        head = flits[0]
        header = Header.unpack(head.data)
        if not head.head:
            self.report(MALFORMED, header.target, header)
            return None
        if head.poison:
            self.report(POISON, header.target, header)
            return None
        if self.malformed(header, head, reply_class):
            self.report(MALFORMED, header.target, header)
            return None
        if reply_class and header.incarnation != self.incarnation:
            self.report(STALE_REPLY, header.target, header)
            return None
        return header

    # REQUESTS
    def request(self, flits):
        header = self.head_drop(flits, False)
        if header is None:
            return
        if header.opcode == WRITE:
            self.write(header, flits[1:])
        else:
            self.read(header)

    def reply_header(self, header, opcode, target, ack_addr, failure, refused=False):
        dest = header.source_tile if header.core else bits(target, 38, 32)
        return Header(dest_tile=dest, source_tile=self.tile, opcode=opcode, length=header.length,
                      domain=header.domain, target=target, ack_addr=ack_addr,
                      core_tag=header.core_tag, incarnation=header.incarnation,
                      core=header.core, error=int(failure), failure=int(failure or refused))

    def write(self, header, flits):
        region = self.allowed(header.target, header.domain, True)
        responses, poison, malformed = self.land_flits(header, flits, region, self.request_ops)
        error = ERROR in responses
        failure = region is None or error or poison or ECC in responses
        if malformed:
            self.report(MALFORMED, header.target, header)
            return
        if poison:
            self.report(POISON, header.target, header)
        elif region is None or error:
            self.report(REMOTE_ACCESS, header.target, header)
        if header.core or header.ack_addr:
            target = 0 if header.core else header.ack_addr
            reply = self.reply_header(header, ACK, target, 0, failure, REFUSED in responses)
            self.reply_marks.append(len(self.request_ops))
            self.replies.append([Flit(1, 1, 0, reply.pack())])

    def read(self, header):
        region = self.allowed(header.target, header.domain, False)
        target = header.target if header.core else header.return_addr
        ack_addr = 0 if header.core else header.ack_addr
        rows = []
        failure = region is None
        if region is not None:
            for index in range(data_flit_count(header.target % ROW, header.length)):
                addr = (header.target // ROW + index) * ROW
                op = self.bank_op(BOP_READ, addr, region.way, header.domain, (1 << ROW) - 1, 0)
                self.request_ops.append(op)
                resp, data = self.memory.apply(op)
                rows.append((resp, data))
                failure = failure or resp == ERROR
        reply = self.reply_header(header, RDATA, target, ack_addr, failure)
        self.reply_marks.append(len(self.request_ops))
        if failure:
            self.report(REMOTE_ACCESS, header.target, header)
            self.replies.append([Flit(1, 1, 0, reply.pack())])
            return
        # Payload bytes with the row each came from
        source = bytearray()
        bad = []
        for resp, data in rows:
            source += data.to_bytes(ROW, "little")
            bad += [resp == ECC] * ROW
        first = header.target % ROW
        size = header.length + 1
        payload = source[first : first + size]
        payload_bad = bad[first : first + size]
        lane = target % ROW
        count = data_flit_count(lane, header.length)
        flits = [Flit(1, 0, 0, reply.pack())]
        for index in range(count):
            word = 0
            poison = False
            for out_lane in range(ROW):
                offset = index * ROW + out_lane - lane
                if 0 <= offset < size:
                    word |= payload[offset] << (8 * out_lane)
                    poison = poison or payload_bad[offset]
            flits.append(Flit(0, int(index == count - 1), int(poison), word))
        self.replies.append(flits)

    # REPLIES
    def add_op(self, header, addr, region, failure):
        data = (1 << 64) if failure else header.length + 1
        return self.bank_op(BOP_ACK_ADD, addr & ~63, region.way, header.domain, 0xFF, data)

    def reply(self, flits):
        header = self.head_drop(flits, True)
        if header is None:
            return
        failure = bool(header.failure or header.error)
        if header.core:
            self.core_reply(header, flits, failure)
        elif header.opcode == ACK:
            region = self.allowed(header.target, header.domain, True)
            if region is None:
                self.report(REPLY_DROPPED, header.target, header)
                return
            op = self.add_op(header, header.target, region, failure)
            self.reply_adds.append((op, []))
            if self.memory.apply(op)[0] != OKAY:
                self.report(REPLY_DROPPED, header.target, header)
        else:
            self.rdata(header, flits[1:], failure)

    def core_reply(self, header, flits, failure):
        if len(flits) == 1:
            self.core.append(CoreReply(int(failure), header.core_tag, 0))
            return
        count = data_flit_count(header.target % ROW, header.length)
        bad = False
        poison = False
        for index, flit in enumerate(flits[1:]):
            bad = bad or (bool(flit.tail) != (index == count - 1)) or index >= count
            poison = poison or bool(flit.poison)
        data = flits[1].data
        if poison:
            self.core.append(CoreReply(1, header.core_tag, data))
            self.report(POISON, header.target, header)
        elif bad:
            self.report(MALFORMED, header.target, header)
        else:
            self.core.append(CoreReply(int(failure), header.core_tag, data))

    def rdata(self, header, flits, failure):
        region = self.allowed(header.target, header.domain, True)
        ack_region = self.allowed(header.ack_addr, header.domain, True) if header.ack_addr else None
        writes = []
        responses, poison, malformed = self.land_flits(header, flits, region, writes)
        self.reply_writes += writes
        error = ERROR in responses
        if malformed:
            self.report(MALFORMED, header.target, header)
            return
        credit = region is not None and not failure and not poison and not error \
            and ECC not in responses
        if header.ack_addr and ack_region is not None:
            op = self.add_op(header, header.ack_addr, ack_region, not credit)
            self.reply_adds.append((op, writes))
            add_failed = self.memory.apply(op)[0] != OKAY
        else:
            add_failed = False
        if poison:
            self.report(POISON, header.target, header)
        elif region is None or error:
            self.report(REPLY_DROPPED, header.target, header)
        elif header.ack_addr and ack_region is None:
            self.report(REPLY_DROPPED, header.ack_addr, header)
        if add_failed:
            self.report(REPLY_DROPPED, header.ack_addr, header)
