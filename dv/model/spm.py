from .link_tile import LinkTileModel
from .params import OKAY, ROW_BYTES, SLVERR, ST_SCRATCHPAD, TILE_BIT
from .tile import BeatResult, Line


class SpmTileModel(LinkTileModel):
    """The spm build: every line is a zeroed SCRATCHPAD line after the walk, and DRAM is a memory tile.

    DRAM beats are remote ops to the tile in MEMORY_TILE; dram holds the bytes that memory tile serves, kept
    apart from the responder's own store so that a lost write shows.
    """

    def __init__(self, tile_id=0, sets=512, release=None):
        super().__init__(tile_id, sets, release, spm=True)
        self.dram = {}

    def reset(self):
        super().reset()
        # the walk zeroes both rows of every line
        self.lines = {}

    def line(self, addr, way):
        key = (self.geometry.set_of(addr), way)
        if key not in self.lines:
            self.lines[key] = Line(ST_SCRATCHPAD, 0)
        return self.lines[key]

    # DRAM THROUGH THE MEMORY TILE

    @staticmethod
    def in_dram(addr):
        return not (addr >> TILE_BIT) & 1

    def read_beat(self, addr, nbytes, domain=0, privileged=False, log=True, size=None):
        if not self.in_dram(addr) or self._lookup(addr, False, domain, privileged, False) is None:
            return super().read_beat(addr, nbytes, domain, privileged, log, size)
        return BeatResult(OKAY, bytes(self.dram.get(addr + offset, 0) for offset in range(nbytes)))

    def write_beat(self, addr, data, strobes, domain=0, privileged=False, exclusive=False, size=None):
        if not self.in_dram(addr) or self._lookup(addr, True, domain, privileged, False) is None:
            return super().write_beat(addr, data, strobes, domain, privileged, exclusive, size)
        if exclusive or strobes == 0:
            return OKAY
        lanes = [lane for lane in range(ROW_BYTES) if strobes >> lane & 1]
        if lanes[-1] - lanes[0] + 1 != len(lanes):
            # a remote store whose strobes are not one run is refused and logged
            self._fault(addr, domain)
            return SLVERR
        row = addr - addr % ROW_BYTES
        for lane in lanes:
            self.dram[row + lane] = data[lane]
        return OKAY

    def preload(self, addr, data):
        for offset, value in enumerate(data):
            self.dram[addr + offset] = value

    def dram_bytes(self, addr, nbytes):
        return bytes(self.dram.get(addr + offset, 0) for offset in range(nbytes))

