"""cocotb tests of scn_home_probe: one probe flit per set mask bit, each sent once, headers against the
coherence specification, sent after the last probe, backpressure, full rate and reset under traffic."""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TILE = 3
INCARNATION = 0xC3
CACHING_TILES = 16
OP_COH_PROBE = 5
SUB_PROBE_SHARE, SUB_PROBE_INV = 0, 1

# The probe request record, most significant field first
REQUEST_FIELDS = (("entry", 5), ("gen", 4), ("line", 33), ("invalidate", 1), ("mask", 16))


def pack_request(fields):
    value = 0
    for name, width in REQUEST_FIELDS:
        assert 0 <= fields[name] < 1 << width, name
        value = value << width | fields[name]
    return value


def probe_header(dest, request):
    """Header bits of a probe (interface specification, Header; coherence specification, Header)."""
    return (dest
            | TILE << 7
            | OP_COH_PROBE << 14
            | (request["line"] << 6) << 30
            | (SUB_PROBE_INV if request["invalidate"] else SUB_PROBE_SHARE) << 169
            | request["entry"] << 180
            | request["gen"] << 185
            | INCARNATION << 189)


class Harness:
    """Plays the transaction entries and the link, once per cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        self.rst = 0
        self.reset_age = 0
        self.tiles = random.Random(seed + 100).sample([t for t in range(128) if t != TILE], CACHING_TILES)
        self.queue = deque()
        self.offer = None
        self.offer_rate = 0.7
        self.ready_rate = 0.7
        self.held = deque()  # requests taken, each with the probes it still owes
        self.sent = 0
        self.probes = 0
        self.fire_cycles = []
        assert len(dut.probe_request) == sum(width for _, width in REQUEST_FIELDS), "probe record width"
        dut.tile_id_i.value = TILE
        dut.incarnation_i.value = INCARNATION
        dut.tile_number_i.value = sum(tile << (7 * i) for i, tile in enumerate(self.tiles))
        dut.rst_ni.value = 0
        dut.probe_valid.value = 0
        dut.probe_request.value = 0
        dut.flit_ready.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

    def request(self, mask=None):
        rng = self.rng
        if mask is None:
            mask = rng.choice([1 << rng.randint(0, 15), rng.getrandbits(16), 0xFFFF, rng.getrandbits(16) & 0x0F0F])
        return {"entry": rng.randint(0, 31), "gen": rng.randint(0, 15), "line": rng.getrandbits(33),
                "invalidate": rng.randint(0, 1), "mask": mask}

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def idle(self):
        return not self.queue and self.offer is None and not self.held

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()
        self.reset_age = 0 if self.rst else self.reset_age + 1

    def drive(self):
        dut = self.dut
        running = self.rst == 1
        dut.rst_ni.value = self.rst
        if self.offer is None and running and self.queue and self.rng.random() < self.offer_rate:
            self.offer = self.queue.popleft()
        dut.probe_valid.value = int(self.offer is not None)
        dut.probe_request.value = pack_request(self.offer) if self.offer else 0
        self.ready = int(running and self.rng.random() < self.ready_rate)
        dut.flit_ready.value = self.ready

    def sample(self):
        dut = self.dut
        in_reset = self.rst == 0
        if in_reset and self.reset_age == 0:
            return
        flit_valid = int(dut.flit_valid.value)
        fire = flit_valid and self.ready
        if in_reset:
            if int(dut.probe_ready.value) or flit_valid or int(dut.probe_sent.value):
                self.error("probe port open in reset")
            return
        if int(dut.count_probe.value) != fire:
            self.error(f"probe count {int(dut.count_probe.value)} with {fire} probes sent")

        if self.offer is not None and int(dut.probe_ready.value):
            request = self.offer
            owed = Counter(probe_header(self.tiles[i], request) for i in range(CACHING_TILES)
                           if request["mask"] >> i & 1)
            self.held.append((request, owed))
            self.offer = None

        if fire:
            self.fire_cycles.append(self.cycle)
            self.probes += 1
            if not (int(dut.flit_head.value) and int(dut.flit_tail.value)) or int(dut.flit_poison.value):
                self.error("probe is not one clean flit")
            data = int(dut.flit_data.value)
            if not self.held:
                self.error("probe with no request held")
            else:
                owed = self.held[0][1]
                if owed[data]:
                    owed[data] -= 1
                    if not owed[data]:
                        del owed[data]
                else:
                    self.error(f"probe {data:#x} not owed by the oldest request (sent twice, or wrong fields)")

        if int(dut.probe_sent.value):
            if not self.held:
                self.error("sent with no request held")
            else:
                request, owed = self.held.popleft()
                if owed:
                    self.error(f"entry {request['entry']} sent with {sum(owed.values())} probes still owed")
                if int(dut.probe_sent_entry.value) != request["entry"]:
                    self.error(f"sent entry {int(dut.probe_sent_entry.value)}, expected {request['entry']}")
                self.sent += 1

    async def reset(self, cycles=3):
        self.rst = 0
        for _ in range(cycles):
            await self.step()
        self.queue.clear()
        self.offer = None
        self.held.clear()
        self.rst = 1

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.idle():
                for _ in range(4):
                    await self.step()
                return
        self.error("probes still owed at the end")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])


@cocotb.test()
async def masks(dut):
    """Single tiles, every tile, and masks sent back to back with the link always ready."""
    harness = Harness(dut, 1)
    await harness.reset(4)
    harness.offer_rate = 1.0
    harness.ready_rate = 1.0
    for i in range(CACHING_TILES):
        harness.queue.append(harness.request(1 << i))
    harness.queue.append(harness.request(0xFFFF))
    harness.queue.append(harness.request(0x8001))
    await harness.run_until_idle()
    harness.finish()
    assert harness.sent == CACHING_TILES + 2
    first, last = harness.fire_cycles[0], harness.fire_cycles[-1]
    assert last - first + 1 == harness.probes, f"{harness.probes} probes took {last - first + 1} cycles"


@cocotb.test()
async def random_backpressure(dut):
    """Random masks, offers and link stalls over three seeds."""
    harness = Harness(dut, 2)
    for seed in (2, 3, 4):
        harness.rng = random.Random(seed)
        await harness.reset(3)
        for _ in range(300):
            harness.queue.append(harness.request())
        while harness.queue:
            harness.offer_rate = harness.rng.choice([0.3, 1.0])
            harness.ready_rate = harness.rng.choice([0.2, 0.7, 1.0])
            for _ in range(harness.rng.randint(1, 50)):
                await harness.step()
        await harness.run_until_idle()
        dut._log.info(f"seed {seed}: {harness.sent} requests, {harness.probes} probes by cycle {harness.cycle}")
    harness.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Resets at random cycles with probes half sent, then traffic again."""
    harness = Harness(dut, 5)
    await harness.reset(3)
    rng = random.Random(5)
    for _ in range(40):
        for _ in range(rng.randint(1, 20)):
            harness.queue.append(harness.request())
        for _ in range(rng.randint(1, 40)):
            await harness.step()
        await harness.reset(rng.randint(1, 3))
    for _ in range(100):
        harness.queue.append(harness.request())
    await harness.run_until_idle()
    harness.finish()
    assert harness.sent > 100
