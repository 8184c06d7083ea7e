import random
from collections import deque

OKAY = 0
SLVERR = 2
BEAT_BYTES = 32
LINE_BYTES = 64


class Burst:
    def __init__(self, write, ident, addr, beats, cycle):
        self.write = write
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.cycle = cycle
        self.data = []  # write beats as (bytes, strobe)
        self.due = None
        self.sent = 0  # read beats offered and taken
        self.responses = None

    @property
    def lines(self):
        return [self.addr + LINE_BYTES * k for k in range(self.beats // 2)]


class AxiMemory:
    """Behaviour of the DRAM behind the memory tile's AXI4 port, for a cocotb driver to call each cycle.

    Each burst answers latency cycles after its address (a write after its address and last data beat).
    Bursts of different IDs answer out of order, and read beats of different IDs may interleave. Errors are
    injected per line: a read burst that covers an armed line answers SLVERR on that line's beats, and a
    write burst that covers one answers SLVERR and writes nothing, so DRAM keeps its older data, as the
    coherence specification's Errors table needs.
    """

    def __init__(self, latency=150, seed=1, reorder=True, interleave=True, jitter=0):
        self.latency = latency
        self.rng = random.Random(seed)
        self.reorder = reorder
        self.interleave = interleave
        self.jitter = jitter
        self.store = {}
        self.reads = []  # bursts waiting for or sending their beats
        self.writes = deque()  # bursts waiting for their data, in address order
        self.early_beats = deque()  # W beats ahead of their address
        self.responses = []  # write bursts waiting to answer
        self.read_errors = {}  # line -> count
        self.write_errors = {}
        self.current_read = None
        self.offered_read = None
        self.offered_write = None
        self.log = []  # (write, addr, beats, responses) of each finished burst

    # BACKDOOR

    def read(self, addr, nbytes):
        return bytes(self.store.get(addr + offset, 0) for offset in range(nbytes))

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self.store[addr + offset] = value

    # ERROR INJECTION

    def inject_read_error(self, line, count=1):
        """The next count read bursts that cover line answer SLVERR on its two beats."""
        self.read_errors[line] = self.read_errors.get(line, 0) + count

    def inject_write_error(self, line, count=1):
        """The next count write bursts that cover line answer SLVERR and write nothing."""
        self.write_errors[line] = self.write_errors.get(line, 0) + count

    @staticmethod
    def _armed(table, line):
        if table.get(line, 0) > 0:
            table[line] -= 1
            return True
        return False

    def _delay(self):
        return self.latency + (self.rng.randint(0, self.jitter) if self.jitter else 0)

    # CHANNELS

    def address_read(self, ident, addr, length, cycle):
        """AR handshake (length is ARLEN)."""
        burst = Burst(False, ident, addr, length + 1, cycle)
        burst.due = cycle + self._delay()
        self.reads.append(burst)

    def address_write(self, ident, addr, length, cycle):
        """AW handshake (length is AWLEN)."""
        burst = Burst(True, ident, addr, length + 1, cycle)
        self.writes.append(burst)
        while self.early_beats and len(burst.data) < burst.beats:
            self._take_beat(burst, *self.early_beats.popleft())

    def write_beat(self, data, strobe, last, cycle):
        """W handshake: data as an int or 32 bytes, strobe as a 32-bit mask. Beats may come before their
        address; they are matched to addresses in order."""
        if isinstance(data, int):
            data = data.to_bytes(BEAT_BYTES, "little")
        burst = next((burst for burst in self.writes if len(burst.data) < burst.beats), None)
        if burst is None:
            self.early_beats.append((bytes(data), strobe, last, cycle))
            return
        self._take_beat(burst, bytes(data), strobe, last, cycle)

    def _take_beat(self, burst, data, strobe, last, cycle):
        burst.data.append((data, strobe))
        if bool(last) != (len(burst.data) == burst.beats):
            raise AssertionError(f"WLAST {last} on beat {len(burst.data)} of a {burst.beats}-beat burst "
                                 f"at {burst.addr:#x}")
        if len(burst.data) == burst.beats:
            self.writes.remove(burst)
            burst.due = max(cycle, burst.cycle) + self._delay()
            self.responses.append(burst)

    def _finish_write(self, burst):
        failed = any([self._armed(self.write_errors, line) for line in burst.lines])
        if not failed:
            for beat, (data, strobe) in enumerate(burst.data):
                for lane in range(BEAT_BYTES):
                    if strobe >> lane & 1:
                        self.store[burst.addr + beat * BEAT_BYTES + lane] = data[lane]
        burst.responses = SLVERR if failed else OKAY
        self.log.append((True, burst.addr, burst.beats, burst.responses))

    def read_beat(self, cycle):
        """The R beat to offer this cycle as (ident, data bytes, resp, last), or None. Call pop_read_beat()
        once it has been taken (RREADY high)."""
        if self.offered_read is not None:
            return self.offered_read[1]
        burst = self.current_read
        if burst is None or self.interleave:
            due = [item for item in self.reads if item.due <= cycle]
            if burst is not None and burst not in due:
                due.append(burst)
            if not due:
                return None
            burst = self.rng.choice(due) if self.reorder else min(due, key=lambda item: item.due)
        if burst.responses is None:
            bad = [self._armed(self.read_errors, line) for line in burst.lines]
            burst.responses = [SLVERR if bad[beat // 2] else OKAY for beat in range(burst.beats)]
            self.log.append((False, burst.addr, burst.beats, burst.responses))
        beat = burst.sent
        data = self.read(burst.addr + beat * BEAT_BYTES, BEAT_BYTES)
        offer = (burst.ident, data, burst.responses[beat], int(beat == burst.beats - 1))
        self.offered_read = (burst, offer)
        self.current_read = burst
        return offer

    def pop_read_beat(self):
        burst, offer = self.offered_read
        self.offered_read = None
        burst.sent += 1
        if burst.sent == burst.beats:
            self.reads.remove(burst)
            self.current_read = None

    def write_response(self, cycle):
        """The B response to offer this cycle as (ident, resp), or None; pop_write_response() once taken."""
        if self.offered_write is not None:
            return self.offered_write[1]
        due = [burst for burst in self.responses if burst.due <= cycle]
        if not due:
            return None
        burst = self.rng.choice(due) if self.reorder else min(due, key=lambda item: item.due)
        self._finish_write(burst)
        self.offered_write = (burst, (burst.ident, burst.responses))
        return self.offered_write[1]

    def pop_write_response(self):
        burst, _ = self.offered_write
        self.offered_write = None
        self.responses.remove(burst)

    def idle(self):
        return not (self.reads or self.writes or self.responses or self.early_beats)
