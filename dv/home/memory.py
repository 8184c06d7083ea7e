import hashlib
import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

LINE_BYTES = 64
BEAT_BYTES = 32
BLOCK_BYTES = 256
OKAY = 0
SLVERR = 2
DECERR = 3
INCR = 1
CACHE_MODIFIABLE = 0b0011
ID_COUNT = 32

ADDRESS_PINS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot")
DRIVEN_PINS = ("awready", "wready", "arready", "bvalid", "bid", "bresp", "rvalid", "rid", "rdata", "rresp", "rlast")
SAMPLED_PINS = (
    [f"aw{name}" for name in ADDRESS_PINS]
    + [f"ar{name}" for name in ADDRESS_PINS]
    + ["awvalid", "arvalid", "wvalid", "wdata", "wstrb", "wlast", "rready", "bready"]
)


def lines_of(addr, length):
    """Line addresses a burst of length + 1 beats of 32 bytes covers."""
    first = addr - addr % LINE_BYTES
    last = addr + (length + 1) * BEAT_BYTES - 1
    return list(range(first, last - last % LINE_BYTES + 1, LINE_BYTES))


# DRAM CONTENTS


class Dram:
    """Byte store of DRAM space; a byte never written reads 0, or with pattern a fixed value of the seed
    and its address."""

    def __init__(self, seed=1, pattern=True):
        self.seed = seed
        self.pattern = pattern
        self.lines = {}

    def _line(self, line):
        data = self.lines.get(line)
        if data is None:
            if self.pattern:
                data = bytearray(hashlib.blake2b(f"{self.seed}:{line}".encode(), digest_size=LINE_BYTES).digest())
            else:
                data = bytearray(LINE_BYTES)
            self.lines[line] = data
        return data

    def read(self, addr, nbytes):
        out = bytearray()
        while nbytes:
            line = addr - addr % LINE_BYTES
            offset = addr - line
            take = min(nbytes, LINE_BYTES - offset)
            out += self._line(line)[offset : offset + take]
            addr += take
            nbytes -= take
        return bytes(out)

    def write(self, addr, data, strobes=None):
        """strobes: one flag per byte of data, all set when None."""
        for index, value in enumerate(data):
            if strobes is None or strobes[index]:
                byte = addr + index
                self._line(byte - byte % LINE_BYTES)[byte % LINE_BYTES] = value


# BURSTS


@dataclass
class Burst:
    ident: int
    addr: int
    length: int
    cycle: int
    write: bool
    due: int = 0
    beats: list = field(default_factory=list)  # write: (data, strobes, last); read: beats sent
    resps: list = field(default_factory=list)  # read: per beat; write: one
    held: bool = False
    sent: int = 0

    @property
    def lines(self):
        return lines_of(self.addr, self.length)

    def __str__(self):
        kind = "write" if self.write else "read"
        return f"{kind} id {self.ident} addr {self.addr:#x} len {self.length}"


@dataclass
class Fault:
    """Chosen bursts answered with an error: every beat, or the beats listed, of up to count bursts."""

    write: bool
    predicate: object
    resp: int = SLVERR
    beats: tuple = None
    count: int = 1
    hits: int = 0


@dataclass
class Hold:
    """Responses of chosen bursts kept back until released."""

    write: bool
    predicate: object
    limit: int = None
    bursts: list = field(default_factory=list)
    active: bool = True


class AxiMemory:
    """AXI4 slave of 256-bit data on the memory port, stepped once per clock edge.

    Every burst is answered latency cycles after its address (a write after its last data beat as well),
    in any order across IDs. Read beats of different IDs interleave when interleave is set. AR, AW and W
    ready drop with probability busy, and R and B leave idle cycles with probability gaps. A reset of the
    memory port clears every open burst; DRAM keeps its contents.
    """

    def __init__(self, dram, seed=1, latency=150, busy=0.0, gaps=0.0, interleave=True, log=None):
        self.dram = dram
        self.rng = random.Random(seed * 104729 + 11)
        self.latency = latency
        self.busy = busy
        self.gaps = gaps
        self.interleave = interleave
        self.log = log or logging.getLogger("cocotb.tb.memory")
        self.cycle = 0
        self.faults = []
        self.holds = []
        self.failed = []  # bursts answered with an error
        self.history = []  # every burst, in address order
        self.listeners = []  # called with (burst) when a write lands or a read's last beat leaves
        self._reset_state()
        self.out = {name: 0 for name in DRIVEN_PINS}
        self.events = []

    def _reset_state(self):
        self.reads = []
        self.writes = deque()  # waiting for data
        self.leading = deque()  # write beats ahead of their address
        self.responses = []  # writes waiting for their B
        self.r_current = None
        self.r_beat = None
        self.b_current = None

    # CONTROLS

    def fail(self, write, predicate, resp=SLVERR, beats=None, count=1):
        """The next count bursts that predicate(burst) accepts answer resp (read: on the listed beats)."""
        fault = Fault(write, predicate, resp, beats, count)
        self.faults.append(fault)
        return fault

    def hold(self, write, predicate, limit=None):
        """Keep back the responses of bursts that predicate(burst) accepts until release()."""
        entry = Hold(write, predicate, limit)
        self.holds.append(entry)
        return entry

    def release(self, entry):
        entry.active = False
        for burst in entry.bursts:
            burst.held = False
        if entry in self.holds:
            self.holds.remove(entry)

    def outstanding(self, write=None):
        bursts = list(self.reads) + list(self.writes) + list(self.responses)
        return [burst for burst in bursts if write is None or burst.write == write]

    def idle(self):
        return not self.reads and not self.writes and not self.responses and not self.leading

    # STEP

    def step(self, cycle, pins, mem_rst_n):
        """pins: the values sampled at this edge; returns the values to drive after it."""
        self.cycle = cycle
        self.events = []
        if not mem_rst_n:
            self._reset_state()
            self.out = {name: 0 for name in DRIVEN_PINS}
            return dict(self.out)
        out = self.out
        if pins["arvalid"] and out["arready"]:
            self._address(pins, "ar")
        if pins["awvalid"] and out["awready"]:
            self._address(pins, "aw")
        if pins["wvalid"] and out["wready"]:
            self.leading.append((pins["wdata"], pins["wstrb"], pins["wlast"]))
            self._match_data()
        if out["rvalid"] and pins["rready"]:
            self._read_beat_taken()
        if out["bvalid"] and pins["bready"]:
            self.events.append(("b", self.b_current))
            self.b_current = None
        out = {name: 0 for name in DRIVEN_PINS}
        for name in ("arready", "awready", "wready"):
            out[name] = int(not (self.busy and self.rng.random() < self.busy))
        self._drive_r(out)
        self._drive_b(out)
        self.out = out
        return dict(out)

    def _address(self, pins, channel):
        write = channel == "aw"
        burst = Burst(pins[f"{channel}id"], pins[f"{channel}addr"], pins[f"{channel}len"], self.cycle, write)
        self.history.append(burst)
        if not write:
            self.events.append(("ar", burst))
        for fault in self.faults:
            if fault.write == write and fault.hits < fault.count and fault.predicate(burst):
                fault.hits += 1
                if write:
                    burst.resps = [fault.resp]
                else:
                    burst.resps = [fault.resp if fault.beats is None or beat in fault.beats else OKAY
                                   for beat in range(burst.length + 1)]
                self.failed.append(burst)
                break
        if not burst.resps:
            burst.resps = [OKAY] * (1 if write else burst.length + 1)
        for entry in self.holds:
            if entry.active and entry.write == write and (entry.limit is None or len(entry.bursts) < entry.limit):
                if entry.predicate(burst):
                    entry.bursts.append(burst)
                    burst.held = True
                    break
        if write:
            self.writes.append(burst)
            self._match_data()
        else:
            burst.due = self.cycle + self.latency
            self.reads.append(burst)

    def _match_data(self):
        while self.writes and self.leading:
            burst = self.writes[0]
            burst.beats.append(self.leading.popleft())
            if len(burst.beats) == burst.length + 1:
                self.writes.popleft()
                self._land(burst)

    def _land(self, burst):
        if burst.resps[0] == OKAY:
            for index, (data, strobes, _) in enumerate(burst.beats):
                raw = data.to_bytes(BEAT_BYTES, "little")
                self.dram.write(burst.addr + index * BEAT_BYTES, raw, [strobes >> lane & 1 for lane in range(BEAT_BYTES)])
        burst.due = self.cycle + self.latency
        self.responses.append(burst)
        self.events.append(("write", burst))
        for listener in self.listeners:
            listener(burst)

    def _read_beat_taken(self):
        burst = self.r_current
        burst.sent += 1
        _, data, resp, _ = self.r_beat
        burst.beats.append((data, resp))
        self.r_beat = None
        if burst.sent == burst.length + 1:
            self.reads.remove(burst)
            self.r_current = None
            self.events.append(("r", burst))
            for listener in self.listeners:
                listener(burst)
        elif self.interleave:
            self.r_current = None

    def _drive_r(self, out):
        if self.r_beat is None and self.r_current is None:
            if self.gaps and self.rng.random() < self.gaps:
                return
            ready = [burst for burst in self.reads if burst.due <= self.cycle and not burst.held]
            started = [burst for burst in ready if burst.sent]
            # a burst that has begun keeps going unless beats of IDs may interleave
            if started and not self.interleave:
                ready = started
            if not ready:
                return
            self.r_current = self.rng.choice(ready)
        if self.r_beat is None:
            burst = self.r_current
            index = burst.sent
            data = self.dram.read(burst.addr + index * BEAT_BYTES, BEAT_BYTES)
            self.r_beat = (burst.ident, int.from_bytes(data, "little"), burst.resps[index],
                           int(index == burst.length))
        out["rvalid"] = 1
        out["rid"], out["rdata"], out["rresp"], out["rlast"] = self.r_beat

    def _drive_b(self, out):
        if self.b_current is None:
            if self.gaps and self.rng.random() < self.gaps:
                return
            due = [burst for burst in self.responses if burst.due <= self.cycle and not burst.held]
            if not due:
                return
            burst = self.rng.choice(due)
            self.responses.remove(burst)
            self.b_current = burst
        out["bvalid"] = 1
        out["bid"] = self.b_current.ident
        out["bresp"] = self.b_current.resps[0]


# PORT CHECKER


@dataclass
class Access:
    channel: str
    ident: int
    addr: int
    length: int
    cycle: int
    beats: int = 0
    old: bool = False

    @property
    def lines(self):
        return lines_of(self.addr, self.length)

    def __str__(self):
        return f"{self.channel.upper()} id {self.ident} addr {self.addr:#x} len {self.length}"


class PortChecker:
    """The memory tile's side of the memory port against the memory tile interface, Memory port.

    A reset of the memory tile alone leaves the port to the isolator: what was open or offered when rst_ni
    fell is old, the write beats still owed to it come with no strobes, and no new address is offered until
    every old response has been taken. Only mem_rst_ni clears the port.
    """

    GRACE = 2  # cycles after a reset in which readys may still be low

    def __init__(self, log=None):
        self.log = log or logging.getLogger("cocotb.tb.memory_port")
        self.cycle = 0
        self.violations = []
        self.reads = {}
        self.writes = {}
        self.write_data = deque()
        self.leading = deque()
        self.held = {}
        self.history = []
        self.tile_resets = 0
        self.discarded = 0
        self.zero_beats = 0
        self.since_reset = 0
        self.last_rst_n = 1
        self.mem_low = 0
        self.offered = {}
        self.write_beats = 0
        self.read_beats = 0

    def violation(self, text):
        self.log.error("memory port, cycle %d: %s", self.cycle, text)
        self.violations.append((self.cycle, text))

    def _clear(self):
        self.reads = {}
        self.writes = {}
        self.write_data = deque()
        self.leading = deque()
        self.held = {}
        self.offered = {}

    @property
    def draining(self):
        opened = list(self.reads.values()) + list(self.writes.values())
        return any(access.old for access in opened) or "aw" in self.offered or "ar" in self.offered

    def step(self, cycle, pins, driven, rst_n, mem_rst_n):
        """pins: sampled outputs of the memory tile; driven: what the memory drove before this edge."""
        self.cycle = cycle
        if not mem_rst_n:
            self.mem_low += 1
            if self.mem_low > 1:
                for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                    if pins[name]:
                        self.violation(f"{name.upper()} high while mem_rst_ni is low")
            self._clear()
            self.since_reset = 0
            self.last_rst_n = rst_n
            return
        self.mem_low = 0
        if self.last_rst_n and not rst_n:
            self._tile_reset(pins)
        self.last_rst_n = rst_n
        self.since_reset = self.since_reset + 1 if rst_n else 0
        if self.since_reset > self.GRACE:
            for name in ("rready", "bready"):
                if not pins[name]:
                    self.violation(f"{name.upper()} low while neither reset is active")
        self._stable(pins, "ar", driven["arready"])
        self._stable(pins, "aw", driven["awready"])
        self._stable(pins, "w", driven["wready"])
        if pins["awvalid"] and driven["awready"]:
            self._address(pins, "aw")
        if pins["arvalid"] and driven["arready"]:
            self._address(pins, "ar")
        if pins["wvalid"] and driven["wready"]:
            self._data(pins)
        if driven["rvalid"] and pins["rready"]:
            self._read_beat(driven)
        if driven["bvalid"] and pins["bready"]:
            self._response(driven)

    def _payload(self, pins, channel):
        if channel == "w":
            return (pins["wdata"], pins["wstrb"], pins["wlast"])
        return tuple(pins[f"{channel}{name}"] for name in ADDRESS_PINS)

    def _stable(self, pins, channel, ready):
        valid = pins[f"{channel}valid"]
        payload = self._payload(pins, channel) if valid else None
        held = self.held.get(channel)
        if held is not None and payload != held:
            self.violation(f"{channel.upper()} valid or payload changed before its handshake")
        self.held[channel] = payload if valid and not ready else None

    def _tile_reset(self, pins):
        self.tile_resets += 1
        for access in list(self.reads.values()) + list(self.writes.values()):
            access.old = True
        self.offered = {}
        for channel in ("aw", "ar", "w"):
            if pins[f"{channel}valid"]:
                self.offered[channel] = self._payload(pins, channel)

    def _address(self, pins, channel):
        ident, addr, length, size, burst, lock, cache, prot = self._payload(pins, channel)
        access = Access(channel, ident, addr, length, self.cycle)
        self.history.append(access)
        name = str(access)
        if self.offered.get(channel) == self._payload(pins, channel):
            del self.offered[channel]
            access.old = True
        elif self.draining:
            self.violation(f"{name}: new address while responses of a reset's old accesses are due")
        if length not in (1, 3, 5, 7):
            self.violation(f"{name}: not one to four lines")
        if size != 5 or burst != INCR or lock or prot or cache != CACHE_MODIFIABLE:
            self.violation(f"{name}: size {size} burst {burst} lock {lock} cache {cache:#x} prot {prot}")
        if addr % LINE_BYTES or addr >> 39:
            self.violation(f"{name}: not a line address in DRAM space")
        if addr // BLOCK_BYTES != (addr + (length + 1) * BEAT_BYTES - 1) // BLOCK_BYTES:
            self.violation(f"{name}: crosses a 256-byte boundary")
        opened = self.reads if channel == "ar" else self.writes
        if ident in opened:
            self.violation(f"{name}: ID already outstanding on its channel")
        clash = [str(other) for other in list(self.reads.values()) + list(self.writes.values())
                 if set(other.lines) & set(access.lines)]
        if clash:
            self.violation(f"{name}: a line of it is touched by outstanding {clash}")
        opened[ident] = access
        if channel == "aw":
            self.write_data.append(access)
            self._match_data()

    def _data(self, pins):
        payload = self._payload(pins, "w")
        owed = any(access.old for access in self.write_data) or (self.draining and not self.write_data)
        if self.offered.get("w") == payload:
            del self.offered["w"]
        elif owed:
            if payload[1]:
                self.violation("a write beat owed to an access cut by the reset carries strobes")
            else:
                self.zero_beats += 1
        self.leading.append(payload)
        self._match_data()

    def _match_data(self):
        while self.leading and self.write_data:
            _, _, last = self.leading.popleft()
            access = self.write_data[0]
            access.beats += 1
            self.write_beats += 1
            done = access.beats == access.length + 1
            if bool(last) != done:
                self.violation(f"W beat {access.beats - 1} of {access}: WLAST {last}")
            if done:
                self.write_data.popleft()

    def _read_beat(self, driven):
        ident = driven["rid"]
        access = self.reads.get(ident)
        self.read_beats += 1
        if access is None:
            self.violation(f"R beat of id {ident} with no read outstanding")
            return
        access.beats += 1
        if driven["rlast"]:
            del self.reads[ident]
            self._retire(access)

    def _response(self, driven):
        access = self.writes.pop(driven["bid"], None)
        if access is None:
            self.violation(f"B of id {driven['bid']} with no write outstanding")
            return
        if access.beats != access.length + 1:
            self.violation(f"B of {access} before its data")
        self._retire(access)

    def _retire(self, access):
        if access.old:
            self.discarded += 1

    def idle(self):
        return not self.reads and not self.writes and not self.write_data and not self.leading


# PINS


class MemoryDriver:
    """Samples the m_axi_* pins at every edge, runs the checker and drives the memory's outputs."""

    def __init__(self, dut, memory, checker):
        self.dut = dut
        self.memory = memory
        self.checker = checker
        self.cycle = 0
        self.pins = {name: getattr(dut, f"m_axi_{name}") for name in SAMPLED_PINS + list(DRIVEN_PINS)}

    def start(self):
        for name in DRIVEN_PINS:
            self.pins[name].value = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            sampled = {name: int(self.pins[name].value) for name in SAMPLED_PINS}
            rst_n = int(self.dut.rst_ni.value)
            mem_rst_n = int(self.dut.mem_rst_ni.value)
            self.checker.step(self.cycle, sampled, self.memory.out, rst_n, mem_rst_n)
            out = self.memory.step(self.cycle, sampled, mem_rst_n)
            for name, value in out.items():
                self.pins[name].value = value
