"""Field layouts of the home agent's records and the directory decisions of the coherence specification."""

# FIELD LAYOUTS, most significant field first


class Layout:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            values[name] = (word >> shift) & ((1 << width) - 1)
        return values


LINE_W = 33
ENTRY_W = 5
TILE_W = 7
CACHING_TILES = 16

CONFIG = Layout(("enable", 1), ("recovery", 1), ("first_tile", 7), ("count_log2", 2), ("index", 3),
                ("probe_timeout", 32), ("unblock_timeout", 32), ("incarnation", 8), ("tile_valid", 16),
                ("tile_number", 16 * 7))
REQUEST = Layout(("kind", 3), ("refuse", 2), ("target", 40), ("length", 9), ("last_line", 2), ("source_tile", 7),
                 ("tile_index", 4), ("domain", 4), ("incarnation", 8), ("req_tag", 4), ("req_gen", 4),
                 ("ack_addr", 40), ("return_addr", 40), ("core_tag", 8), ("flags", 3), ("word_poison", 8))
ANSWER = Layout(("unblock", 1), ("home_tag", 5), ("home_gen", 4), ("home_inc", 8), ("source_tile", 7),
                ("tile_known", 1), ("tile_index", 4), ("line", LINE_W), ("incarnation", 8), ("kept", 1),
                ("dirty", 1), ("word_poison", 8), ("domain", 4))
PROBE = Layout(("entry", 5), ("gen", 4), ("line", LINE_W), ("invalidate", 1), ("mask", 16))
DRAM_REQUEST = Layout(("write", 1), ("tile", 7), ("first_line", LINE_W), ("last_line", 2), ("entries", 20),
                      ("word_poison", 32), ("over", 1))
DRAM_RESPONSE = Layout(("write", 1), ("entry", 5), ("error", 1), ("word_poison", 32))
REPLY = Layout(("kind", 2), ("failure", 1), ("error", 1), ("dest_tile", 7), ("target", 40), ("length", 9),
               ("domain", 4), ("ack_addr", 40), ("return_addr", 40), ("core_tag", 8), ("core", 1),
               ("incarnation", 8), ("req_tag", 4), ("req_gen", 4), ("home_tag", 5), ("home_gen", 4),
               ("grant", 2), ("word_poison", 8), ("pool", 2), ("entries", 20), ("slot", 5), ("rows", 4))
ERROR = Layout(("cls", 4), ("addr", 40), ("tile", 7), ("domain", 4))
COUNTS = Layout(("gets", 1), ("getm", 1), ("putm", 1), ("putm_stale", 1), ("probe", 1), ("eviction", 1),
                ("read", 1), ("write", 1))

GETS, GETM, PUTM, READ, WRITE = range(5)
KIND_NAMES = ["GETS", "GETM", "PUTM", "READ", "WRITE"]
REFUSE_NONE, REFUSE_NOT_HOMED, REFUSE_UNKNOWN_TILE, REFUSE_RECOVERY = range(4)
DATA, PUT_ACK, RDATA, ACK = range(4)
GRANT_NONE, GRANT_S, GRANT_E, GRANT_M = range(4)
ERR_DIR_CORRECTED, ERR_DIR_UNCORRECTED = 0, 1
ERR_PROBE_TIMEOUT, ERR_UNBLOCK_TIMEOUT = 8, 9
FLAG_CORE = 1


def split(word, count, width):
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


# DECISIONS
# A directory entry is None, ("S", frozenset of tile indexes) or ("O", index, incarnation). The table is the
# coherence specification's Decisions, keyed by request and by the class of the entry found:
# "none", "S", "O(req)" (the requester with the request's incarnation) or "O(other)".
#   probes: None, "owner" or "sharers" (sharers but the requester for a GETM)
#   invalidate, grant, data ("dram" or "answer": a dirty answer if the owner gives one, else DRAM)
#   new: how the entry after the transaction is formed
DECISIONS = {
    ("GETS", "none"): dict(probes=None, invalidate=False, grant=GRANT_E, data="dram", new="O(req)"),
    ("GETS", "S"): dict(probes=None, invalidate=False, grant=GRANT_S, data="dram", new="S+req"),
    ("GETS", "O(req)"): dict(probes=None, invalidate=False, grant=GRANT_E, data="dram", new="O(req)"),
    ("GETS", "O(other)"): dict(probes="owner", invalidate=False, grant=GRANT_S, data="answer",
                               new="S{req}+owner if kept"),
    ("GETM", "none"): dict(probes=None, invalidate=True, grant=GRANT_M, data="dram", new="O(req)"),
    ("GETM", "S"): dict(probes="sharers but req", invalidate=True, grant=GRANT_M, data="dram", new="O(req)"),
    ("GETM", "O(req)"): dict(probes=None, invalidate=True, grant=GRANT_M, data="dram", new="O(req)"),
    ("GETM", "O(other)"): dict(probes="owner", invalidate=True, grant=GRANT_M, data="answer", new="O(req)"),
    ("PUTM", "O(req)"): dict(probes=None, invalidate=False, write=True, new="none"),
    ("PUTM", "none"): dict(probes=None, invalidate=False, write=False, new="unchanged"),
    ("PUTM", "S"): dict(probes=None, invalidate=False, write=False, new="unchanged"),
    ("PUTM", "O(other)"): dict(probes=None, invalidate=False, write=False, new="unchanged"),
    ("READ", "none"): dict(probes=None, invalidate=False, data="dram", new="unchanged"),
    ("READ", "S"): dict(probes=None, invalidate=False, data="dram", new="unchanged"),
    ("READ", "O(req)"): dict(probes="owner", invalidate=False, data="answer", new="S{owner} if kept else none"),
    ("READ", "O(other)"): dict(probes="owner", invalidate=False, data="answer", new="S{owner} if kept else none"),
    ("WRITE", "none"): dict(probes=None, invalidate=True, new="unchanged"),
    ("WRITE", "S"): dict(probes="sharers", invalidate=True, new="none"),
    ("WRITE", "O(req)"): dict(probes="owner", invalidate=True, new="none"),
    ("WRITE", "O(other)"): dict(probes="owner", invalidate=True, new="none"),
}


def entry_class(entry, index, incarnation):
    if entry is None:
        return "none"
    if entry[0] == "S":
        return "S"
    return "O(req)" if (entry[1], entry[2]) == (index, incarnation) else "O(other)"


def decide(kind, entry, index, incarnation):
    """The row of the table for a request, and the probe mask it gives."""
    row = DECISIONS[(KIND_NAMES[kind], entry_class(entry, index, incarnation))]
    mask = 0
    if row["probes"] == "owner":
        mask = 1 << entry[1]
    elif row["probes"] in ("sharers", "sharers but req"):
        for tile in entry[1]:
            if not (row["probes"] == "sharers but req" and tile == index):
                mask |= 1 << tile
    return row, mask


def entry_after(kind, entry, index, incarnation, owner_kept):
    row, _ = decide(kind, entry, index, incarnation)
    new = row["new"]
    if new == "O(req)":
        return ("O", index, incarnation)
    if new == "S+req":
        return ("S", entry[1] | {index})
    if new == "S{req}+owner if kept":
        return ("S", frozenset({index} | ({entry[1]} if owner_kept else set())))
    if new == "S{owner} if kept else none":
        return ("S", frozenset({entry[1]})) if owner_kept else None
    if new == "none":
        return None
    return entry


def holder_mask(entry):
    if entry is None:
        return 0
    if entry[0] == "O":
        return 1 << entry[1]
    return sum(1 << tile for tile in entry[1])
