"""cocotb tests of scn_home_out: reply headers and payload lanes against the specifications, round robin,
backpressure on both sides, full rate and reset under traffic."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TILE = 9
INCARNATION = 0x5A
ROW_BYTES = 32
LINE_BYTES = 64
BLOCK_BYTES = 256
ENTRIES, SLOTS = 0, 1
SOURCES = ("entry", "slot")

# Reply kinds and row pools of the home's reply records
DATA, PUT_ACK, RDATA, ACK = range(4)
POOL_ENTRY, POOL_READ, POOL_WRITE = range(3)

# Opcodes and sub-ops (interface specification, Header; coherence specification, Messages)
OP_ACK, OP_RDATA, OP_COH_REPLY = 2, 3, 6
SUB_DATA, SUB_PUT_ACK = 0, 1

# The reply record, most significant field first
REPLY_FIELDS = (
    ("kind", 2), ("failure", 1), ("error", 1), ("dest_tile", 7), ("target", 40), ("length", 9),
    ("domain", 4), ("ack_addr", 40), ("return_addr", 40), ("core_tag", 8), ("core", 1),
    ("incarnation", 8), ("req_tag", 4), ("req_gen", 4), ("home_tag", 5), ("home_gen", 4), ("grant", 2),
    ("word_poison", 8), ("pool", 2), ("entries", 20), ("slot", 5), ("rows", 4),
)

# Header fields from bit 0 up (interface specification, Header; coherence specification, Header)
HEADER_FIELDS = (
    ("dest_tile", 7), ("source_tile", 7), ("opcode", 3), ("length", 9), ("domain", 4), ("target", 40),
    ("ack_addr", 40), ("return_addr", 40), ("core_tag", 8), ("incarnation", 8), ("core", 1), ("error", 1),
    ("failure", 1), ("sub_op", 3), ("req_tag", 4), ("req_gen", 4), ("home_tag", 5), ("home_gen", 4),
    ("home_inc", 8), ("grant", 2), ("kept", 1), ("dirty", 1), ("word_poison", 8), ("noncoherent", 1),
)


def pack_reply(fields):
    value = 0
    for name, width in REPLY_FIELDS:
        field = fields.get(name, 0)
        if name == "entries":
            field = sum(entry << (5 * i) for i, entry in enumerate(fields["entries"]))
        assert 0 <= field < 1 << width, name
        value = value << width | field
    return value


def pack_header(fields):
    value, shift = 0, 0
    for name, width in HEADER_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < 1 << width, name
        value |= field << shift
        shift += width
    return value


def unpack_header(value):
    fields, shift = {}, 0
    for name, width in HEADER_FIELDS:
        fields[name] = value >> shift & ((1 << width) - 1)
        shift += width
    fields["pad"] = value >> shift
    return fields


def rows_spanned(address, length):
    return (address % ROW_BYTES + length) // ROW_BYTES + 1


class Reply:
    """A reply record and the packet it must become."""

    def __init__(self, source, fields, rows):
        self.source = source
        self.fields = fields
        self.value = pack_reply(fields)
        self.tag = fields["slot"] if source == SLOTS else fields["entries"][0]
        self.expect(rows)

    def source_row(self, k):
        """Row index of payload row k, counted from the row of the READ's first byte."""
        f = self.fields
        if f["pool"] == POOL_ENTRY:
            position = (f["target"] // ROW_BYTES) % 2 + k
            return f["pool"], f["entries"][position // 2] * 2 + position % 2
        return f["pool"], f["slot"] * 8 + k

    def expect(self, rows):
        f = self.fields
        header = {"source_tile": TILE, "dest_tile": f["dest_tile"], "incarnation": f["incarnation"],
                  "error": f["error"], "failure": f["failure"]}
        self.payload = None  # bytes of the payload, placed at the reply's target
        self.drop = False
        if f["kind"] == DATA:
            header.update(opcode=OP_COH_REPLY, sub_op=SUB_DATA, target=f["target"], req_tag=f["req_tag"],
                          req_gen=f["req_gen"], home_tag=f["home_tag"], home_gen=f["home_gen"],
                          home_inc=INCARNATION)
            if not f["failure"]:
                header.update(length=LINE_BYTES - 1, grant=f["grant"], word_poison=f["word_poison"])
                self.payload = self.read_bytes(rows, f["target"], LINE_BYTES)
        elif f["kind"] == PUT_ACK:
            header.update(opcode=OP_COH_REPLY, sub_op=SUB_PUT_ACK, target=f["target"], req_tag=f["req_tag"],
                          req_gen=f["req_gen"])
        elif f["kind"] == RDATA:
            header.update(opcode=OP_RDATA, length=f["length"], domain=f["domain"], core_tag=f["core_tag"],
                          core=f["core"])
            if f["core"]:
                header.update(target=f["target"])
            else:
                header.update(dest_tile=f["return_addr"] >> 32 & 0x7F, target=f["return_addr"],
                              ack_addr=f["ack_addr"])
            if not f["failure"]:
                self.payload = self.read_bytes(rows, f["target"], f["length"] + 1)
        else:
            header.update(opcode=OP_ACK, length=f["length"], domain=f["domain"], core_tag=f["core_tag"],
                          core=f["core"])
            if not f["core"]:
                header.update(dest_tile=f["ack_addr"] >> 32 & 0x7F, target=f["ack_addr"])
                self.drop = f["ack_addr"] == 0
        self.header = header
        self.target = header.get("target", 0)
        self.flits = 1
        if self.payload is not None:
            self.flits += rows_spanned(self.target, len(self.payload) - 1)

    def read_bytes(self, rows, address, count):
        data = []
        for i in range(count):
            k = (address + i) // ROW_BYTES - address // ROW_BYTES
            row = rows.read(*self.source_row(k))
            data.append(row >> 8 * ((address + i) % ROW_BYTES) & 0xFF)
        return data

    def check(self, flits, errors, where):
        if len(flits) != self.flits:
            errors.append(f"{where}: {len(flits)} flits, expected {self.flits}")
            return
        got = unpack_header(flits[0])
        want = unpack_header(pack_header(self.header))
        for name, value in want.items():
            if got[name] != value:
                errors.append(f"{where}: header {name} {got[name]:#x}, expected {value:#x}")
        if self.payload is None:
            return
        base = self.target // ROW_BYTES * ROW_BYTES
        for i, byte in enumerate(self.payload):
            offset = self.target + i - base
            flit = flits[1 + offset // ROW_BYTES]
            lane = offset % ROW_BYTES
            if flit >> 8 * lane & 0xFF != byte:
                errors.append(f"{where}: payload byte {i} in flit {offset // ROW_BYTES} lane {lane} is "
                              f"{flit >> 8 * lane & 0xFF:#x}, expected {byte:#x}")
                return


class Rows:
    """Row buffer contents, random and fixed for a run."""

    def __init__(self, rng):
        self.rng = rng
        self.rows = {}

    def read(self, pool, index):
        key = (pool, index)
        if key not in self.rows:
            self.rows[key] = self.rng.getrandbits(ROW_BYTES * 8)
        return self.rows[key]


class Generator:
    """Random replies, each kind with the fields its source fills in."""

    def __init__(self, rng, rows):
        self.rng = rng
        self.rows = rows
        self.failure_rate = 0.15

    def dram_span(self, length=None):
        rng = self.rng
        length = length or rng.choice([1, 8, 32, 64, rng.randint(1, 256), 256])
        block = rng.getrandbits(31) * BLOCK_BYTES
        start = rng.randint(0, BLOCK_BYTES - length)
        return block + start, length - 1

    def tile_address(self, length):
        rng = self.rng
        tile = rng.choice([t for t in range(128) if t != TILE])
        offset = rng.getrandbits(24) * BLOCK_BYTES + rng.randint(0, BLOCK_BYTES - 1 - length)
        return 1 << 39 | tile << 32 | offset

    def reply(self, source, kind=None, **overrides):
        rng = self.rng
        if kind is None:
            kind = rng.choice([DATA, PUT_ACK, RDATA, ACK] if source == ENTRIES else [RDATA, ACK])
        fields = {
            "kind": kind,
            "failure": int(rng.random() < self.failure_rate),
            "dest_tile": rng.choice([t for t in range(128) if t != TILE]),
            "domain": rng.randint(0, 15),
            "core_tag": rng.randint(0, 255),
            "incarnation": rng.randint(0, 255),
            "req_tag": rng.randint(0, 15),
            "req_gen": rng.randint(0, 15),
            "home_tag": rng.randint(0, 31),
            "home_gen": rng.randint(0, 15),
            "grant": rng.randint(1, 3),
            "word_poison": rng.choice([0, 0, rng.randint(0, 255)]),
            "entries": [rng.randint(0, 31) for _ in range(4)],
            "slot": rng.randint(0, 23),
        }
        fields["error"] = fields["failure"] and int(rng.random() < 0.8)
        if kind in (DATA, PUT_ACK):
            fields["target"] = rng.getrandbits(33) * LINE_BYTES
            fields["length"] = LINE_BYTES - 1 if kind == DATA else 0
        else:
            fields["target"], fields["length"] = self.dram_span(overrides.pop("bytes", None))
            fields["core"] = int(rng.random() < 0.25)
            fields["ack_addr"] = self.tile_address(8) if rng.random() < 0.8 else 0
            if kind == RDATA:
                fields["return_addr"] = self.tile_address(fields["length"])
        fields["pool"] = POOL_ENTRY if source == ENTRIES else (POOL_READ if kind == RDATA else POOL_WRITE)
        fields.update(overrides)
        if fields["kind"] == RDATA and not fields["failure"]:
            fields["rows"] = rows_spanned(fields["target"], fields["length"])
        elif fields["kind"] == DATA and not fields["failure"]:
            fields["rows"] = 2
        if source == ENTRIES and fields["pool"] == POOL_ENTRY:
            # a packet's lines have entries of their own
            fields["entries"] = rng.sample(range(32), 4)
        return Reply(source, fields, self.rows)


class Harness:
    """Plays the entries, the slots, the row buffers and the link, once per cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rows = Rows(random.Random(seed * 3 + 1))
        self.gen = Generator(random.Random(seed * 5 + 2), self.rows)
        self.errors = []
        self.cycle = 0
        self.rst = 0
        self.reset_age = 0
        self.queues = [deque(), deque()]  # replies still to offer, per source
        self.offers = [None, None]
        self.offer_rate = [0.7, 0.7]
        self.read_ready_rate = 0.7
        self.flit_ready_rate = 0.7
        self.read_pending = None  # row to return next cycle
        self.order = deque()  # replies taken, in order
        self.owed = [deque(), deque()]  # replies taken and not yet sent, per source
        self.packet = []
        self.packet_cycles = []
        self.done = 0
        self.flit_cycles = []
        self.bubbles = 0
        assert len(dut.entry_request) == sum(width for _, width in REPLY_FIELDS), "reply record width"
        dut.tile_id_i.value = TILE
        dut.incarnation_i.value = INCARNATION
        self.drive_idle()
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

    def drive_idle(self):
        dut = self.dut
        dut.rst_ni.value = self.rst
        for name in SOURCES:
            getattr(dut, f"{name}_valid").value = 0
            getattr(dut, f"{name}_request").value = 0
        dut.read_ready.value = 0
        dut.read_rvalid.value = 0
        dut.read_rdata.value = 0
        dut.flit_ready.value = 0

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def idle(self):
        return not any(self.queues) and self.offers == [None, None] and not self.order and not any(self.owed)

    def reset_state(self):
        for queue in self.queues:
            queue.clear()
        self.offers = [None, None]
        self.read_pending = None
        self.order.clear()
        for owed in self.owed:
            owed.clear()
        self.packet = []
        self.packet_cycles = []

    # ONE CYCLE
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
        rng = self.rng
        running = self.rst == 1
        dut.rst_ni.value = self.rst
        for source, name in enumerate(SOURCES):
            if self.offers[source] is None and running and self.queues[source]:
                if rng.random() < self.offer_rate[source]:
                    self.offers[source] = self.queues[source].popleft()
            offer = self.offers[source]
            getattr(dut, f"{name}_valid").value = int(offer is not None)
            getattr(dut, f"{name}_request").value = offer.value if offer else 0
        if self.read_pending is not None:
            dut.read_rvalid.value = 1
            dut.read_rdata.value = self.rows.read(*self.read_pending)
        else:
            dut.read_rvalid.value = 0
        self.read_pending = None
        self.read_ready = int(running and rng.random() < self.read_ready_rate)
        dut.read_ready.value = self.read_ready
        self.flit_ready = int(running and rng.random() < self.flit_ready_rate)
        dut.flit_ready.value = self.flit_ready

    def sample(self):
        dut = self.dut
        in_reset = self.rst == 0
        if in_reset and self.reset_age == 0:
            return
        ready = [int(dut.entry_ready.value), int(dut.slot_ready.value)]
        sent = [int(dut.entry_sent.value), int(dut.slot_sent.value)]
        flit_valid = int(dut.flit_valid.value)
        if in_reset:
            if any(ready) or flit_valid or int(dut.read_valid.value):
                self.error(f"port open in reset: ready {ready}, flit {flit_valid}")
            return

        # replies taken, in round robin when both wait
        taken = [self.offers[s] is not None and ready[s] for s in range(2)]
        if all(taken):
            self.error("both replies taken in one cycle")
        for source in range(2):
            if taken[source]:
                reply = self.offers[source]
                self.offers[source] = None
                self.order.append(reply)
                self.owed[source].append(reply)

        # row reads
        if int(dut.read_valid.value) and self.read_ready:
            self.read_pending = (int(dut.read_pool.value), int(dut.read_index.value))

        # flits
        tail_source = None
        if flit_valid and self.flit_ready:
            head = int(dut.flit_head.value)
            tail = int(dut.flit_tail.value)
            if int(dut.flit_poison.value):
                self.error("poisoned flit")
            if head != (not self.packet):
                self.error(f"head bit {head} with {len(self.packet)} flits of a packet open")
            self.packet.append(int(dut.flit_data.value))
            self.packet_cycles.append(self.cycle)
            self.flit_cycles.append(self.cycle)
            if tail:
                tail_source = self.packet_done()

        # sent pulses
        for source, name in enumerate(SOURCES):
            if not sent[source]:
                continue
            if not self.owed[source]:
                self.error(f"{name} sent with nothing owed")
                continue
            reply = self.owed[source][0]
            if reply.drop:
                # a reply with no packet counts as sent once the replies before it have left
                if self.order and self.order[0] is reply:
                    self.order.popleft()
                else:
                    self.error(f"{name} dropped ACK sent out of order")
            elif tail_source != source:
                self.error(f"{name} sent without its tail leaving")
            tag = int(getattr(dut, f"{name}_sent_tag").value)
            if tag != reply.tag:
                self.error(f"{name} sent tag {tag}, expected {reply.tag}")
            self.owed[source].popleft()
        if tail_source is not None and not sent[tail_source]:
            self.error(f"{SOURCES[tail_source]} reply tail left without sent")

    def packet_done(self):
        flits, cycles = self.packet, self.packet_cycles
        self.packet, self.packet_cycles = [], []
        while self.order and self.order[0].drop:
            self.error("a dropped ACK was passed by a later reply")
            self.order.popleft()
        if not self.order:
            self.error("packet with no reply taken")
            return None
        reply = self.order.popleft()
        reply.check(flits, self.errors, f"cycle {self.cycle} {SOURCES[reply.source]} reply")
        self.bubbles += cycles[-1] - cycles[0] + 1 - len(cycles)
        self.done += 1
        return reply.source

    async def reset(self, cycles=3):
        self.rst = 0
        for _ in range(cycles):
            await self.step()
        self.reset_state()
        self.rst = 1

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.idle():
                for _ in range(4):
                    await self.step()
                return
        self.error("replies still owed at the end")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def start(dut, seed):
    harness = Harness(dut, seed)
    await harness.reset(5)
    return harness


@cocotb.test()
async def each_kind(dut):
    """Every kind from each source it comes from, with and without failure, every lane pairing."""
    harness = await start(dut, 11)
    gen = harness.gen
    harness.offer_rate = [1.0, 1.0]
    for failure in (0, 1):
        for kind in (DATA, PUT_ACK, RDATA, ACK):
            harness.queues[ENTRIES].append(gen.reply(ENTRIES, kind, failure=failure))
        for kind in (RDATA, ACK):
            harness.queues[SLOTS].append(gen.reply(SLOTS, kind, failure=failure))
    for core in (0, 1):
        harness.queues[SLOTS].append(gen.reply(SLOTS, ACK, failure=0, core=core, ack_addr=0))
    for read_lane in (0, 1, 17, 31):
        for return_lane in (0, 5, 17, 31):
            for length in (1, 32, 33, 200):
                target = 0x1234500 + read_lane
                if read_lane + length > BLOCK_BYTES:
                    continue
                return_addr = 1 << 39 | 3 << 32 | 0x8800 + return_lane
                for source in (ENTRIES, SLOTS):
                    harness.queues[source].append(gen.reply(
                        source, RDATA, failure=0, core=0, target=target, length=length - 1,
                        return_addr=return_addr))
    await harness.run_until_idle()
    harness.finish()


async def random_run(harness, seed, packets, reset_every=None):
    harness.rng = random.Random(seed)
    harness.gen = Generator(random.Random(seed * 5 + 2), harness.rows)
    await harness.reset(5)
    gen = harness.gen
    rng = random.Random(seed)
    for _ in range(packets):
        source = rng.choice([ENTRIES, SLOTS])
        harness.queues[source].append(gen.reply(source))
    done = harness.done
    cycles = 0
    while not harness.idle() and cycles < 40 * packets:
        if reset_every and rng.random() < 1 / reset_every:
            await harness.reset(rng.randint(1, 4))
            for _ in range(rng.randint(5, 40)):
                source = rng.choice([ENTRIES, SLOTS])
                harness.queues[source].append(gen.reply(source))
        harness.offer_rate = [rng.choice([0.2, 0.7, 1.0]) for _ in range(2)]
        harness.read_ready_rate = rng.choice([0.3, 0.8, 1.0])
        harness.flit_ready_rate = rng.choice([0.2, 0.6, 1.0])
        for _ in range(rng.randint(1, 60)):
            await harness.step()
            cycles += 1
    await harness.run_until_idle()
    harness.dut._log.info(f"seed {seed}: {harness.done - done} replies by cycle {harness.cycle}")
    harness.finish()
    assert harness.done > done


@cocotb.test()
async def random_backpressure(dut):
    """Random replies from both sources, random offers, row stalls and link stalls."""
    harness = await start(dut, 1)
    for seed in (1, 2, 3):
        await random_run(harness, seed, 400)


@cocotb.test()
async def reset_under_traffic(dut):
    """Resets at random cycles while replies are in flight, then traffic again."""
    harness = await start(dut, 7)
    await random_run(harness, 7, 800, reset_every=150)


@cocotb.test()
async def full_rate(dut):
    """256-byte RDATAs and DATAs from both sources with no stall: no bubble, one flit per cycle."""
    harness = await start(dut, 21)
    gen = harness.gen
    harness.offer_rate = [1.0, 1.0]
    harness.read_ready_rate = 1.0
    harness.flit_ready_rate = 1.0
    gen.failure_rate = 0
    for i in range(60):
        harness.queues[SLOTS].append(gen.reply(SLOTS, RDATA, bytes=256))
        harness.queues[ENTRIES].append(gen.reply(ENTRIES, RDATA if i % 2 else DATA, bytes=256))
    await harness.run_until_idle()
    harness.finish()
    first, last = harness.flit_cycles[0], harness.flit_cycles[-1]
    rate = len(harness.flit_cycles) / (last - first + 1)
    dut._log.info(f"{len(harness.flit_cycles)} flits in {last - first + 1} cycles, {harness.bubbles} bubbles")
    assert harness.bubbles == 0, f"{harness.bubbles} idle cycles inside packets"
    assert rate >= 0.97, f"flit rate {rate:.3f} below one per cycle"
