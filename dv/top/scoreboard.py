from collections import deque
from dataclasses import dataclass, field

import pyuvm

from dv.model import burst as axb
from dv.model.params import LINE_BYTES, OKAY, ROW_BYTES
from dv.model.tile import Waits


@dataclass
class AddressBeat:
    cycle: int
    id: int
    addr: int
    len: int
    size: int
    burst: int
    user: int
    lock: int

    @property
    def domain(self):
        return self.user & 0xF

    @property
    def privileged(self):
        return bool(self.user >> 4 & 1)


@dataclass
class ReadExpect:
    ar: AddressBeat
    beats: list  # per beat: list of acceptable (resp, lanes or None, lane mask, free bits); None until issued
    received: int = 0
    first_cycle: int = None
    never: bool = False  # waits for good in this release


@dataclass
class WriteExpect:
    aw: AddressBeat
    beats: list = field(default_factory=list)
    bresp: int = OKAY
    last_cycle: int = None
    deferred: list = field(default_factory=list)
    never: bool = False


class Mismatch(AssertionError):
    pass


def lines_of(addr, length, size, burst):
    lines = set()
    for beat in axb.beats(addr, length, size, burst if burst in (0, 1, 2) else 1):
        lines.add((beat.addr & ~(1 << 31)) // LINE_BYTES)
    return lines


class CoreScoreboard(pyuvm.uvm_component):
    def __init__(self, name, parent, model=None, log=None):
        super().__init__(name, parent)
        self.model = model
        self.log = log or self.logger
        self.reset()
        self.latencies = []
        self.checked_reads = 0
        self.checked_writes = 0
        self.errors = []
        # Region-table alternative while a commit is in flight: beats taken in the window may use either table
        self.window = None

    def reset(self):
        self.reads = {ident: deque() for ident in range(8)}
        self.writes = {ident: deque() for ident in range(8)}
        self.aw_waiting = deque()
        self.w_waiting = deque()
        self.issue = deque()
        self.blocked_lines = set()

    # WINDOW OF TWO TABLES

    def open_window(self, other_active):
        self.window = list(other_active)

    def close_window(self):
        self.window = None

    def _with_other_table(self, action):
        return self._with_table(self.window, action)

    def _with_table(self, table, action):
        saved = self.model.regions.active
        self.model.regions.active = table
        try:
            return action()
        finally:
            self.model.regions.active = saved

    # ONE CYCLE OF HANDSHAKES
    # Bursts execute in the order of their address handshakes, AW before AR in one cycle, each burst whole
    # before the next; a write burst still waiting for data holds every burst behind it.

    def cycle(self, cycle, ar=None, aw=None, w=None, r=None, b=None):
        if aw is not None:
            expect = WriteExpect(aw)
            self.aw_waiting.append(expect)
            self.issue.append(expect)
        if ar is not None:
            expect = ReadExpect(ar, None)
            self.reads[ar.id].append(expect)
            self.issue.append(expect)
        if w is not None:
            self.w_waiting.append(w)
        self._collect_write_data()
        self._execute(cycle)
        if r is not None:
            self._check_r(cycle, r)
        if b is not None:
            self._check_b(cycle, b)

    def _collect_write_data(self):
        while self.aw_waiting and self.w_waiting:
            expect = self.aw_waiting[0]
            aw = expect.aw
            data, strobes, last = self.w_waiting.popleft()
            index = len(expect.beats)
            expect.beats.append((data, strobes))
            if bool(last) != (index == aw.len):
                self._fail(f"W beat {index} of AW id {aw.id} addr {aw.addr:#x} len {aw.len}: WLAST {last}")
            if index == aw.len:
                self.aw_waiting.popleft()

    def _execute(self, cycle):
        while self.issue:
            head = self.issue[0]
            if isinstance(head, ReadExpect):
                self._execute_read(head)
            elif len(head.beats) == head.aw.len + 1:
                self._execute_write(head, cycle)
            else:
                return
            self.issue.popleft()

    def _touches_blocked(self, request):
        return bool(lines_of(request.addr, request.len, request.size, request.burst) & self.blocked_lines)

    def _evaluate_read(self, ar, log=True):
        def run():
            return self.model.read_burst(ar.addr, ar.len, ar.size, ar.burst, ar.domain, ar.privileged, log)

        result = [[beat] for beat in run()]
        if self.window is not None:
            for options, beat in zip(result, self._with_other_table(lambda: self.model.read_burst(
                ar.addr, ar.len, ar.size, ar.burst, ar.domain, ar.privileged, False
            ))):
                options.append(beat)
        return result

    def _execute_read(self, expect):
        if self._touches_blocked(expect.ar):
            expect.never = True
            expect.beats = []
            return
        expect.beats = self._evaluate_read(expect.ar)

    def _execute_write(self, expect, cycle):
        aw = expect.aw
        expect.last_cycle = cycle
        self.writes[aw.id].append(expect)
        if self._touches_blocked(aw):
            expect.never = True
            return
        if self.model.burst_refused(aw.addr, aw.len, aw.size, aw.burst):
            self.model._fault(aw.addr, aw.domain)
            expect.bresp = 2
            return
        beats = axb.beats(aw.addr, aw.len, aw.size, aw.burst)
        for beat, (data, strobes) in zip(beats, expect.beats):
            try:
                expect.bresp = max(expect.bresp, self._write_one(expect, beat, data, strobes))
            except Waits:
                # This beat waits for good in this release, and every later op on its line waits behind it
                expect.never = True
                self.blocked_lines.add((beat.addr & ~(1 << 31)) // LINE_BYTES)
                return

    def _write_one(self, expect, beat, data, strobes):
        aw = expect.aw
        mask = strobes & beat.lane_mask

        def run():
            return self.model.write_beat(beat.addr, data, mask, aw.domain, aw.privileged, bool(aw.lock), aw.size)

        if self.window is None:
            return run()
        mine = self._dry_write(beat, aw)
        other = self._with_other_table(lambda: self._dry_write(beat, aw))
        if other == mine:
            return run()
        # Two tables give two outcomes: BRESP tells which one happened, so the effect waits for it.
        # Tests keep such writes single-beat and read their bytes only after the window. The effect
        # uses the two tables of this moment, because the window may turn before BRESP arrives.
        mine_table = list(self.model.regions.active)
        other_table = list(self.window)
        expect.deferred.append({
            mine: lambda: self._with_table(mine_table, run),
            other: lambda: self._with_table(other_table, run),
        })
        return OKAY

    def _dry_write(self, beat, aw):
        """Whether the table lets a write beat through."""
        alias = (beat.addr >> 31) & 1 and self.model.own_window(beat.addr)
        region = self.model._lookup(beat.addr, True, aw.domain, aw.privileged, alias)
        return 2 if region is None else OKAY

    # RESPONSES

    def _fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        raise Mismatch(text)

    def _check_r(self, cycle, r):
        rid, data, resp, last = r
        queue = self.reads[rid]
        if not queue:
            self._fail(f"R beat id {rid} with no read outstanding")
        expect = queue[0]
        ar = expect.ar
        if expect.beats is None:
            self._fail(f"R beat id {rid} for read addr {ar.addr:#x} taken cycle {ar.cycle} before a write burst "
                       f"ahead of it in issue order had all its data")
        if expect.never:
            self._fail(f"R beat id {rid} for read addr {ar.addr:#x} that must wait behind a waiting store")
        if expect.first_cycle is None:
            expect.first_cycle = cycle
            self.latencies.append((ar.cycle, cycle, ar))
        index = expect.received
        expect.received += 1
        options = expect.beats[index]
        ok = False
        for exp_resp, exp_lanes, mask, ignore in options:
            if resp != exp_resp:
                continue
            if exp_lanes is not None:
                care = _lane_bits(mask) & ~ignore
                if (data ^ int.from_bytes(exp_lanes, "little")) & care:
                    continue
            ok = True
            break
        if not ok:
            got = data.to_bytes(ROW_BYTES, "little")
            shown = []
            for exp_resp, exp_lanes, mask, _ in options:
                lanes = "-" if exp_lanes is None else _lanes_hex(exp_lanes, mask)
                shown.append(f"resp {exp_resp} data {lanes}")
            self._fail(
                f"read id {rid} addr {ar.addr:#x} len {ar.len} size {ar.size} burst {ar.burst} user {ar.user:#x} "
                f"taken cycle {ar.cycle}, beat {index}: got resp {resp} data {_lanes_hex(got, options[0][2])}, "
                f"expected one of [{'; '.join(shown)}]"
            )
        is_last = index == ar.len
        if bool(last) != is_last:
            self._fail(f"read id {rid} addr {ar.addr:#x} len {ar.len}: RLAST {last} on beat {index}")
        if is_last:
            queue.popleft()
            self.checked_reads += 1

    def _check_b(self, cycle, b):
        bid, resp = b
        queue = self.writes[bid]
        if not queue:
            self._fail(f"B id {bid} with no write whose data is complete")
        expect = queue.popleft()
        aw = expect.aw
        if expect.never:
            self._fail(f"B id {bid} for write addr {aw.addr:#x} that must wait (a store that cannot complete in "
                       f"this release, or behind one on its line)")
        # beats whose outcome depends on the table add their possible responses to the fixed ones
        allowed = {expect.bresp}
        for outcomes in expect.deferred:
            allowed = {max(old, choice) for old in allowed for choice in outcomes}
        for outcomes in expect.deferred:
            if resp in outcomes:
                outcomes[resp]()
        if resp not in allowed:
            self._fail(
                f"write id {bid} addr {aw.addr:#x} len {aw.len} size {aw.size} burst {aw.burst} user {aw.user:#x} "
                f"lock {aw.lock} taken cycle {expect.last_cycle}: got BRESP {resp}, expected {sorted(allowed)}"
            )
        self.checked_writes += 1

    def idle(self):
        return (
            not self.aw_waiting
            and not self.w_waiting
            and not self.issue
            and all(not queue for queue in self.reads.values())
            and all(not queue for queue in self.writes.values())
        )

    def report_phase(self):
        self.log.info("scoreboard: %d reads and %d writes checked", self.checked_reads, self.checked_writes)

    def check_phase(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def waiting_for_good(self):
        reads = [item for queue in self.reads.values() for item in queue if item.never]
        writes = [item for queue in self.writes.values() for item in queue if item.never]
        return reads, writes

    def outstanding(self):
        return sum(len(queue) for queue in self.reads.values()) + sum(len(queue) for queue in self.writes.values())


def _lane_bits(mask):
    bits = 0
    for lane in range(ROW_BYTES):
        if mask >> lane & 1:
            bits |= 0xFF << (8 * lane)
    return bits


def _lanes_hex(lanes, mask):
    return "".join(f"{lanes[lane]:02x}" if mask >> lane & 1 else ".." for lane in reversed(range(ROW_BYTES)))
