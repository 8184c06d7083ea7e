import logging

from cocotbext.apb import ApbBus, ApbMaster

# REGISTER MAP
ID = 0x000
TILE = 0x004
STATUS = 0x008
HOME_SIZES = 0x00C
HOME_CONTROL = 0x010
HOME_GEOMETRY = 0x014
PROBE_TIMEOUT = 0x020
UNBLOCK_TIMEOUT = 0x024
CACHING_TILE_BASE = 0x040
ERR_STATUS = 0x080
ERR_IRQ_ENABLE = 0x084
ERR_FIRST_CLASS = 0x088
COUNT_GETS = 0x090
COUNT_GETM = 0x094
COUNT_PUTM = 0x098
COUNT_PUTM_STALE = 0x09C
COUNT_PROBES = 0x0A0
COUNT_EVICTIONS = 0x0A4
COUNT_READS = 0x0A8
COUNT_WRITES = 0x0AC
INCARNATION = 0x0C0
IRQ_STATUS = 0x0E0
IRQ_ENABLE = 0x0E4
ERR_CLASS_BASE = 0x100

ID_VALUE = 0x5C4E0200
STATUS_INIT_DONE = 1 << 0
STATUS_IDLE = 1 << 1
CONTROL_ENABLE = 1 << 0
CONTROL_RECOVERY = 1 << 1
TILE_VALID = 1 << 31
ERR_CLASSES = 12
CACHING_TILES = 16

COUNTERS = {
    COUNT_GETS: "COUNT_GETS",
    COUNT_GETM: "COUNT_GETM",
    COUNT_PUTM: "COUNT_PUTM",
    COUNT_PUTM_STALE: "COUNT_PUTM_STALE",
    COUNT_PROBES: "COUNT_PROBES",
    COUNT_EVICTIONS: "COUNT_EVICTIONS",
    COUNT_READS: "COUNT_READS",
    COUNT_WRITES: "COUNT_WRITES",
}


def caching_tile(index):
    return CACHING_TILE_BASE + 4 * index


def err_count(cls):
    return ERR_CLASS_BASE + 16 * cls


def err_addr_lo(cls):
    return ERR_CLASS_BASE + 16 * cls + 4


def err_addr_hi(cls):
    return ERR_CLASS_BASE + 16 * cls + 8


def err_source(cls):
    return ERR_CLASS_BASE + 16 * cls + 12


def home_sizes(sets):
    return 32 | (sets.bit_length() - 1) << 8 | 8 << 12 | CACHING_TILES << 16


def geometry(first_tile, count_log2, index):
    return first_tile | count_log2 << 8 | index << 16


# ACCESS RULES
# offset -> (name, writable bits, read-only); a register not named here is not listed

READ_WRITE = {
    HOME_CONTROL: 0x3,
    HOME_GEOMETRY: 0x7037F,
    PROBE_TIMEOUT: 0xFFFFFFFF,
    UNBLOCK_TIMEOUT: 0xFFFFFFFF,
    ERR_STATUS: 0xFFF,
    ERR_IRQ_ENABLE: 0xFFF,
    INCARNATION: 0xFF,
    IRQ_ENABLE: 0x1,
    **{offset: 0xFFFFFFFF for offset in COUNTERS},
    **{caching_tile(index): TILE_VALID | 0x7F for index in range(CACHING_TILES)},
    **{err_count(cls): 0xFFFF for cls in range(ERR_CLASSES)},
}
READ_ONLY = {ID, TILE, STATUS, HOME_SIZES, ERR_FIRST_CLASS, IRQ_STATUS}
READ_ONLY |= {err_addr_lo(cls) for cls in range(ERR_CLASSES)}
READ_ONLY |= {err_addr_hi(cls) for cls in range(ERR_CLASSES)}
READ_ONLY |= {err_source(cls) for cls in range(ERR_CLASSES)}

# registers whose writes the home model decides, by its names
MODEL_NAMES = {
    HOME_CONTROL: "HOME_CONTROL",
    HOME_GEOMETRY: "HOME_GEOMETRY",
    PROBE_TIMEOUT: "PROBE_TIMEOUT",
    UNBLOCK_TIMEOUT: "UNBLOCK_TIMEOUT",
    INCARNATION: "INCARNATION",
}


def listed(offset):
    return offset % 4 == 0 and (offset in READ_WRITE or offset in READ_ONLY)


def merge(old, value, strobes):
    mask = 0
    for lane in range(4):
        if strobes >> lane & 1:
            mask |= 0xFF << 8 * lane
    return (old & ~mask) | (value & mask)


class RegisterFile:
    """Values of the registers that traffic does not change, from the memory tile interface, Registers."""

    def __init__(self, tile, sets):
        self.tile = tile
        self.sets = sets
        self.reset()

    def reset(self):
        self.values = {offset: 0 for offset in READ_WRITE}
        self.values[HOME_CONTROL] = CONTROL_RECOVERY
        self.values[HOME_GEOMETRY] = geometry(self.tile, 0, 0)

    def fixed(self, offset):
        """Reset or constant value of a register whose value only APB writes change, else None."""
        if offset == ID:
            return ID_VALUE
        if offset == TILE:
            return self.tile
        if offset == HOME_SIZES:
            return home_sizes(self.sets)
        if offset in (HOME_CONTROL, HOME_GEOMETRY, PROBE_TIMEOUT, UNBLOCK_TIMEOUT, ERR_IRQ_ENABLE, INCARNATION,
                      IRQ_ENABLE) or CACHING_TILE_BASE <= offset < CACHING_TILE_BASE + 4 * CACHING_TILES:
            return self.values[offset]
        return None

    def written(self, offset, value):
        """The stored value after an accepted write of the already merged value."""
        old = self.values.get(offset, 0)
        if offset == HOME_CONTROL:
            # RECOVERY is cleared by writing 0 and never set by a write
            return (value & CONTROL_ENABLE) | (old & value & CONTROL_RECOVERY)
        return value & READ_WRITE[offset]

    def valid_tiles(self):
        tiles = {}
        for index in range(CACHING_TILES):
            word = self.values[caching_tile(index)]
            if word & TILE_VALID:
                tiles[index] = word & 0x7F
        return tiles

    def table_write_allowed(self, index, value):
        old = self.values[caching_tile(index)]
        recovery = self.values[HOME_CONTROL] & CONTROL_RECOVERY
        if old & TILE_VALID and not recovery:
            return False
        if value & TILE_VALID:
            others = {tile for other, tile in self.valid_tiles().items() if other != index}
            if value & 0x7F in others:
                return False
        return True


class RegisterAgent:
    """APB4 accesses through cocotbext-apb, each checked for PSLVERR against the rules and the model."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk_i, timeout_max=40000)
        self.master.log.setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.file = RegisterFile(env.tile, env.sets)
        self.log = logging.getLogger("cocotb.tb.apb")
        self.refused = 0

    def expected_error(self, offset, value=0, strobes=0xF, write=False):
        if not listed(offset):
            return True
        if not write:
            return False
        if offset in READ_ONLY:
            return True
        merged = merge(self.file.values[offset], value, strobes)
        if offset in MODEL_NAMES:
            return not self.env.model.register_write_allowed(MODEL_NAMES[offset], merged)
        if CACHING_TILE_BASE <= offset < CACHING_TILE_BASE + 4 * CACHING_TILES:
            index = (offset - CACHING_TILE_BASE) // 4
            allowed = self.file.table_write_allowed(index, merged)
            model = self.env.model.register_write_allowed("CACHING_TILE", merged, index)
            assert model == allowed, f"model and register rules disagree on CACHING_TILE({index}) = {merged:#x}"
            return not allowed
        return False

    async def read(self, offset, expect=None, mask=0xFFFFFFFF):
        """Read a register; PSLVERR as the rules say, and the value against expect (or the fixed value)."""
        error = self.expected_error(offset)
        value = await self.master.read(offset, error_expected=error)
        value = int.from_bytes(value, "little")
        if expect is None and not error:
            expect = self.file.fixed(offset)
        self.log.info("APB read %#05x = %#010x%s", offset, value, " PSLVERR" if error else "")
        if expect is not None and not error and value & mask != expect & mask:
            raise AssertionError(f"APB read {offset:#05x}: {value:#010x}, expected {expect:#010x}")
        return value

    async def write(self, offset, value, strobes=0xF):
        """Write a register; returns False when it was refused (PSLVERR), which the rules must predict."""
        error = self.expected_error(offset, value, strobes, write=True)
        self.log.info("APB write %#05x = %#010x strobes %#x%s", offset, value, strobes, " PSLVERR" if error else "")
        await self.master.write(offset, value, strb=strobes, error_expected=error)
        if error:
            self.refused += 1
            return False
        merged = merge(self.file.values.get(offset, 0), value, strobes)
        cycle = self.env.cycle
        if offset in MODEL_NAMES:
            self.env.model.write_register(MODEL_NAMES[offset], merged, cycle=cycle)
        elif CACHING_TILE_BASE <= offset < CACHING_TILE_BASE + 4 * CACHING_TILES:
            self.env.model.write_register("CACHING_TILE", merged, (offset - CACHING_TILE_BASE) // 4, cycle=cycle)
        if offset in READ_WRITE:
            self.file.values[offset] = self.file.written(offset, merged)
        if offset == ERR_STATUS:
            self.env.log_clears.append((cycle, ("status", merged & 0xFFF)))
        elif ERR_CLASS_BASE <= offset < ERR_CLASS_BASE + 16 * ERR_CLASSES and offset % 16 == 0:
            self.env.log_clears.append((cycle, ("count", (offset - ERR_CLASS_BASE) // 16)))
        elif offset in COUNTERS:
            self.env.counter_base[COUNTERS[offset]] = self.env.model.counters()[COUNTERS[offset]]
        return True
