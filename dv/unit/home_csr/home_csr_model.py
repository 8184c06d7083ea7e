"""Register model of the memory tile, written from the memory tile interface, Registers.

Where the specification leaves a choice (an event in the cycle of a clearing write, which of several reports
of one cycle is captured), the model keeps every allowed value and narrows the set when a read shows one.
"""

ID_VALUE = 0x5C4E0200
ENTRIES, SETS_LOG2, WAYS, CACHING_TILES = 32, 12, 8, 16
CLASSES = 12
COUNT_MAX = 0xFFFF_FFFF
ERR_COUNT_MAX = 0xFFFF
COUNTER_NAMES = ("gets", "getm", "putm", "putm_stale", "probe", "eviction", "read", "write")

REG = dict(
    ID=0x000,
    TILE=0x004,
    STATUS=0x008,
    HOME_SIZES=0x00C,
    HOME_CONTROL=0x010,
    HOME_GEOMETRY=0x014,
    PROBE_TIMEOUT=0x020,
    UNBLOCK_TIMEOUT=0x024,
    ERR_STATUS=0x080,
    ERR_IRQ_ENABLE=0x084,
    ERR_FIRST_CLASS=0x088,
    INCARNATION=0x0C0,
    IRQ_STATUS=0x0E0,
    IRQ_ENABLE=0x0E4,
)
for _index, _name in enumerate(COUNTER_NAMES):
    REG[f"COUNT_{_name.upper()}"] = 0x090 + 4 * _index
for _entry in range(CACHING_TILES):
    REG[f"CACHING_TILE{_entry}"] = 0x040 + 4 * _entry
for _cls in range(CLASSES):
    for _word, _name in enumerate(("ERR_COUNT", "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_SOURCE")):
        REG[f"{_name}{_cls}"] = 0x100 + 16 * _cls + 4 * _word
READ_ONLY = {"ID", "TILE", "STATUS", "HOME_SIZES", "ERR_FIRST_CLASS", "IRQ_STATUS"} | {
    f"{name}{cls}" for cls in range(CLASSES) for name in ("ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_SOURCE")}
NAME = {addr: name for name, addr in REG.items()}


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class HomeCsrModel:
    def __init__(self, tile_id):
        self.tile_id = tile_id
        self.reset()

    def reset(self):
        self.enable, self.recovery = 0, 1
        self.first_tile, self.count_log2, self.index = self.tile_id, 0, 0
        self.probe_timeout = self.unblock_timeout = 0
        self.tile_valid = [0] * CACHING_TILES
        self.tile_number = [0] * CACHING_TILES
        self.err_irq_enable = 0
        self.incarnation = 0
        self.irq_enable = 0
        self.counters = {name: {0} for name in COUNTER_NAMES}
        self.status = 0
        self.err_count = [{0} for _ in range(CLASSES)]
        self.capture = [{(0, 0, 0)} for _ in range(CLASSES)]  # (addr, tile, domain)
        self.first_valid = 0
        self.first_class = {0}

    # READS
    def interrupt(self):
        return int(self.status & self.err_irq_enable != 0)

    def irq(self):
        return self.interrupt() & self.irq_enable

    def read_options(self, name, init_done=1, idle=0):
        """Every value a read may return now."""
        if name.startswith("COUNT_"):
            return self.counters[name[6:].lower()]
        if name.startswith("CACHING_TILE"):
            entry = int(name[12:])
            return {self.tile_valid[entry] << 31 | self.tile_number[entry]}
        for prefix in ("ERR_COUNT", "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_SOURCE"):
            if name.startswith(prefix) and name[len(prefix):].isdigit():
                cls = int(name[len(prefix):])
                if prefix == "ERR_COUNT":
                    return self.err_count[cls]
                if prefix == "ERR_ADDR_LO":
                    return {addr & 0xFFFF_FFFF for addr, _, _ in self.capture[cls]}
                if prefix == "ERR_ADDR_HI":
                    return {addr >> 32 for addr, _, _ in self.capture[cls]}
                return {tile << 4 | domain for _, tile, domain in self.capture[cls]}
        value = {
            "ID": ID_VALUE,
            "TILE": self.tile_id,
            "STATUS": init_done | idle << 1,
            "HOME_SIZES": ENTRIES | SETS_LOG2 << 8 | WAYS << 12 | CACHING_TILES << 16,
            "HOME_CONTROL": self.enable | self.recovery << 1,
            "HOME_GEOMETRY": self.first_tile | self.count_log2 << 8 | self.index << 16,
            "PROBE_TIMEOUT": self.probe_timeout,
            "UNBLOCK_TIMEOUT": self.unblock_timeout,
            "ERR_STATUS": self.status,
            "ERR_IRQ_ENABLE": self.err_irq_enable,
            "INCARNATION": self.incarnation,
            "IRQ_STATUS": self.interrupt(),
            "IRQ_ENABLE": self.irq_enable,
        }.get(name)
        if name == "ERR_FIRST_CLASS":
            if not self.first_valid:
                return {cls for cls in range(16)}
            return {1 << 31 | cls for cls in self.first_class}
        return {value}

    def seen(self, name, value):
        """Narrow the model to the value a read returned."""
        if name.startswith("COUNT_"):
            self.counters[name[6:].lower()] = {value}
        for prefix, pick in (("ERR_COUNT", None), ("ERR_ADDR_LO", lambda c: c[0] & 0xFFFF_FFFF),
                             ("ERR_ADDR_HI", lambda c: c[0] >> 32), ("ERR_SOURCE", lambda c: c[1] << 4 | c[2])):
            if name.startswith(prefix) and name[len(prefix):].isdigit():
                cls = int(name[len(prefix):])
                if pick is None:
                    self.err_count[cls] = {value}
                else:
                    self.capture[cls] = {capture for capture in self.capture[cls] if pick(capture) == value}
        if name == "ERR_FIRST_CLASS" and self.first_valid:
            self.first_class = {value & 0xF}

    # WRITES
    def refused(self, name, merged):
        if name.startswith("CACHING_TILE"):
            entry = int(name[12:])
            if self.tile_valid[entry] and not self.recovery:
                return True
            tile, valid = merged & 0x7F, merged >> 31 & 1
            return bool(valid) and any(self.tile_valid[other] and self.tile_number[other] == tile
                                       for other in range(CACHING_TILES) if other != entry)
        if name == "HOME_CONTROL":
            enable, recovery = merged & 1, self.recovery & (merged >> 1)
            return bool(enable and not recovery and (self.probe_timeout == 0 or self.unblock_timeout == 0))
        if name == "HOME_GEOMETRY":
            first, count, index = merged & 0x7F, merged >> 8 & 3, merged >> 16 & 7
            return bool(self.enable or index >= 1 << count or (first + index) % 128 != self.tile_id)
        if name in ("PROBE_TIMEOUT", "UNBLOCK_TIMEOUT"):
            return bool(self.enable and not self.recovery and merged == 0)
        return False

    def write_error(self, addr, data, strb):
        name = NAME.get(addr)
        if name is None or name in READ_ONLY:
            return True
        current = max(self.read_options(name))  # every writable register has one value
        mask = strobe_mask(strb)
        return self.refused(name, (current & ~mask) | (data & mask))

    def step(self, write=None, counts=(), reports=()):
        """One clock edge: an APB write that completes (addr, data, strb) or None, events and reports."""
        count_clear = set()
        err_count_clear = set()
        status_clear = 0
        if write is not None and not self.write_error(*write):
            addr, data, strb = write
            name = NAME[addr]
            mask = strobe_mask(strb)
            merged = (max(self.read_options(name)) & ~mask) | (data & mask)
            if name.startswith("COUNT_") and strb:
                count_clear.add(name[6:].lower())
            elif name.startswith("ERR_COUNT") and strb:
                err_count_clear.add(int(name[9:]))
            elif name == "ERR_STATUS":
                status_clear = data & mask & 0xFFF
            elif name == "HOME_CONTROL":
                self.enable, self.recovery = merged & 1, self.recovery & (merged >> 1)
            elif name == "HOME_GEOMETRY":
                self.first_tile, self.count_log2, self.index = merged & 0x7F, merged >> 8 & 3, merged >> 16 & 7
            elif name == "PROBE_TIMEOUT":
                self.probe_timeout = merged
            elif name == "UNBLOCK_TIMEOUT":
                self.unblock_timeout = merged
            elif name.startswith("CACHING_TILE"):
                entry = int(name[12:])
                self.tile_valid[entry], self.tile_number[entry] = merged >> 31 & 1, merged & 0x7F
            elif name == "ERR_IRQ_ENABLE":
                self.err_irq_enable = merged & 0xFFF
            elif name == "INCARNATION":
                self.incarnation = merged & 0xFF
            elif name == "IRQ_ENABLE":
                self.irq_enable = merged & 1

        # Counters: an event in the cycle of a clear may land before or after it.
        for name in COUNTER_NAMES:
            event = name in counts
            if name in count_clear:
                self.counters[name] = {0, 1} if event else {0}
            elif event:
                self.counters[name] = {min(value + 1, COUNT_MAX) for value in self.counters[name]}

        # Error log
        known = [report for report in reports if report[0] < CLASSES]
        remaining = self.status & ~status_clear
        for cls in range(CLASSES):
            hits = [report[1:] for report in known if report[0] == cls]
            if cls in err_count_clear:
                self.err_count[cls] = {min(len(hits), ERR_COUNT_MAX), 0} if hits else {0}
            elif hits:
                self.err_count[cls] = {min(value + len(hits), ERR_COUNT_MAX) for value in self.err_count[cls]}
            if hits and not remaining >> cls & 1:
                self.capture[cls] = set(hits)
        if remaining == 0:
            self.first_valid = int(bool(known))
            self.first_class = {report[0] for report in known} or {0}
        self.status = remaining | sum(1 << cls for cls in {report[0] for report in known})
