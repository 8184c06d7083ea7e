from dataclasses import dataclass

FIXED = 0
INCR = 1
WRAP = 2

BUS_BYTES = 32


@dataclass(frozen=True)
class Beat:
    addr: int  # address of the first valid byte
    lane_lo: int
    lane_hi: int  # inclusive

    @property
    def nbytes(self):
        return self.lane_hi - self.lane_lo + 1

    @property
    def lane_mask(self):
        return ((1 << self.nbytes) - 1) << self.lane_lo


def beats(addr, length, size, burst):
    """Beats of a burst: address, lowest and highest byte lane."""
    count = length + 1
    nbytes = 1 << min(size, 5)
    aligned = addr - addr % nbytes
    total = nbytes * count
    wrap_low = addr - addr % total
    result = []
    current = addr
    for index in range(count):
        row_base = current - current % BUS_BYTES
        if index == 0:
            low = current - row_base
            high = aligned + nbytes - 1 - row_base
        else:
            low = current - row_base
            high = low + nbytes - 1
        result.append(Beat(current, low, high))
        if burst == FIXED:
            continue
        current = (current - current % nbytes) + nbytes
        if burst == WRAP and current == wrap_low + total:
            current = wrap_low
    return result

