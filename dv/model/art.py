"""Region table reference model: shadow entries, atomic commit, lowest-index lookup."""

from dataclasses import dataclass, replace

PADDR_W = 40
NUM_REGIONS = 64
REGION_MIN_LOG2 = 10
BASE_W = PADDR_W - REGION_MIN_LOG2
REGION_W = 51
INDEX_W = 6

KIND_CACHEABLE = 0
KIND_SCRATCHPAD = 1
KIND_NONCACHEABLE = 2
KIND_RESERVED = 3


@dataclass(frozen=True)
class Region:
    valid: int = 0
    kind: int = 0
    size_log2: int = 0
    base: int = 0  # address bits 39:10
    way: int = 0
    owner: int = 0
    local_read: int = 0
    local_write: int = 0
    remote_read: int = 0
    remote_write: int = 0

    # Packed region_t, valid in the most significant bit
    FIELDS = (
        ("valid", 1),
        ("kind", 2),
        ("size_log2", 6),
        ("base", BASE_W),
        ("way", 4),
        ("owner", 4),
        ("local_read", 1),
        ("local_write", 1),
        ("remote_read", 1),
        ("remote_write", 1),
    )

    def pack(self):
        value = 0
        for name, width in self.FIELDS:
            value = (value << width) | (getattr(self, name) & ((1 << width) - 1))
        return value

    @classmethod
    def unpack(cls, value):
        fields = {}
        for name, width in reversed(cls.FIELDS):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return cls(**fields)

    def covers(self, addr):
        """Address bits at and above the region size equal the base."""
        if not self.valid:
            return False
        shift = max(self.size_log2, REGION_MIN_LOG2)
        return (addr >> shift) == ((self.base << REGION_MIN_LOG2) >> shift)


def pack_hit(hit, index, region):
    return (hit << (INDEX_W + REGION_W)) | (index << REGION_W) | region.pack()


class RegionTable:
    def __init__(self, entries=NUM_REGIONS):
        self.entries = entries
        self.reset()

    def reset(self):
        self.shadow = [Region() for _ in range(self.entries)]
        self.active = [Region() for _ in range(self.entries)]

    def step(self, shadow_write=None, commit=None):
        """One clock edge: commit copies the shadow as it was before this edge's shadow write."""
        if commit is not None:
            self.active[commit] = self.shadow[commit]
        if shadow_write is not None:
            index, region = shadow_write
            self.shadow[index] = region

    def lookup(self, addr):
        """(hit, index, region) of the lowest matching active entry."""
        for index, region in enumerate(self.active):
            if region.covers(addr):
                return 1, index, region
        return 0, 0, Region()

    def lookup_packed(self, addr):
        """Lookup result as the table port returns it: the base as matched, zero below the size."""
        hit, index, region = self.lookup(addr)
        if hit:
            shift = min(max(region.size_log2, REGION_MIN_LOG2), PADDR_W)
            region = replace(region, base=((addr >> shift) << shift) >> REGION_MIN_LOG2)
        return pack_hit(hit, index, region)
