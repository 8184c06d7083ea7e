from dv.model.home_messages import LINE_BYTES

ANY = object()  # a value lost on purpose: any byte is accepted


class CoherenceError(AssertionError):
    pass


class Write:
    def __init__(self, value, start, end, definite=True):
        self.value = value
        self.start = start
        self.end = end  # None while it may still take effect
        self.definite = definite  # False: a failed write that may or may not have landed


class Scoreboard:
    """End-to-end checks over the agents.

    - One writer or many readers: after every state change of an agent, a line is held E or M by at most
      one tile and then by no other.
    - Every load returns the last value written: each byte keeps the values that could be current, given
      the stores of the tiles that hold it M (instant) and the DMA WRITEs in flight (any instant between
      their send and their ACK), and every load and RDATA must return one of them.
    - Every acknowledged byte lands once: each request gets exactly one reply, and ACK lengths add up to
      the lengths of the WRITEs acknowledged.

    forget(addr, nbytes) lets bytes take any value, for data that a test loses on purpose (a reset tile's
    MODIFIED line, an injected DRAM write error).
    """

    def __init__(self, initial=0):
        self.initial = initial  # value of a byte never written (None: any)
        self.time = 0
        self.bytes = {}  # addr -> list of Write
        self.states = {}  # line -> {tile: state}
        self.reads = {}  # key -> (addr, allowed sets per byte)
        self.dma_writes = {}  # key -> (addr, data, Write list)
        self.acked_bytes = 0
        self.written_bytes = 0
        self.errors = []

    def fail(self, text):
        self.errors.append(text)
        raise CoherenceError(text)

    def _tick(self):
        self.time += 1
        return self.time

    # STATES

    def set_state(self, tile, line, state):
        """state: "I", "S", "E" or "M"."""
        holders = self.states.setdefault(line, {})
        if state == "I":
            holders.pop(tile, None)
        else:
            holders[tile] = state
        writers = [other for other, held in holders.items() if held in ("E", "M")]
        if writers and len(holders) > 1:
            self.fail(f"line {line:#x}: {writers} hold it {'/'.join(holders[w] for w in writers)} while "
                      f"{sorted(holders)} hold it ({holders})")

    def holders(self, line):
        return dict(self.states.get(line, {}))

    # VALUES

    def _candidates(self, addr):
        writes = self.bytes.get(addr, [])
        values = set()
        overwritten = False
        for write in writes:
            if write.definite and write.end is not None:
                overwritten = True
        if not overwritten:
            values.add(ANY if self.initial is None else self.initial)
        for write in writes:
            dominated = write.end is not None and any(
                later.definite and later.end is not None and later.start > write.end for later in writes)
            if not dominated:
                values.add(write.value)
        return values

    def _record(self, addr, write):
        writes = self.bytes.setdefault(addr, [])
        writes.append(write)
        for key, (start, allowed) in self.reads.items():
            offset = addr - start
            if 0 <= offset < len(allowed):
                allowed[offset].add(write.value)
        # keep the list short: drop writes that can never be current again
        if len(writes) > 8:
            keep = []
            for item in writes:
                dominated = item.end is not None and any(
                    later.definite and later.end is not None and later.start > item.end for later in writes)
                if not dominated:
                    keep.append(item)
            self.bytes[addr] = keep

    def store(self, tile, addr, data):
        """A store that took effect at a tile holding the line M."""
        line = addr & ~(LINE_BYTES - 1)
        if self.states.get(line, {}).get(tile) != "M":
            self.fail(f"tile {tile} stored to {addr:#x} without holding the line M")
        now = self._tick()
        for offset, value in enumerate(data):
            self._record(addr + offset, Write(value, now, now))

    def check_load(self, tile, addr, data, what="load"):
        """Bytes a tile reads now (a hit, or a fill it installs); None entries are not checked."""
        for offset, value in enumerate(data):
            if value is None:
                continue
            allowed = self._candidates(addr + offset)
            if ANY not in allowed and value not in allowed:
                self.fail(f"tile {tile} {what} of {addr + offset:#x} returned {value:#04x}, the last value written "
                          f"is one of {sorted(v for v in allowed if v is not ANY)}")

    # DMA

    def dma_write_sent(self, key, addr, data):
        now = self._tick()
        writes = []
        for offset, value in enumerate(data):
            write = Write(value, now, None)
            self._record(addr + offset, write)
            writes.append(write)
        self.dma_writes[key] = (addr, bytes(data), writes)

    def dma_write_acked(self, key, ok, nbytes=None):
        """The ACK of a DMA WRITE (ok False: a failure ACK, after which its bytes may or may not have landed)."""
        now = self._tick()
        addr, data, writes = self.dma_writes.pop(key)
        if nbytes is not None and nbytes != len(data):
            self.fail(f"ACK of WRITE {addr:#x} credits {nbytes} bytes, the WRITE had {len(data)}")
        for write in writes:
            write.end = now
            write.definite = ok
        if ok:
            self.acked_bytes += len(data)
        self.written_bytes += len(data)

    def dma_read_sent(self, key, addr, nbytes):
        self._tick()
        self.reads[key] = (addr, [set(self._candidates(addr + offset)) for offset in range(nbytes)])

    def dma_read_returned(self, key, data, tile=None):
        """The bytes of an RDATA (None when it failed: nothing checked)."""
        addr, allowed = self.reads.pop(key)
        if data is None:
            return
        for offset, value in enumerate(data):
            if ANY not in allowed[offset] and value not in allowed[offset]:
                self.fail(f"RDATA of {addr + offset:#x} for tile {tile} returned {value:#04x}, expected one of "
                          f"{sorted(v for v in allowed[offset] if v is not ANY)}")

    def abandon(self, key):
        """A DMA request whose reply a reset may have lost: a WRITE stays in flight for good."""
        self.reads.pop(key, None)
        self.dma_writes.pop(key, None)

    def forget(self, addr, nbytes):
        now = self._tick()
        for offset in range(nbytes):
            self._record(addr + offset, Write(ANY, now, now))

    def check_idle(self):
        """Every DMA WRITE acknowledged and every READ answered."""
        problems = [f"WRITE {addr:#x} never acknowledged" for addr, _, _ in self.dma_writes.values()]
        problems += [f"READ {addr:#x} never answered" for addr, _ in self.reads.values()]
        if problems:
            self.fail("; ".join(problems))
