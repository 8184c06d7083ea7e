"""Reference model of one data bank: half rows applied in op order, with ECC state per word."""

MASK64 = (1 << 64) - 1
WORDS = 4
WORD_BYTES = 8

DOP_NONE, DOP_READ, DOP_MERGE, DOP_WRITE, DOP_ADD, DOP_COMMAND, DOP_ZERO, DOP_META = range(8)
BRSP_OKAY, BRSP_ERROR, BRSP_ECC, BRSP_MISS = range(4)
ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED = 0, 1
TILE_BITS, DOMAIN_BITS = 7, 4
SCRUB_SOURCE = 1 << (2 + TILE_BITS + DOMAIN_BITS)  # the SCRUB bit alone

READS = {DOP_READ, DOP_MERGE, DOP_ADD, DOP_COMMAND}
WRITES = {DOP_MERGE, DOP_WRITE, DOP_ADD, DOP_COMMAND, DOP_ZERO}


def words_of(value):
    return [(value >> (64 * word)) & MASK64 for word in range(WORDS)]


def full_words(strb):
    return [((strb >> (WORD_BYTES * word)) & 0xFF) == 0xFF for word in range(WORDS)]


def merge_word(old, new, strb_byte_mask):
    result = old
    for byte in range(WORD_BYTES):
        if (strb_byte_mask >> byte) & 1:
            mask = 0xFF << (8 * byte)
            result = (result & ~mask) | (new & mask)
    return result


class Op:
    def __init__(self, op, half_addr=0, row=0, strb=0, data=0, slot=0, owner=0,
                 requester=0, rtag=0, resp=BRSP_OKAY, meta=0, scrub=False, domain=None):
        self.op = op
        self.half_addr = half_addr
        self.row = row
        self.strb = strb
        self.data = data
        self.slot = slot
        self.owner = owner
        self.domain = owner if domain is None else domain  # the access's domain, for the error log
        self.requester = requester
        self.rtag = rtag
        self.resp = resp
        self.meta = meta
        self.scrub = scrub  # a patrol check: a merge of no bytes that answers nothing

    def reads(self):
        return self.op in READS

    def writes(self):
        return self.op in WRITES

    def written_rows(self):
        if self.op == DOP_ZERO:
            return (0, 1)
        return (self.row,) if self.writes() else ()


class Expect:
    """What one op must produce: its response and its side outputs."""

    def __init__(self, op):
        self.op = op
        self.resp = None          # None: not checked (unknown row)
        self.data = None          # list of four words, None per unchecked word
        self.error = None         # (class, word) or None; "unknown" skips the check
        self.poison = None        # words flagged uncorrectable in the response, None: not checked
        self.fire = False
        self.command = None       # (owner, size, source, dest, ack, poison)


class DataBankModel:
    def __init__(self, bank, zeroed=False, tile=0):
        self.bank = bank
        self.zeroed = zeroed
        self.tile = tile
        self.rows = {}        # (row, half_addr) -> list of words, None for an unknown word
        self.poison = {}      # key -> set of uncorrectable words
        self.soft = {}        # key -> set of words with a correctable error in the RAM
        self.recent = []      # ops (or None) issued in the last two cycles, newest last

    def key_row(self, key):
        if key not in self.rows:
            self.rows[key] = [0] * WORDS if self.zeroed else [None] * WORDS
        return self.rows[key]

    def error_addr(self, half_addr, row, word):
        bank_set, way = half_addr >> 4, half_addr & 0xF
        set_index = (bank_set << 3) | self.bank
        return (way << 15) | (set_index << 6) | (row << 5) | (word << 3)

    def error_source(self, op):
        """Error log source of a data error: {requester, own tile, the access's domain}, the SCRUB bit alone for
        the scrubber."""
        if op.scrub:
            return SCRUB_SOURCE
        return (op.requester << (TILE_BITS + DOMAIN_BITS)) | (self.tile << DOMAIN_BITS) | op.domain

    def forget(self, key):
        self.rows[key] = [None] * WORDS
        self.poison.pop(key, None)
        self.soft.pop(key, None)

    def reset(self, in_flight):
        """Rows written by ops cut by a reset are unknown afterwards."""
        for op in in_flight:
            if op is not None:
                for row in op.written_rows():
                    self.forget((row, op.half_addr))
        self.recent = []
        if self.zeroed:
            self.rows = {}
            self.poison = {}
            self.soft = {}

    def inject(self, key, word, double):
        if double:
            self.key_row(key)[word] = None
            self.poison.setdefault(key, set()).add(word)
            self.soft.get(key, set()).discard(word)
        elif word not in self.poison.get(key, set()):
            self.soft.setdefault(key, set()).add(word)

    def forwarded(self, op):
        for older in self.recent:
            if older is None or not older.writes():
                continue
            if older.half_addr == op.half_addr and (older.op == DOP_ZERO or older.row == op.row):
                return True
        return False

    def cycle(self, op):
        """Apply the op issued this cycle (None for a bubble) and return its expectation."""
        expect = self.apply(op) if op is not None else None
        self.recent = (self.recent + [op])[-2:]
        return expect

    def apply(self, op):
        expect = Expect(op)
        key = (op.row, op.half_addr)
        words = list(self.key_row(key))
        poison = set(self.poison.get(key, set()))
        soft = set(self.soft.get(key, set()))
        unknown_words = {w for w in range(WORDS) if words[w] is None and w not in poison}

        # Read side
        failed = False
        if op.reads():
            from_ram = not self.forwarded(op)
            overwritten = full_words(op.strb) if op.op in (DOP_MERGE, DOP_COMMAND, DOP_ADD) else [False] * WORDS
            if op.op == DOP_ADD:
                overwritten[0] = False
            failed = any(w in poison and not overwritten[w] for w in range(WORDS))
            if unknown_words:
                expect.error = "unknown"
            elif from_ram and poison:
                expect.error = (ERR_ECC_UNCORRECTED, min(poison))
            elif from_ram and soft:
                expect.error = (ERR_ECC_CORRECTED, min(soft))

        if op.resp != BRSP_OKAY:
            expect.resp = op.resp
            expect.poison = set()
        elif unknown_words and op.reads():
            expect.resp = None
        else:
            expect.resp = BRSP_ECC if failed else BRSP_OKAY
            expect.poison = {w for w in poison if not overwritten[w]} if failed else set()

        if op.op == DOP_READ:
            expect.data = [None if (w in poison or words[w] is None) else words[w] for w in range(WORDS)]
        elif op.op == DOP_META:
            expect.data = [op.meta] * WORDS
        else:
            expect.data = [0] * WORDS

        # Write side
        if op.op in (DOP_MERGE, DOP_COMMAND):
            new = words_of(op.data)
            full = full_words(op.strb)
            for w in range(WORDS):
                byte_mask = (op.strb >> (WORD_BYTES * w)) & 0xFF
                if full[w]:
                    words[w] = new[w]
                    poison.discard(w)
                elif w in poison or words[w] is None:
                    words[w] = None
                else:
                    words[w] = merge_word(words[w], new[w], byte_mask)
            if op.op == DOP_COMMAND:
                if all(value is not None for value in words) or poison:
                    expect.command = (op.owner, words[0], words[1], words[2], words[3], bool(poison))
                else:
                    expect.command = "unknown"
            self.store(key, words, poison)
        elif op.op == DOP_WRITE:
            self.store(key, words_of(op.data), set())
        elif op.op == DOP_ZERO:
            for row in (0, 1):
                self.store((row, op.half_addr), [0] * WORDS, set())
        elif op.op == DOP_ADD:
            new = words_of(op.data)
            full = full_words(op.strb)
            value_word = words[0]
            for w in range(1, WORDS):
                byte_mask = (op.strb >> (WORD_BYTES * w)) & 0xFF
                if full[w]:
                    words[w] = new[w]
                    poison.discard(w)
                elif w in poison or words[w] is None:
                    words[w] = None
                else:
                    words[w] = merge_word(words[w], new[w], byte_mask)
            words[0] = value_word
            if 0 not in poison:
                old = words[0]
                if old is None:
                    expect.fire = "unknown"
                else:
                    new_value = (old + (op.data & MASK64)) & MASK64
                    expect.fire = old != 0 and new_value == 0
                    words[0] = new_value
            self.store(key, words, poison)
        return expect

    def store(self, key, words, poison):
        self.rows[key] = list(words)
        self.poison[key] = set(poison)
        self.soft[key] = set()
