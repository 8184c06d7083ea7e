import random
from collections import deque

from dv.home.link import CLASSES, INPUT_FLITS, PROBE, REPLY, REQUEST, HomeNetwork, LinkDrive, LinkSample
from dv.home.memory import (
    ADDRESS_PINS,
    BEAT_BYTES,
    LINE_BYTES,
    OKAY,
    SLVERR,
    AxiMemory,
    Dram,
    PortChecker,
    lines_of,
)
from dv.net.packet import Flit

WALK = 20


# LINK


class TileSide:
    """The memory tile's side of the link as the specification describes it."""

    def __init__(self, rng, consume=0.7):
        self.rng = rng
        self.consume = consume
        self.rst_n = 0
        self.walk = WALK
        self.credits = [0] * CLASSES
        self.to_return = [0] * CLASSES
        self.buffer = [deque() for _ in range(CLASSES)]
        self.received = [[] for _ in range(CLASSES)]  # flits, per class
        self.queue = [deque() for _ in range(CLASSES)]
        self.sending = [None] * CLASSES
        self.sent = []
        self.cheat = False

    def reset(self, low):
        self.rst_n = int(not low)
        if low:
            self.walk = WALK
            self.credits = [0] * CLASSES
            self.to_return = [0] * CLASSES
            self.buffer = [deque() for _ in range(CLASSES)]
            self.queue = [deque() for _ in range(CLASSES)]
            self.sending = [None] * CLASSES

    def send(self, flits):
        self.queue[flits[0].cls].append(list(flits))

    def step(self, drive):
        """drive: what the network drove before this edge; returns what the tile drives after it."""
        if not self.rst_n:
            return LinkSample(rst_n=0)
        for cls in range(CLASSES):
            self.credits[cls] += drive.out_credit >> cls & 1
        if drive.valid:
            assert len(self.buffer[drive.cls]) < INPUT_FLITS, "network overflowed the input buffer"
            self.buffer[drive.cls].append(Flit(drive.cls, drive.head, drive.tail, drive.poison, drive.data))
        sample = LinkSample(rst_n=1)
        if self.walk:
            self.walk -= 1
            if not self.walk:
                self.to_return = [INPUT_FLITS] * CLASSES
            return sample
        for cls in range(CLASSES):
            if self.buffer[cls] and self.rng.random() < self.consume:
                self.received[cls].append(self.buffer[cls].popleft())
                self.to_return[cls] += 1
            if self.to_return[cls]:
                self.to_return[cls] -= 1
                sample.in_credit |= 1 << cls
        ready = [cls for cls in range(CLASSES)
                 if (self.credits[cls] or self.cheat) and (self.sending[cls] or self.queue[cls])]
        if ready and self.rng.random() < 0.8:
            cls = self.rng.choice(ready)
            if not self.sending[cls]:
                self.sending[cls] = deque(self.queue[cls].popleft())
            flit = self.sending[cls].popleft()
            if not self.sending[cls]:
                self.sending[cls] = None
            self.credits[cls] -= 1
            sample.valid = 1
            sample.cls = flit.cls
            sample.head = flit.head
            sample.tail = flit.tail
            sample.poison = flit.poison
            sample.data = flit.data
            self.sent.append(flit)
        return sample


def packet(rng, cls, ident, flits):
    return [Flit(cls, int(index == 0), int(index == flits - 1), 0, (ident << 16) | (index << 8) | cls)
            for index in range(flits)]


def run_link(network, tile, cycles, before=None):
    drive = LinkDrive()
    for cycle in range(1, cycles + 1):
        if before:
            before(cycle)
        sample = tile.step(drive)
        drive = network.step(cycle, sample)


def test_link_both_ways():
    rng = random.Random(5)
    network = HomeNetwork(seed=5, latency=3, jitter=10, credits=5, stall=0.3, gaps=0.1)
    tile = TileSide(rng)
    got = []
    network.listeners.append(got.append)
    tile.reset(False)
    sent_in = []

    def before(cycle):
        if cycle == 100:
            for ident in range(300):
                flits = packet(rng, ident % 3, ident, rng.randint(1, 9))
                network.send(flits)
                sent_in.append(flits)

    sent_out = []
    for ident in range(300, 500):
        cls = rng.choice((REPLY, PROBE))
        flits = packet(rng, cls, ident, rng.randint(1, 9) if cls == REPLY else 1)
        tile.send(flits)
        sent_out.append(flits)
    run_link(network, tile, 8000, before)
    assert not network.violations, network.violations[:3]
    # every packet arrives whole, its flits together in its class, in some order within the class
    for cls in range(CLASSES):
        flits = tile.received[cls]
        packets, current = [], []
        for flit in flits:
            assert bool(flit.head) == (not current)
            current.append(flit)
            if flit.tail:
                packets.append(current)
                current = []
        expected = [flits for flits in sent_in if flits[0].cls == cls]
        assert sorted(map(repr, packets)) == sorted(map(repr, expected))
        order = [flits[0].data for flits in packets]
        assert order != sorted(order), f"class {cls} kept its order"
    assert sorted(repr(item.flits) for item in got) == sorted(map(repr, sent_out))
    assert not network.leftovers(), network.leftovers()


def test_link_rules_checked():
    rng = random.Random(6)
    network = HomeNetwork(seed=6, credits=2, stall=1.0)
    tile = TileSide(rng)
    tile.reset(False)
    tile.cheat = True
    for ident in range(4):
        tile.send(packet(rng, REPLY, ident, 3))
    run_link(network, tile, 200)
    assert any("without a credit" in text for _, text in network.violations)
    # class 3 and a head inside a packet
    network = HomeNetwork(seed=6)
    network.step(1, LinkSample(rst_n=1))
    network.step(2, LinkSample(rst_n=1, in_credit=0b111))
    for cycle in range(3, 20):
        network.step(cycle, LinkSample(rst_n=1))
    network.step(20, LinkSample(valid=1, cls=3, head=1, tail=1, rst_n=1))
    network.step(21, LinkSample(valid=1, cls=REPLY, head=1, tail=0, rst_n=1))
    network.step(22, LinkSample(valid=1, cls=REPLY, head=1, tail=1, rst_n=1))
    texts = [text for _, text in network.violations]
    assert any("class 3" in text for text in texts)
    assert any("head inside" in text for text in texts)


def test_link_reset():
    rng = random.Random(7)
    network = HomeNetwork(seed=7, latency=2, jitter=0, credits=8)
    tile = TileSide(rng, consume=0.05)
    got = []
    dropped = []
    network.listeners.append(got.append)
    network.dropped_listeners.append(dropped.append)
    tile.reset(False)

    def before(cycle):
        if cycle == 40:
            for ident in range(6):
                network.send(packet(rng, REQUEST, ident, 9))
            tile.send(packet(rng, REPLY, 99, 9))
        if cycle == 50:
            tile.reset(True)
        if cycle == 60:
            tile.reset(False)
        if cycle == 150:
            tile.send(packet(rng, REPLY, 100, 2))

    run_link(network, tile, 400, before)
    assert not network.violations, network.violations
    assert dropped, "nothing was discarded by the reset"
    cut = [item for item in got if item.closed_by_reset]
    assert len(cut) == 1 and cut[0].flits[-1].poison and cut[0].flits[-1].tail
    assert any(item.flits[0].data >> 16 == 100 for item in got)
    assert network.resets == 1
    assert not network.leftovers(), network.leftovers()


# MEMORY


class Master:
    """An AXI master that keeps the memory port rules, with faults to inject on request."""

    def __init__(self, rng, count=60):
        self.rng = rng
        self.remaining = count
        self.out = {f"aw{name}": 0 for name in ADDRESS_PINS}
        self.out.update({f"ar{name}": 0 for name in ADDRESS_PINS})
        self.out.update(awvalid=0, arvalid=0, wvalid=0, wdata=0, wstrb=0, wlast=0, rready=1, bready=1)
        self.reads = {}
        self.writes = {}
        self.beats = deque()
        self.expected = {}  # line -> bytes written
        self.results = []  # (addr, data, resps)
        self.order = []
        self.interleaved = False
        self.last_rid = None
        self.rdata = {}
        self.busy_lines = set()
        self.fault = None

    def _free_id(self, opened):
        free = [ident for ident in range(32) if ident not in opened]
        return self.rng.choice(free) if free else None

    def step(self, mem):
        out = dict(self.out)
        if self.out["arvalid"] and mem["arready"]:
            out["arvalid"] = 0
        if self.out["awvalid"] and mem["awready"]:
            out["awvalid"] = 0
        if self.out["wvalid"] and mem["wready"]:
            out["wvalid"] = 0
        if mem["rvalid"] and self.out["rready"]:
            ident = mem["rid"]
            if self.last_rid is not None and ident != self.last_rid and self.reads[self.last_rid][2]:
                self.interleaved = True
            addr, length, beats = self.reads[ident]
            beats.append((mem["rdata"], mem["rresp"]))
            self.last_rid = ident
            if mem["rlast"]:
                del self.reads[ident]
                self.last_rid = None
                self.busy_lines -= set(lines_of(addr, length))
                data = b"".join(value.to_bytes(BEAT_BYTES, "little") for value, _ in beats)
                self.results.append((addr, data, [resp for _, resp in beats]))
                self.order.append(ident)
        if mem["bvalid"] and self.out["bready"]:
            addr, length = self.writes.pop(mem["bid"])
            self.busy_lines -= set(lines_of(addr, length))
        if not out["wvalid"] and self.beats:
            out["wdata"], out["wstrb"], out["wlast"] = self.beats.popleft()
            out["wvalid"] = 1
        if self.remaining and self.rng.random() < 0.5:
            self._issue(out)
        self.out = out
        return out

    def _issue(self, out):
        write = self.rng.random() < 0.5
        channel = "aw" if write else "ar"
        if out[f"{channel}valid"] or (write and self.beats):
            return
        lines = self.rng.choice((1, 2, 3, 4))
        block = self.rng.randrange(64) * 256
        first = self.rng.randrange(0, 5 - lines)
        addr = block + first * LINE_BYTES
        if set(lines_of(addr, lines * 2 - 1)) & self.busy_lines:
            return
        opened = self.writes if write else self.reads
        ident = self._free_id(opened)
        if ident is None:
            return
        self.remaining -= 1
        length = lines * 2 - 1
        self.busy_lines |= set(lines_of(addr, length))
        out.update({f"{channel}id": ident, f"{channel}addr": addr, f"{channel}len": length, f"{channel}size": 5,
                    f"{channel}burst": 1, f"{channel}lock": 0, f"{channel}cache": 0b0011, f"{channel}prot": 0})
        out[f"{channel}valid"] = 1
        if write:
            self.writes[ident] = (addr, length)
            for beat in range(length + 1):
                data = self.rng.getrandbits(256)
                strobes = self.rng.getrandbits(32)
                self.beats.append((data, strobes, int(beat == length)))
        else:
            self.reads[ident] = (addr, length, [])


def run_memory(memory, checker, master, cycles, rst_n=lambda cycle: 1, mem_rst_n=lambda cycle: 1):
    master_out = dict(master.out)
    for cycle in range(1, cycles + 1):
        driven = dict(memory.out)
        checker.step(cycle, master_out, driven, rst_n(cycle), mem_rst_n(cycle))
        memory.step(cycle, master_out, mem_rst_n(cycle))
        master_out = master.step(driven)


def test_memory_out_of_order_and_interleaved():
    rng = random.Random(9)
    dram = Dram(seed=3)
    shadow = Dram(seed=3)
    memory = AxiMemory(dram, seed=9, latency=30, busy=0.2, gaps=0.1)
    checker = PortChecker()
    master = Master(rng, count=200)
    writes = []
    memory.listeners.append(lambda burst: writes.append(burst) if burst.write else None)
    run_memory(memory, checker, master, 20000)
    assert not checker.violations, checker.violations[:3]
    assert memory.idle() and checker.idle()
    assert master.interleaved, "read beats of different IDs never interleaved"
    assert len(master.results) > 50
    # responses left in another order than their addresses
    issued = [burst.ident for burst in memory.history if not burst.write]
    assert issued != master.order
    # every read sees the writes that landed before it; replay them on a shadow store
    for burst in writes:
        for index, (data, strobes, _) in enumerate(burst.beats):
            shadow.write(burst.addr + index * BEAT_BYTES, data.to_bytes(BEAT_BYTES, "little"),
                         [strobes >> lane & 1 for lane in range(BEAT_BYTES)])
    for line in shadow.lines:
        assert shadow.read(line, LINE_BYTES) == dram.read(line, LINE_BYTES)


def test_memory_errors_and_holds():
    rng = random.Random(10)
    memory = AxiMemory(Dram(), seed=10, latency=5)
    checker = PortChecker()
    master = Master(rng, count=80)
    memory.fail(False, lambda burst: True, beats=(1,), count=3)
    memory.fail(True, lambda burst: True, count=2)
    run_memory(memory, checker, master, 5000)
    assert not checker.violations
    failed_reads = [resps for _, _, resps in master.results if any(resps)]
    assert len(failed_reads) == 3 and all(resps[1] == SLVERR and resps[0] == OKAY for resps in failed_reads)
    assert sum(burst.write for burst in memory.failed) == 2


def test_checker_catches_faults():
    cases = {
        "not one to four lines": dict(arlen=2),
        "size": dict(arsize=4),
        "crosses a 256-byte boundary": dict(araddr=0xC0, arlen=3),
        "not a line address": dict(araddr=0x20),
    }
    for text, change in cases.items():
        checker = PortChecker()
        pins = {name: 0 for name in Master(random.Random(1)).out}
        pins.update(arvalid=1, arid=1, araddr=0x100, arlen=1, arsize=5, arburst=1, arcache=3, rready=1, bready=1)
        pins.update(change)
        driven = {"arready": 1, "awready": 1, "wready": 1, "rvalid": 0, "bvalid": 0}
        checker.step(1, pins, driven, 1, 1)
        assert any(text in violation for _, violation in checker.violations), (text, checker.violations)
    # same ID twice, and a line already outstanding
    checker = PortChecker()
    pins = {name: 0 for name in Master(random.Random(1)).out}
    pins.update(arvalid=1, arid=1, araddr=0x100, arlen=1, arsize=5, arburst=1, arcache=3, rready=1, bready=1)
    driven = {"arready": 1, "awready": 1, "wready": 1, "rvalid": 0, "bvalid": 0}
    checker.step(1, pins, driven, 1, 1)
    checker.step(2, pins, driven, 1, 1)
    texts = [text for _, text in checker.violations]
    assert any("ID already outstanding" in text for text in texts)
    assert any("touched by outstanding" in text for text in texts)
    # RREADY low outside reset, valid during the memory port's reset, payload changed while waiting
    checker = PortChecker()
    pins = {name: 0 for name in Master(random.Random(1)).out}
    for cycle in range(1, 6):
        checker.step(cycle, pins, driven, 1, 1)
    assert any("RREADY low" in text for _, text in checker.violations)
    checker = PortChecker()
    pins.update(awvalid=1)
    for cycle in range(1, 4):
        checker.step(cycle, pins, driven, 0, 0)
    assert any("mem_rst_ni is low" in text for _, text in checker.violations)
    checker = PortChecker()
    pins.update(awvalid=0, arvalid=1, arid=3, araddr=0x200, arlen=1, arsize=5, arburst=1, arcache=3, rready=1,
                bready=1)
    waiting = dict(driven, arready=0)
    checker.step(1, pins, waiting, 1, 1)
    checker.step(2, dict(pins, araddr=0x240), waiting, 1, 1)
    assert any("changed before its handshake" in text for _, text in checker.violations)


def test_checker_tile_reset_rules():
    rng = random.Random(12)
    memory = AxiMemory(Dram(), seed=12, latency=40)
    checker = PortChecker()
    master = Master(rng, count=30)
    # the bench's master keeps issuing after the reset without waiting: the checker must see new addresses
    run_memory(memory, checker, master, 3000, rst_n=lambda cycle: int(not 60 <= cycle < 70))
    assert checker.tile_resets == 1
    assert any("new address while" in text or "carries strobes" in text for _, text in checker.violations)
