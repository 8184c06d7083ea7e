from .params import ID_VALUE, NUM_ERR_CLASSES
from .tile import Region

ID = 0x000
TILE = 0x004
STATUS = 0x008
ART_INDEX = 0x010
ART_BASE_LO = 0x014
ART_BASE_HI = 0x018
ART_CONTROL = 0x01C
ART_COMMIT = 0x020
ART_ACTIVE_LO = 0x024
ART_ACTIVE_HI = 0x028
ART_ACTIVE_CTL = 0x02C
RECONF_CONTROL = 0x040
RECONF_STATUS = 0x044
MAINT_CONTROL = 0x050
MAINT_ADDR_LO = 0x054
MAINT_ADDR_HI = 0x058
MAINT_STATUS = 0x05C
SCRUB_CONTROL = 0x060
SCRUB_PROGRESS = 0x064
SCRUB_CORRECTED = 0x068
SCRUB_UNCORRECTED = 0x06C
ERR_STATUS = 0x080
ERR_IRQ_ENABLE = 0x084
ERR_FIRST_CLASS = 0x088
INCARNATION = 0x0C0
INC_TABLE_INDEX = 0x0C4
INC_TABLE_DATA = 0x0C8
REMOTE_TIMEOUT = 0x0CC
MEMORY_TILE = 0x0D0
IRQ_STATUS = 0x0E0
IRQ_ENABLE = 0x0E4
ERR_CLASS_BASE = 0x100
ERR_CLASS_STRIDE = 16

STATUS_INIT_DONE = 1 << 0
STATUS_RECONF_BUSY = 1 << 1
STATUS_SPM_BUILD = 1 << 2
STATUS_RECONF_PRESENT = 1 << 3
STATUS_MAINT_PRESENT = 1 << 4

SCRUB_ENABLE = 1 << 0
SCRUB_INTERVAL_LSB = 16
SCRUB_INTERVAL_RESET = 256

ART_COMMIT_DRAINING = 1 << 1

COMMAND_BUSY = 1 << 0
COMMAND_DONE = 1 << 1
COMMAND_REFUSED = 1 << 2
COMMAND_ABORTED = 1 << 3
RECONF_ABORT = 1 << 2

FIRST_CLASS_VALID = 1 << 31


def err_count(cls):
    return ERR_CLASS_BASE + ERR_CLASS_STRIDE * cls


def err_addr_lo(cls):
    return err_count(cls) + 4


def err_addr_hi(cls):
    return err_count(cls) + 8


def err_source(cls):
    return err_count(cls) + 12


def control_word(region):
    return (
        region.valid
        | region.kind << 1
        | region.size_log2 << 3
        | region.way << 9
        | region.owner << 13
        | region.local_read << 17
        | region.local_write << 18
        | region.remote_read << 19
        | region.remote_write << 20
    )


def region_from(base, control):
    return Region(
        valid=control & 1,
        kind=(control >> 1) & 3,
        size_log2=(control >> 3) & 0x3F,
        base=base,
        way=(control >> 9) & 0xF,
        owner=(control >> 13) & 0xF,
        local_read=(control >> 17) & 1,
        local_write=(control >> 18) & 1,
        remote_read=(control >> 19) & 1,
        remote_write=(control >> 20) & 1,
    )


class Registers:
    def __init__(self, tile):
        self.tile = tile
        self.reset()

    def reset(self):
        self.art_index = 0
        self.reconf_status = 0
        self.maint_status = 0
        self.maint_control = 0
        self.reconf_control = 0
        # A walk the testbench holds (a line it meets stays refused) waits here until finish_walk or an abort
        self.hold_walks = False
        self.held_walk = None
        self.maint_addr_lo = 0
        self.maint_addr_hi = 0
        self.err_irq_enable = 0
        self.incarnation = 0
        self.inc_index = 0
        self.inc_table = [0] * 128
        self.remote_timeout = 0
        self.memory_tile = 0
        self.irq_enable = 0
        self.scrub_control = SCRUB_INTERVAL_RESET << SCRUB_INTERVAL_LSB
        # What the scrubber finds depends on idle cycles; a test that enables it reads these unchecked.
        self.scrub_progress = 0
        self.scrub_corrected = 0
        self.scrub_uncorrected = 0

    @property
    def errors(self):
        return self.tile.errors

    def _shadow(self):
        return self.tile.regions.shadow[self.art_index]

    def _set_shadow(self, **fields):
        current = self._shadow()
        values = {name: getattr(current, name) for name in current.__dataclass_fields__}
        values.update(fields)
        self.tile.regions.shadow[self.art_index] = Region(**values)

    def irq(self):
        return int(bool(self.irq_status() & self.irq_enable))

    def irq_status(self):
        return int(bool(self.errors.status & self.err_irq_enable))

    def read(self, offset):
        """(data, pslverr)."""
        tile = self.tile
        shadow = self._shadow()
        active = tile.regions.active[self.art_index]
        release = tile.release
        simple = {
            ID: ID_VALUE,
            TILE: tile.tile_id,
            STATUS: STATUS_INIT_DONE
            | (STATUS_SPM_BUILD if tile.spm else 0)
            | (STATUS_RECONF_BUSY if self.reconf_status & COMMAND_BUSY else 0)
            | (STATUS_RECONF_PRESENT if release.reconfig and not tile.spm else 0)
            | (STATUS_MAINT_PRESENT if release.miss and not tile.spm else 0),
            ART_INDEX: self.art_index,
            ART_BASE_LO: shadow.base & 0xFFFFFC00,
            ART_BASE_HI: (shadow.base >> 32) & 0xFF,
            ART_CONTROL: control_word(shadow),
            ART_COMMIT: 0,
            ART_ACTIVE_LO: active.base & 0xFFFFFC00,
            ART_ACTIVE_HI: (active.base >> 32) & 0xFF,
            ART_ACTIVE_CTL: control_word(active),
            RECONF_CONTROL: self._reconf_control_read(),
            RECONF_STATUS: self.reconf_status,
            MAINT_CONTROL: self.maint_control & ~1,
            MAINT_ADDR_LO: self.maint_addr_lo,
            MAINT_ADDR_HI: self.maint_addr_hi,
            MAINT_STATUS: self.maint_status,
            SCRUB_CONTROL: self.scrub_control,
            SCRUB_PROGRESS: self.scrub_progress,
            SCRUB_CORRECTED: self.scrub_corrected,
            SCRUB_UNCORRECTED: self.scrub_uncorrected,
            ERR_STATUS: self.errors.status,
            ERR_IRQ_ENABLE: self.err_irq_enable,
            ERR_FIRST_CLASS: 0
            if self.errors.first_class is None
            else FIRST_CLASS_VALID | self.errors.first_class,
            INCARNATION: self.incarnation,
            INC_TABLE_INDEX: self.inc_index,
            INC_TABLE_DATA: self.inc_table[self.inc_index],
            REMOTE_TIMEOUT: self.remote_timeout,
            MEMORY_TILE: self.memory_tile,
            IRQ_STATUS: self.irq_status(),
            IRQ_ENABLE: self.irq_enable,
        }
        if offset in simple:
            return simple[offset], 0
        cls, field = divmod(offset - ERR_CLASS_BASE, ERR_CLASS_STRIDE)
        if offset >= ERR_CLASS_BASE and cls < NUM_ERR_CLASSES and field % 4 == 0:
            first = self.errors.first[cls]
            if field == 0:
                return self.errors.count[cls], 0
            if first is None:
                return 0, 0
            if field == 4:
                return first.addr & 0xFFFFFFFF, 0
            if field == 8:
                return (first.addr >> 32) & 0xFF, 0
            return first.source, 0
        return 0, 1

    def _reconf_control_read(self):
        # START reads 0; TO_CACHE and INDEX keep what was written
        return self.reconf_control & ~1

    # Bits whose value depends on the timing of accesses in flight, read but never compared
    UNPREDICTED = {ART_COMMIT: ART_COMMIT_DRAINING}

    READ_ONLY = (
        ID,
        TILE,
        STATUS,
        ART_ACTIVE_LO,
        ART_ACTIVE_HI,
        ART_ACTIVE_CTL,
        RECONF_STATUS,
        MAINT_STATUS,
        SCRUB_PROGRESS,
        IRQ_STATUS,
        ERR_FIRST_CLASS,
    )

    def write(self, offset, value, strobes=0xF):
        """pslverr of a write; bytes whose strobe is clear keep their value."""
        tile = self.tile
        bytemask = sum(0xFF << (8 * lane) for lane in range(4) if strobes >> lane & 1)
        current, error = self.read(offset)
        if error or offset in self.READ_ONLY:
            return 1
        if offset >= ERR_CLASS_BASE:
            cls, field = divmod(offset - ERR_CLASS_BASE, ERR_CLASS_STRIDE)
            if field != 0:
                return 1
            self.errors.count[cls] = 0
            return 0
        merged = (current & ~bytemask) | (value & bytemask)
        if offset == ART_INDEX:
            self.art_index = merged & 0x3F
        elif offset == ART_BASE_LO:
            base = self._shadow().base
            self._set_shadow(base=(base & ~0xFFFFFFFF) | (merged & 0xFFFFFC00))
        elif offset == ART_BASE_HI:
            base = self._shadow().base
            self._set_shadow(base=(base & 0xFFFFFFFF) | ((merged & 0xFF) << 32))
        elif offset == ART_CONTROL:
            self.tile.regions.shadow[self.art_index] = region_from(self._shadow().base, merged)
        elif offset == ART_COMMIT:
            if merged & 1:
                tile.commit(self.art_index)
        elif offset == RECONF_CONTROL:
            self.reconf_control = merged & 0x3F03
            if merged & 1:
                self._start_reconfig(merged)
            elif merged & RECONF_ABORT:
                self._abort_reconfig()
        elif offset == MAINT_CONTROL:
            self.maint_control = merged & 0xF0F
            if merged & 1:
                self._start_maintenance(merged)
        elif offset == MAINT_ADDR_LO:
            self.maint_addr_lo = merged
        elif offset == MAINT_ADDR_HI:
            self.maint_addr_hi = merged & 0xFF
        elif offset == ERR_STATUS:
            self.errors.clear(value & bytemask)
        elif offset == ERR_IRQ_ENABLE:
            self.err_irq_enable = merged & 0xFFF
        elif offset == INCARNATION:
            self.incarnation = merged & 0xFF
        elif offset == INC_TABLE_INDEX:
            self.inc_index = merged & 0x7F
        elif offset == INC_TABLE_DATA:
            self.inc_table[self.inc_index] = merged & 0xFF
        elif offset == REMOTE_TIMEOUT:
            self.remote_timeout = merged
        elif offset == MEMORY_TILE:
            self.memory_tile = merged & 0x7F
        elif offset == IRQ_ENABLE:
            self.irq_enable = merged & 1
        elif offset == SCRUB_CONTROL:
            self.scrub_control = merged & 0xFFFF0001
        elif offset == SCRUB_CORRECTED:
            self.scrub_corrected = 0
        elif offset == SCRUB_UNCORRECTED:
            self.scrub_uncorrected = 0
        return 0

    def _start_reconfig(self, value):
        if self.reconf_status & COMMAND_BUSY:
            self.reconf_status = COMMAND_BUSY | COMMAND_REFUSED
            return
        tile = self.tile
        index = (value >> 8) & 0x3F
        if not tile.release.reconfig or tile.spm:
            self.reconf_status = COMMAND_REFUSED
            return
        unlock = (value >> 1) & 1
        # a lock is checked against the shadow entry, an unlock against the active one
        entry = tile.regions.active[index] if unlock else tile.regions.shadow[index]
        if not (entry.valid and entry.kind == 1 and entry.way != 0 and tile.scratchpad_entry_legal(entry)):
            self.reconf_status = COMMAND_REFUSED
            return
        # drains match the entry of the last unlock only until the next walk starts
        tile.unlocked = Region()
        if self.hold_walks:
            # an unlock removes its entry before the walk, a lock commits only at its end
            if unlock:
                tile.remove_entry(index)
            self.held_walk = (index, unlock, entry)
            self.reconf_status = COMMAND_BUSY
            return
        if unlock:
            tile.unlock_region(index)
        else:
            tile.lock_region(index)
        self.reconf_status = COMMAND_DONE

    def finish_walk(self):
        """The held walk runs to its end once the line that refused it lets it pass."""
        index, unlock, entry = self.held_walk
        self.held_walk = None
        tile = self.tile
        if unlock:
            tile.unlock_lines(entry)
        else:
            # the walk writes the entry it checked back into the shadow and commits it
            tile.regions.shadow[index] = entry
            tile.lock_region(index)
        # DONE beside the REFUSED of a start refused meanwhile
        self.reconf_status = (self.reconf_status & COMMAND_REFUSED) | COMMAND_DONE

    def _abort_reconfig(self):
        """An abort ends a held walk with nothing committed. Lines the walk reached before the abort are not
        modelled, so a test that aborts keeps them as the walk would leave them."""
        if self.held_walk is None:
            return
        self.held_walk = None
        # BUSY falls with ABORTED set and DONE clear; the abort leaves REFUSED of a start refused meanwhile
        self.reconf_status = (self.reconf_status & COMMAND_REFUSED) | COMMAND_ABORTED

    def _start_maintenance(self, value):
        if self.maint_status & COMMAND_BUSY:
            self.maint_status = COMMAND_BUSY | COMMAND_REFUSED
            return
        if not self.tile.release.miss or self.tile.spm:
            self.maint_status = COMMAND_REFUSED
            return
        raise NotImplementedError("maintenance comes with the miss unit")
