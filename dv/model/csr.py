"""Register block reference model, clocked once per cycle with the APB transfer and reporter inputs."""

from dataclasses import dataclass, field, replace

from dv.model.art import REGION_MIN_LOG2, Region, RegionTable

ID_VALUE = 0x5C4E0100
NUM_ERR_CLASSES = 12
NUM_REPORTERS = 22
NUM_BANKS = 8

# Classes each reporter raises, as the architecture note lists them: the core port, eight tag pipes,
# eight data banks, the event unit, NI-in, NI-out and the miss unit's reads and writes.
_ECC = (0, 1)
REPORTER_CLASSES = [(2,)] + [_ECC + (2, 9)] * 8 + [_ECC] * 8 + [(10,), (3, 4, 5, 6, 7), (2, 5, 8, 11), (2,), (2,)]
COUNT_MAX = 0xFFFF
ADDR_W = 40
SOURCE_W = 14  # {scrub, requester, tile, domain}
REPORT_W = 4 + ADDR_W + SOURCE_W

REG = {
    "ID": 0x000,
    "TILE": 0x004,
    "STATUS": 0x008,
    "ART_INDEX": 0x010,
    "ART_BASE_LO": 0x014,
    "ART_BASE_HI": 0x018,
    "ART_CONTROL": 0x01C,
    "ART_COMMIT": 0x020,
    "ART_ACTIVE_LO": 0x024,
    "ART_ACTIVE_HI": 0x028,
    "ART_ACTIVE_CTL": 0x02C,
    "RECONF_CONTROL": 0x040,
    "RECONF_STATUS": 0x044,
    "MAINT_CONTROL": 0x050,
    "MAINT_ADDR_LO": 0x054,
    "MAINT_ADDR_HI": 0x058,
    "MAINT_STATUS": 0x05C,
    "SCRUB_CONTROL": 0x060,
    "SCRUB_PROGRESS": 0x064,
    "SCRUB_CORRECTED": 0x068,
    "SCRUB_UNCORRECTED": 0x06C,
    "ERR_STATUS": 0x080,
    "ERR_IRQ_ENABLE": 0x084,
    "ERR_FIRST_CLASS": 0x088,
    "INCARNATION": 0x0C0,
    "INC_TABLE_INDEX": 0x0C4,
    "INC_TABLE_DATA": 0x0C8,
    "REMOTE_TIMEOUT": 0x0CC,
    "MEMORY_TILE": 0x0D0,
    "IRQ_STATUS": 0x0E0,
    "IRQ_ENABLE": 0x0E4,
}
ERR_CLASS_BASE = 0x100
ERR_CLASS_STRIDE = 16
CLASS_WORDS = ("COUNT", "ADDR_LO", "ADDR_HI", "SOURCE")

READ_ONLY = {
    "ID",
    "TILE",
    "STATUS",
    "ART_ACTIVE_LO",
    "ART_ACTIVE_HI",
    "ART_ACTIVE_CTL",
    "RECONF_STATUS",
    "MAINT_STATUS",
    "SCRUB_PROGRESS",
    "ERR_FIRST_CLASS",
    "IRQ_STATUS",
}

# Writable bits of plain storage registers
STORAGE_MASK = {
    "ART_INDEX": 0x3F,
    "RECONF_CONTROL": 0x3F02,
    "MAINT_CONTROL": 0xF0E,
    "MAINT_ADDR_LO": 0xFFFFFFFF,
    "MAINT_ADDR_HI": 0xFF,
    "ERR_IRQ_ENABLE": 0xFFF,
    "INCARNATION": 0xFF,
    "INC_TABLE_INDEX": 0x7F,
    "REMOTE_TIMEOUT": 0xFFFFFFFF,
    "MEMORY_TILE": 0x7F,
    "IRQ_ENABLE": 0x1,
    "SCRUB_CONTROL": 0xFFFF0001,
}

# Storage registers that leave reset nonzero: the scrub interval resets to 256 cycles
STORAGE_RESET = {"SCRUB_CONTROL": 256 << 16}

# ART_CONTROL layout: (field, lsb, width)
CONTROL_FIELDS = (
    ("valid", 0, 1),
    ("kind", 1, 2),
    ("size_log2", 3, 6),
    ("way", 9, 4),
    ("owner", 13, 4),
    ("local_read", 17, 1),
    ("local_write", 18, 1),
    ("remote_read", 19, 1),
    ("remote_write", 20, 1),
)
CONTROL_MASK = 0x1FFFFF
BASE_LO_MASK = 0xFFFFFC00
BASE_HI_MASK = 0xFF


def decode(addr):
    """(name, class) of a register offset, or (None, None) when unmapped."""
    for name, offset in REG.items():
        if offset == addr:
            return name, None
    if addr & 3 == 0 and ERR_CLASS_BASE <= addr < ERR_CLASS_BASE + NUM_ERR_CLASSES * ERR_CLASS_STRIDE:
        rel = addr - ERR_CLASS_BASE
        return CLASS_WORDS[(rel % ERR_CLASS_STRIDE) // 4], rel // ERR_CLASS_STRIDE
    return None, None


def expect_error(addr, write):
    name, cls = decode(addr)
    if name is None:
        return True
    if not write:
        return False
    if cls is not None:
        return name != "COUNT"
    return name in READ_ONLY


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def control_word(region):
    word = 0
    for name, lsb, width in CONTROL_FIELDS:
        word |= (getattr(region, name) & ((1 << width) - 1)) << lsb
    return word


def with_control(region, word):
    fields = {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in CONTROL_FIELDS}
    return Region(base=region.base, **fields)


@dataclass
class Report:
    cls: int
    addr: int
    source: int

    def pack(self):
        return (self.cls << (ADDR_W + SOURCE_W)) | (self.addr << SOURCE_W) | self.source


@dataclass
class Inputs:
    """Everything the block samples at one clock edge."""

    rst_n: int = 1
    init_done: int = 1
    tile_id: int = 0
    transfer: tuple | None = None  # (write, addr, data, strb) of a completing access
    reports: list = field(default_factory=lambda: [None] * NUM_REPORTERS)
    inc_read: int | None = None  # tile index read by NI-out
    inc_follow_read: int | None = None  # tile index read by NI-in's queue stamp port
    inc_core_read: int | None = None  # tile index read by the core port's queue stamp port
    reconf_busy: int = 0
    reconf_done: int = 0
    maint_busy: int = 0
    maint_done: int = 0
    scrub_parked: int = 0  # one bit per bank
    scrub_checked: int = 0  # row checks granted this cycle, all banks
    scrub_corrected: int = 0  # reports of the scrubbers this cycle
    scrub_uncorrected: int = 0
    unlanded: int = 0  # per epoch, accesses looked up and not answered


class CsrModel:
    def __init__(self):
        self.art = RegionTable()
        self.reset()

    def reset(self):
        self.art.reset()
        self.inc_table = {}  # every entry reads zero until written after reset
        self.storage = {name: STORAGE_RESET.get(name, 0) for name in STORAGE_MASK}
        self.reconf_start = 0
        self.reconf_done = 0
        self.reconf_refused = 0
        self.maint_start = 0
        self.maint_done = 0
        self.maint_refused = 0
        self.err_status = 0
        self.err_count = [0] * NUM_ERR_CLASSES
        self.err_addr = [0] * NUM_ERR_CLASSES
        self.err_source = [0] * NUM_ERR_CLASSES
        self.first_valid = 0
        self.first_class = 0
        self.inc_pending = None  # expected NI-out data this cycle
        self.inc_follow_pending = None  # expected NI-in stamp port data this cycle
        self.inc_core_pending = None  # expected core port stamp port data this cycle
        self.scrub_passes = 0
        self.scrub_rows = 0
        self.scrub_corrected = 0
        self.scrub_uncorrected = 0
        self.epoch = 0
        self.flip_pending = 0

    def draining(self, inputs):
        return int(bool(self.flip_pending or inputs.unlanded >> (1 - self.epoch) & 1))

    # READS
    def read(self, addr, inputs):
        name, cls = decode(addr)
        index = self.storage["ART_INDEX"]
        shadow = self.art.shadow[index]
        active = self.art.active[index]
        if cls is not None:
            return {
                "COUNT": self.err_count[cls],
                "ADDR_LO": self.err_addr[cls] & 0xFFFFFFFF,
                "ADDR_HI": self.err_addr[cls] >> 32,
                "SOURCE": self.err_source[cls],
            }[name]
        if name in STORAGE_MASK:
            return self.storage[name]
        return {
            "ID": ID_VALUE,
            "TILE": inputs.tile_id,
            "STATUS": inputs.init_done | (inputs.reconf_busy << 1) | (1 << 3),  # cache build: reconfiguration present
            "ART_BASE_LO": (shadow.base << REGION_MIN_LOG2) & 0xFFFFFFFF,
            "ART_BASE_HI": shadow.base >> (32 - REGION_MIN_LOG2),
            "ART_CONTROL": control_word(shadow),
            "ART_COMMIT": self.draining(inputs) << 1,
            "ART_ACTIVE_LO": (active.base << REGION_MIN_LOG2) & 0xFFFFFFFF,
            "ART_ACTIVE_HI": active.base >> (32 - REGION_MIN_LOG2),
            "ART_ACTIVE_CTL": control_word(active),
            "RECONF_STATUS": inputs.reconf_busy | (self.reconf_done << 1) | (self.reconf_refused << 2),
            "MAINT_STATUS": inputs.maint_busy | (self.maint_done << 1) | (self.maint_refused << 2),
            "ERR_STATUS": self.err_status,
            "ERR_FIRST_CLASS": (self.first_valid << 31) | self.first_class,
            "INC_TABLE_DATA": self.inc_table.get(self.storage["INC_TABLE_INDEX"], 0),
            "IRQ_STATUS": int(self.err_status & self.storage["ERR_IRQ_ENABLE"] != 0),
            "SCRUB_PROGRESS": self.scrub_passes << 16 | self.scrub_rows,
            "SCRUB_CORRECTED": self.scrub_corrected,
            "SCRUB_UNCORRECTED": self.scrub_uncorrected,
        }[name]

    # OUTPUTS BEFORE THE EDGE
    def outputs(self, inputs):
        storage = self.storage
        irq = storage["IRQ_ENABLE"] & int(self.err_status & storage["ERR_IRQ_ENABLE"] != 0)
        maint_addr = (storage["MAINT_ADDR_HI"] << 32) | storage["MAINT_ADDR_LO"]
        return {
            "irq_o": irq,
            "config_o": (storage["INCARNATION"] << 39) | (storage["REMOTE_TIMEOUT"] << 7) | storage["MEMORY_TILE"],
            "reconf_start_o": self.reconf_start,
            "reconf_unlock_o": (storage["RECONF_CONTROL"] >> 1) & 1,
            "reconf_index_o": (storage["RECONF_CONTROL"] >> 8) & 0x3F,
            "maint_start_o": self.maint_start,
            "maint_clean_o": (storage["MAINT_CONTROL"] >> 1) & 1,
            "maint_invalidate_o": (storage["MAINT_CONTROL"] >> 2) & 1,
            "maint_set_way_o": (storage["MAINT_CONTROL"] >> 3) & 1,
            "maint_way_o": (storage["MAINT_CONTROL"] >> 8) & 0xF,
            "maint_addr_o": maint_addr,
            "scrub_enable_o": storage["SCRUB_CONTROL"] & 1,
            "scrub_interval_o": storage["SCRUB_CONTROL"] >> 16,
            "scrub_resume_o": int(inputs.scrub_parked == (1 << NUM_BANKS) - 1),
            "lookup_epoch": self.epoch,
        }

    # ONE CLOCK EDGE
    def clock(self, inputs):
        if not inputs.rst_n:
            self.reset()
            return
        status_clear = 0
        count_clear = 0
        reconf_start = 0
        maint_start = 0
        inc_write = None
        scrub_clear = set()
        commit = 0
        if inputs.transfer is not None:
            write, addr, data, strb = inputs.transfer
            if write and not expect_error(addr, True):
                name, cls = decode(addr)
                bytes_mask = strobe_mask(strb)
                index = self.storage["ART_INDEX"]
                shadow = self.art.shadow[index]
                if cls is not None:
                    count_clear = int(strb != 0) << cls
                elif name in STORAGE_MASK:
                    mask = STORAGE_MASK[name] & bytes_mask
                    self.storage[name] = (self.storage[name] & ~mask) | (data & mask)
                    reconf_start = int(name == "RECONF_CONTROL" and data & strb & 1)
                    maint_start = int(name == "MAINT_CONTROL" and data & strb & 1)
                elif name == "ART_BASE_LO":
                    mask = BASE_LO_MASK & bytes_mask
                    old = (shadow.base << REGION_MIN_LOG2) & 0xFFFFFFFF
                    new = (old & ~mask) | (data & mask)
                    base = (shadow.base & ~0x3FFFFF) | (new >> REGION_MIN_LOG2)
                    self.art.step(shadow_write=(index, replace(shadow, base=base)))
                elif name == "ART_BASE_HI":
                    mask = BASE_HI_MASK & bytes_mask
                    old = shadow.base >> 22
                    new = (old & ~mask) | (data & mask)
                    base = (shadow.base & 0x3FFFFF) | (new << 22)
                    self.art.step(shadow_write=(index, replace(shadow, base=base)))
                elif name == "ART_CONTROL":
                    mask = CONTROL_MASK & bytes_mask
                    word = (control_word(shadow) & ~mask) | (data & mask)
                    self.art.step(shadow_write=(index, with_control(shadow, word)))
                elif name == "ART_COMMIT":
                    if data & strb & 1:
                        self.art.step(commit=index)
                        commit = 1
                elif name == "ERR_STATUS":
                    status_clear = data & bytes_mask & ((1 << NUM_ERR_CLASSES) - 1)
                elif name in ("SCRUB_CORRECTED", "SCRUB_UNCORRECTED") and strb:
                    scrub_clear.add(name)
                elif name == "INC_TABLE_DATA":
                    if strb & 1:
                        inc_write = (self.storage["INC_TABLE_INDEX"], data & 0xFF)

        # Error log
        cleared = self.err_status & ~status_clear
        known = [(r, rep) for r, rep in enumerate(inputs.reports) if rep is not None and rep.cls < NUM_ERR_CLASSES]
        for cls in range(NUM_ERR_CLASSES):
            hits = [rep for _, rep in known if rep.cls == cls]
            if count_clear >> cls & 1 or hits:
                base = 0 if count_clear >> cls & 1 else self.err_count[cls]
                self.err_count[cls] = min(base + len(hits), COUNT_MAX)
            if hits and not cleared >> cls & 1:
                self.err_addr[cls] = hits[0].addr
                self.err_source[cls] = hits[0].source
        new_status = cleared
        for _, rep in known:
            new_status |= 1 << rep.cls
        if cleared == 0:
            self.first_valid = int(bool(known))
            self.first_class = known[0][1].cls if known else 0
        self.err_status = new_status

        # Patrol scrubber: every bank parked starts the next pass
        if inputs.scrub_parked == (1 << NUM_BANKS) - 1:
            self.scrub_passes = min(self.scrub_passes + 1, COUNT_MAX)
            self.scrub_rows = 0
        else:
            self.scrub_rows = (self.scrub_rows + inputs.scrub_checked) & 0xFFFF
        base = 0 if "SCRUB_CORRECTED" in scrub_clear else self.scrub_corrected
        self.scrub_corrected = min(base + inputs.scrub_corrected, COUNT_MAX)
        base = 0 if "SCRUB_UNCORRECTED" in scrub_clear else self.scrub_uncorrected
        self.scrub_uncorrected = min(base + inputs.scrub_uncorrected, COUNT_MAX)

        # Every commit flips the epoch once no access of the other epoch is unanswered
        wanted = commit or self.flip_pending
        earlier = inputs.unlanded >> (1 - self.epoch) & 1
        self.epoch ^= int(bool(wanted and not earlier))
        self.flip_pending = int(bool(wanted and earlier))

        # Start pulses; the testbench ties each refused input to its start output
        self.reconf_done = int(inputs.reconf_done or (self.reconf_done and not reconf_start))
        self.reconf_refused = int(self.reconf_start or (self.reconf_refused and not reconf_start))
        self.maint_done = int(inputs.maint_done or (self.maint_done and not maint_start))
        self.maint_refused = int(self.maint_start or (self.maint_refused and not maint_start))
        self.reconf_start = reconf_start
        self.maint_start = maint_start

        # Incarnation table; NI-out sees a write of the same cycle
        if inc_write is not None:
            self.inc_table[inc_write[0]] = inc_write[1]
        self.inc_pending = None if inputs.inc_read is None else self.inc_table.get(inputs.inc_read, 0)
        follow = inputs.inc_follow_read
        self.inc_follow_pending = None if follow is None else self.inc_table.get(follow, 0)
        core = inputs.inc_core_read
        self.inc_core_pending = None if core is None else self.inc_table.get(core, 0)
