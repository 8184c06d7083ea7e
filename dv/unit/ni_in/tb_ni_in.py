"""NI-in unit tests: packet streams in, a bank and line model behind, every output against the model."""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ni_in_model import (
    BOP_ACK_ADD,
    BOP_READ,
    BOP_WRITE,
    COMMAND,
    COUNTER,
    ECC,
    KIND_SCRATCHPAD,
    OKAY,
    QUEUE,
    SCRATCHPAD,
    BankOp,
    CoreReply,
    LineMemory,
    NiInModel,
    Region,
    row_key,
)
from packets import ACK, RDATA, READ, ROW, WRITE, Flit, Header, Packet, build, cut, window

TILE = 5
INCARNATION = 0x3C
OTHER = 9  # a remote tile
THIRD = 12  # another remote tile


def table_incarnation(tile):
    """The bench's incarnation table entry for a tile."""
    return (37 * tile + 11) & 0xFF
DOMAIN = 3

# Regions of the own window: scratchpad A (way 1), B (way 2), counters (way 3), command and queue
# lines (way 4), read-only (way 5), another domain's (way 6).
SPM_A = window(TILE, 0x0000_8000)
SPM_B = window(TILE, 0x0001_0000)
COUNTERS = window(TILE, 0x0001_8000)
EVENTS = window(TILE, 0x0002_0000)
READ_ONLY = window(TILE, 0x0002_8000)
FOREIGN = window(TILE, 0x0003_0000)
RDATA_AREA = window(TILE, 0x0003_8000)
COUNTER_LINES = 16


def regions():
    return [
        Region(base=SPM_A, size_log2=13, way=1, owner=DOMAIN),
        Region(base=SPM_B, size_log2=12, way=2, owner=DOMAIN),
        Region(base=COUNTERS, size_log2=10, way=3, owner=DOMAIN),
        Region(base=EVENTS, size_log2=10, way=4, owner=DOMAIN),
        Region(base=READ_ONLY, size_log2=10, way=5, owner=DOMAIN, remote_perm=2),
        Region(base=FOREIGN, size_log2=10, way=6, owner=DOMAIN + 1),
        Region(base=RDATA_AREA, size_log2=12, way=7, owner=DOMAIN),
        Region(base=window(OTHER, 0), size_log2=20, kind=2, way=0, owner=DOMAIN),
    ]


def queue_line(addr, way):
    bank, bank_set, _, _ = row_key(addr, way)
    return (bank, bank_set, way)


def counter(index):
    return COUNTERS + 64 * index


def initial_memory(rng):
    memory = LineMemory()
    table = regions()
    for region in table[:7]:
        lines = (1 << region.size_log2) // 64
        for line in range(lines):
            addr = region.base + 64 * line
            memory.set_line(addr, region.way, SCRATCHPAD, rng.getrandbits(256), rng.getrandbits(256))
    for index in range(COUNTER_LINES):
        memory.set_line(counter(index), 3, COUNTER, rng.getrandbits(40), rng.getrandbits(256))
    memory.set_line(EVENTS, 4, COMMAND)
    memory.set_line(EVENTS + 64, 4, QUEUE)
    return memory


class Bench:
    """One tile's NI-in against the bank model; checks everything against NiInModel at the end."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.bank_ready_rate = 0.8
        self.out_ready_rate = 0.8
        self.gap_rate = 0.2
        self.latency = (1, 8)
        self.out_blocked = False
        self.follow_ready_rate = 1.0
        self.epoch = 0
        self.clock_started = False
        self.clear()

    def clear(self):
        self.request_queue = deque()
        self.reply_queue = deque()
        self.request_flit = None
        self.reply_flit = None
        self.bank_fifos = [deque() for _ in range(8)]
        self.bank_turn = 0
        self.rsp_now = None
        self.seen_request_ops = []
        self.request_done = []
        self.reply_heads_early = []
        self.seen_reply_writes = []
        self.reply_write_done = []
        self.seen_adds = []
        self.out_flits = []
        self.core = []
        self.errors = []
        self.add_order_faults = []
        self.reply_in_stalls = 0
        self.reservations = []
        self.reserved_sides = []
        self.engine_lines = []
        self.reserved_used = 0
        self.follow_queue = deque()
        self.seen_follow_ops = []

    # SETUP
    async def start(self, memory):
        dut = self.dut
        self.memory = memory
        dut.tile_id_i.value = TILE
        dut.incarnation_i.value = INCARNATION
        dut.inc_table_i.value = sum(table_incarnation(tile) << (8 * tile) for tile in range(128))
        self.idle_inputs()
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
            self.clock_started = True
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.region_write.value = 0
        dut.region_index.value = 0
        dut.region_entry.value = 0
        for prefix in ("request", "reply"):
            getattr(dut, f"{prefix}_valid").value = 0
            getattr(dut, f"{prefix}_head").value = 0
            getattr(dut, f"{prefix}_tail").value = 0
            getattr(dut, f"{prefix}_poison").value = 0
            getattr(dut, f"{prefix}_data").value = 0
        dut.out_ready.value = 0
        dut.bank_ready.value = 0
        dut.rsp_valid.value = 0
        dut.rsp_rtag.value = 0
        dut.rsp_resp.value = 0
        dut.rsp_data.value = 0
        dut.follow_reserve_ready.value = 1
        dut.follow_valid.value = 0
        dut.follow_record.value = 0
        dut.lookup_epoch.value = 0

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.request_valid.value = 0
        dut.reply_valid.value = 0
        dut.rsp_valid.value = 0
        for index, region in enumerate(regions()):
            dut.region_write.value = 1
            dut.region_index.value = index
            dut.region_entry.value = region.pack()
            await ReadOnly()
            assert int(dut.request_ready.value) == 0, "request input open in reset"
            assert int(dut.reply_ready.value) == 0, "reply input open in reset"
            await FallingEdge(dut.clk_i)
        dut.region_write.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
        # The first cycle with the reset released starts at this edge.
        dut.rst_ni.value = 1
        self.clear()

    # ONE CYCLE
    def drive(self):
        dut = self.dut
        rng = self.rng
        for prefix in ("request", "reply"):
            queue = self.request_queue if prefix == "request" else self.reply_queue
            current = self.request_flit if prefix == "request" else self.reply_flit
            if current is None and queue and rng.random() >= self.gap_rate:
                current = queue.popleft()
            if prefix == "request":
                self.request_flit = current
            else:
                self.reply_flit = current
            getattr(dut, f"{prefix}_valid").value = int(current is not None)
            if current is not None:
                getattr(dut, f"{prefix}_head").value = current.head
                getattr(dut, f"{prefix}_tail").value = current.tail
                getattr(dut, f"{prefix}_poison").value = current.poison
                getattr(dut, f"{prefix}_data").value = current.data
        dut.lookup_epoch.value = self.epoch
        dut.bank_ready.value = int(rng.random() < self.bank_ready_rate)
        dut.out_ready.value = int(not self.out_blocked and rng.random() < self.out_ready_rate)
        dut.follow_reserve_ready.value = int(rng.random() < self.follow_ready_rate)
        dut.follow_valid.value = int(bool(self.follow_queue))
        if self.follow_queue:
            dut.follow_record.value = self.follow_queue[0]

        # One response a cycle, round robin over banks whose head is due
        self.rsp_now = None
        for step in range(8):
            bank = (self.bank_turn + step) % 8
            fifo = self.bank_fifos[bank]
            if fifo and fifo[0][0] <= self.cycle:
                self.rsp_now = fifo.popleft()
                self.bank_turn = (bank + 1) % 8
                break
        dut.rsp_valid.value = int(self.rsp_now is not None)
        if self.rsp_now is not None:
            _, rtag, resp, data, _ = self.rsp_now
            dut.rsp_rtag.value = rtag
            dut.rsp_resp.value = resp
            dut.rsp_data.value = data

    def sample(self):
        dut = self.dut
        if int(dut.request_valid.value) and int(dut.request_ready.value):
            self.request_flit = None
        if int(dut.reply_valid.value):
            if int(dut.reply_ready.value):
                self.reply_flit = None
            else:
                self.reply_in_stalls += 1
        if self.rsp_now is not None:
            assert int(dut.rsp_ready.value) == 1, "bank response not taken"
            kind, index = self.rsp_now[4]
            if kind == "reply":
                self.reply_write_done[index] = True
            elif kind == "request":
                self.request_done[index] = True
        if int(dut.follow_reserve.value) and int(dut.follow_reserve_ready.value):
            self.reservations.append(int(dut.follow_reserve_bank.value))
        if int(dut.follow_valid.value) and int(dut.follow_ready.value):
            self.follow_queue.popleft()
        if int(dut.bank_valid.value) and int(dut.bank_ready.value):
            self.take_op()
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            assert int(dut.out_cls.value) == 1, "reply output flit not of the reply class"
            flit = Flit(int(dut.out_head.value), int(dut.out_tail.value), int(dut.out_poison.value),
                        int(dut.out_data.value))
            if flit.head:
                self.reply_heads_early.append(list(self.request_done))
            self.out_flits.append(flit)
        if int(dut.core_valid.value):
            self.core.append(CoreReply(int(dut.core_error.value), int(dut.core_tag.value),
                                       int(dut.core_data.value)))
        if int(dut.err_valid.value):
            self.errors.append((int(dut.err_cls.value), int(dut.err_addr.value),
                                int(dut.err_source.value)))

    def take_op(self):
        dut = self.dut
        assert int(dut.bank_cached.value) == 0, "NI-in op marked cached"
        op = BankOp(int(dut.bank_op.value), int(dut.bank_bank.value), int(dut.bank_set.value),
                    int(dut.bank_way.value), int(dut.bank_row.value), int(dut.bank_tag.value),
                    int(dut.bank_owner.value), int(dut.bank_strb.value), int(dut.bank_data.value))
        rtag = int(dut.bank_rtag.value)
        reserved = not rtag >> 7 and (rtag >> 3) & 1
        if reserved:
            assert op.op == BOP_WRITE and op.row == 0 and op.strb in (0xFF, 0xFF00), "reserved op shape"
            assert len(self.reservations) > self.reserved_used, "op issued without its entry"
            assert self.reservations[self.reserved_used] == op.bank, "entry reserved in another bank"
            self.reserved_used += 1
            self.reserved_sides.append(op.data >> 192)
        resp, data = self.memory.apply(op, reserved)
        track = ("add", None)
        if rtag >> 7 and (rtag >> 5) & 1:
            track = ("follow", None)
            self.seen_follow_ops.append((op, rtag & 1))
            # The record counts as pending for its descriptor line while its op is offered
            assert int(dut.engine_busy.value) == 1, "follow-on op taken while the engine shows no record"
            self.engine_lines.append((int(dut.engine_way.value), int(dut.engine_set.value)))
        elif rtag >> 7:
            if op.op == BOP_ACK_ADD:
                self.seen_adds.append((op, list(self.reply_write_done)))
            else:
                track = ("reply", len(self.seen_reply_writes))
                self.seen_reply_writes.append(op)
                self.reply_write_done.append(False)
        else:
            track = ("request", len(self.seen_request_ops))
            self.seen_request_ops.append(op)
            self.request_done.append(False)
        fifo = self.bank_fifos[op.bank]
        due = max([self.cycle + self.rng.randint(*self.latency)] + [entry[0] for entry in fifo])
        fifo.append((due, rtag, resp, data, track))

    async def step(self):
        """Drive this cycle's inputs at the falling edge, sample its handshakes, move on."""
        self.drive()
        await ReadOnly()
        self.sample()
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1

    def busy(self):
        return (self.request_queue or self.reply_queue or self.request_flit or self.reply_flit
                or any(self.bank_fifos) or self.follow_queue)

    async def run(self, request_packets, reply_packets, model, limit=20000, settle=60):
        for packet in request_packets:
            self.request_queue.extend(packet.flits)
        for packet in reply_packets:
            self.reply_queue.extend(packet.flits)
        expected_out = sum(len(flits) for flits in model.replies)
        start = self.cycle
        quiet = 0
        while quiet < settle:
            await self.step()
            assert self.cycle - start < limit, (
                f"watchdog: {len(self.request_queue)} request and {len(self.reply_queue)} reply "
                f"flits left, {len(self.out_flits)} of {expected_out} reply flits out")
            done = not self.busy() and len(self.out_flits) >= expected_out
            quiet = quiet + 1 if done else 0

    # CHECKS
    def check(self, model):
        assert [op.key() for op in self.seen_request_ops] == [op.key() for op in model.request_ops], \
            self.diff("request-class bank ops", self.seen_request_ops, model.request_ops)
        assert [op.key() for op in self.seen_reply_writes] == [op.key() for op in model.reply_writes], \
            self.diff("reply-class writes", self.seen_reply_writes, model.reply_writes)
        seen_adds = Counter(op.key() for op, _ in self.seen_adds)
        expected_adds = Counter(op.key() for op, _ in model.reply_adds)
        assert seen_adds == expected_adds, f"counter adds differ: {seen_adds} vs {expected_adds}"
        self.check_add_order(model)
        for number, (done, mark) in enumerate(zip(self.reply_heads_early, model.reply_marks)):
            assert len(done) >= mark and all(done[:mark]), \
                f"reply {number} left before the bank ops of its request answered"

        self.check_replies(model)
        assert self.core == model.core, f"core completions differ:\n{self.core}\n{model.core}"
        assert sorted(self.errors) == sorted(model.errors), \
            f"error reports differ:\n{sorted(self.errors)}\n{sorted(model.errors)}"
        assert self.memory.rows == model.memory.rows, self.memory_diff(model)
        assert self.memory.sticky == model.memory.sticky, "counter sticky errors differ"
        assert len(self.reservations) == model.reservations, \
            f"{len(self.reservations)} follow-on entries reserved, {model.reservations} expected"

    def check_add_order(self, model):
        """An RDATA's counter add leaves only after every write of that packet has answered."""
        index_of = {id(op): index for index, op in enumerate(model.reply_writes)}
        pending = list(model.reply_adds)
        for op, done in self.seen_adds:
            for position, (expected, writes) in enumerate(pending):
                if expected.key() == op.key():
                    for write in writes:
                        index = index_of[id(write)]
                        assert index < len(done) and done[index], "counter add before its data landed"
                    del pending[position]
                    break

    def out_packets(self):
        packets = []
        current = []
        for flit in self.out_flits:
            current.append(flit)
            if flit.tail:
                packets.append(current)
                current = []
        assert not current, "reply output ended inside a packet"
        return packets

    def check_replies(self, model):
        packets = self.out_packets()
        assert len(packets) == len(model.replies), \
            f"{len(packets)} replies sent, {len(model.replies)} expected"
        for number, (seen, expected) in enumerate(zip(packets, model.replies)):
            assert len(seen) == len(expected), f"reply {number}: {len(seen)} flits, {len(expected)} expected"
            assert seen[0] == expected[0], \
                f"reply {number} header:\n{Header.unpack(seen[0].data)}\n{Header.unpack(expected[0].data)}"
            header = Header.unpack(expected[0].data)
            lane = header.target % ROW
            for index, (got, want) in enumerate(zip(seen[1:], expected[1:])):
                assert (got.head, got.tail, got.poison) == (want.head, want.tail, want.poison), \
                    f"reply {number} flit {index} framing or poison"
                if want.poison:
                    continue
                mask = 0
                for out_lane in range(ROW):
                    offset = index * ROW + out_lane - lane
                    if 0 <= offset <= header.length:
                        mask |= 0xFF << (8 * out_lane)
                assert got.data & mask == want.data & mask, f"reply {number} flit {index} data"

    def split_deliveries(self):
        """Take the RDATA packets (queue deliveries) out of the reply stream; checks their framing."""
        packets = self.out_packets()
        is_delivery = [Header.unpack(p[0].data).opcode == RDATA for p in packets]
        deliveries = [p for p, flag in zip(packets, is_delivery) if flag]
        self.out_flits = [flit for p, flag in zip(packets, is_delivery) if not flag for flit in p]
        self.reply_heads_early = [
            done for done, flag in zip(self.reply_heads_early, is_delivery) if not flag
        ]
        return deliveries

    @staticmethod
    def diff(what, seen, expected):
        for index, (got, want) in enumerate(zip(seen, expected)):
            if got.key() != want.key():
                return f"{what}: first difference at {index}:\n{got}\n{want}"
        return f"{what}: {len(seen)} seen, {len(expected)} expected"

    def memory_diff(self, model):
        for key in sorted(set(self.memory.rows) | set(model.memory.rows)):
            if self.memory.rows.get(key) != model.memory.rows.get(key):
                return f"row {key} differs"
        return "rows differ"


# PACKET MAKERS
class Traffic:
    def __init__(self, rng):
        self.rng = rng
        self.tag = 0

    def header(self, fields, overrides):
        base = dict(dest_tile=TILE, source_tile=OTHER, domain=DOMAIN, incarnation=INCARNATION)
        base.update(fields)
        base.update(overrides)
        return Header(**base)

    def next_tag(self, core):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag if core else 0

    def span(self, base, size, max_bytes=256):
        """A random byte range inside one 256-byte block of a region."""
        block = base + 256 * self.rng.randrange(size // 256)
        length = self.rng.randint(1, max_bytes)
        offset = self.rng.randrange(256 - length + 1)
        return block + offset, length

    def write(self, target, length, ack=0, core=0, payload=None, **fields):
        if payload is None:
            payload = bytes(self.rng.getrandbits(8) for _ in range(length))
        header = self.header(dict(opcode=WRITE, length=length - 1, target=target, ack_addr=ack,
                                  core=core, core_tag=self.next_tag(core)), fields)
        return build(header, payload, label="write")

    def read(self, target, length, ret, ack=0, core=0, **fields):
        header = self.header(dict(opcode=READ, length=length - 1, target=target, return_addr=ret,
                                  ack_addr=ack, core=core, core_tag=self.next_tag(core)), fields)
        return build(header, label="read")

    def ack(self, target, count, failure=0, core=0, **fields):
        header = self.header(dict(opcode=ACK, length=count - 1, target=target, failure=failure,
                                  error=failure, core=core, core_tag=self.next_tag(core)), fields)
        return build(header, label="ack")

    def rdata(self, target, length, ack=0, failure=0, core=0, data_flits=True, **fields):
        payload = bytes(self.rng.getrandbits(8) for _ in range(length))
        header = self.header(dict(opcode=RDATA, length=length - 1, target=target, ack_addr=ack,
                                  failure=failure, error=failure, core=core,
                                  core_tag=self.next_tag(core)), fields)
        return build(header, payload, data_flits=data_flits, label="rdata")

    def remote_ack(self):
        return window(OTHER, 0x100 + 64 * self.rng.randrange(16))


def model_for(memory, requests, replies):
    model = NiInModel(TILE, INCARNATION, regions(), memory.copy())
    for packet in requests:
        model.request(packet.flits)
    for packet in replies:
        model.reply(packet.flits)
    return model


async def run_case(bench, memory, requests, replies, **kwargs):
    model = model_for(memory, requests, replies)
    start = bench.cycle
    await bench.run(requests, replies, model, **kwargs)
    bench.check(model)
    bench.dut._log.info(
        "%d cycles: %d request ops, %d reply writes, %d adds, %d replies, %d core, %d errors",
        bench.cycle - start, len(bench.seen_request_ops), len(bench.seen_reply_writes),
        len(bench.seen_adds), len(model.replies), len(bench.core), len(bench.errors))
    return model


# TESTS
@cocotb.test()
async def write_cut_through_and_ack(dut):
    """WRITEs at every alignment with ack, core and no ack, then READs of what landed."""
    bench = Bench(dut, 11)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    requests = []
    for _ in range(60):
        target, length = traffic.span(SPM_A, 8192)
        kind = bench.rng.randrange(3)
        requests.append(traffic.write(target, length, ack=traffic.remote_ack() if kind == 0 else 0,
                                      core=int(kind == 1)))
    for _ in range(30):
        target, length = traffic.span(SPM_A, 8192)
        ret = window(OTHER, 0x4000 + bench.rng.randrange(256 - length + 1))
        requests.append(traffic.read(target, length, ret, core=int(bench.rng.random() < 0.3)))
    await run_case(bench, memory, requests, [])


@cocotb.test()
async def write_at_link_rate(dut):
    """Back-to-back 256-byte WRITEs with no backpressure land one flit a cycle."""
    bench = Bench(dut, 12)
    bench.gap_rate = 0.0
    bench.bank_ready_rate = 1.0
    bench.out_ready_rate = 1.0
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    requests = [traffic.write(SPM_A + 256 * index, 256, ack=traffic.remote_ack())
                for index in range(16)]
    start = bench.cycle
    await run_case(bench, memory, requests, [], settle=1)
    flits = 16 * 9
    elapsed = bench.cycle - start
    assert elapsed <= flits + 30, f"{flits} flits took {elapsed} cycles"
    dut._log.info("16 WRITEs of 256 bytes: %d flits in %d cycles", flits, elapsed)


@cocotb.test()
async def read_reply_space_under_backpressure(dut):
    """reply_out held: READs wait for reply space while replies keep landing."""
    bench = Bench(dut, 13)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    requests = []
    for _ in range(24):
        target, length = traffic.span(SPM_B, 4096)
        ret = window(OTHER, 0x8000 + bench.rng.randrange(256 - length + 1))
        requests.append(traffic.read(target, length, ret, ack=window(OTHER, 0x40)))
    replies = [traffic.ack(counter(bench.rng.randrange(COUNTER_LINES)), bench.rng.randint(1, 256))
               for _ in range(40)]
    model = model_for(memory, requests, replies)
    for packet in requests:
        bench.request_queue.extend(packet.flits)
    for packet in replies:
        bench.reply_queue.extend(packet.flits)
    bench.out_blocked = True
    for _ in range(600):
        await bench.step()
    assert not bench.reply_queue and bench.reply_flit is None, "replies waited on the reply output"
    assert bench.request_queue, "requests did not wait for reply space"
    assert Counter(op.key() for op, _ in bench.seen_adds) == Counter(
        op.key() for op, _ in model.reply_adds), "counter adds incomplete while reply_out held"
    bench.out_blocked = False
    await bench.run([], [], model)
    bench.check(model)


@cocotb.test()
async def counters_and_rdata(dut):
    """ACKs and failure ACKs into counters; RDATA to scratchpad with its local ack add."""
    bench = Bench(dut, 14)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    replies = []
    for _ in range(50):
        choice = bench.rng.randrange(4)
        if choice == 0:
            replies.append(traffic.ack(counter(bench.rng.randrange(COUNTER_LINES)) + 8 * bench.rng.randrange(8),
                                       bench.rng.randint(1, 256)))
        elif choice == 1:
            replies.append(traffic.ack(counter(bench.rng.randrange(COUNTER_LINES)), 64, failure=1))
        else:
            target, length = traffic.span(RDATA_AREA, 4096)
            ack = counter(bench.rng.randrange(COUNTER_LINES)) if choice == 2 else 0
            failure = int(bench.rng.random() < 0.15)
            replies.append(traffic.rdata(target, length, ack=ack, failure=failure,
                                         data_flits=not failure or bench.rng.random() < 0.5))
    await run_case(bench, memory, [], replies)


@cocotb.test()
async def core_replies(dut):
    """Core ACKs and RDATAs go to NI-out with their tag, error and row."""
    bench = Bench(dut, 15)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    replies = []
    for index in range(30):
        lane = bench.rng.randrange(32)
        length = bench.rng.randint(1, 32 - lane)
        target = window(TILE, 0x5000_0000 + 32 * index + lane)
        if index % 3 == 0:
            replies.append(traffic.ack(target, length, core=1, failure=int(index % 2)))
        else:
            failure = int(index % 5 == 0)
            replies.append(traffic.rdata(target, length, core=1, failure=failure,
                                         data_flits=not failure))
    poisoned = traffic.rdata(window(TILE, 0x5000_1000), 8, core=1)
    poisoned.flits[1].poison = 1
    replies.append(poisoned)
    stale = traffic.ack(window(TILE, 0x5000_2000), 8, core=1, incarnation=INCARNATION + 1)
    replies.append(stale)
    await run_case(bench, memory, [], replies)


@cocotb.test()
async def stale_poison_and_malformed(dut):
    """Every receive error of the specification, each followed by a good packet."""
    bench = Bench(dut, 16)
    memory = initial_memory(bench.rng)
    memory.queue_full.add(queue_line(EVENTS + 64, 4))
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    good_write = lambda: traffic.write(SPM_A + 64 * bench.rng.randrange(100), 32, ack=traffic.remote_ack())
    good_ack = lambda: traffic.ack(counter(bench.rng.randrange(COUNTER_LINES)), 16)
    requests = []
    bad_requests = [
        traffic.write(SPM_A, 64, opcode=7),
        traffic.write(SPM_A, 64, opcode=ACK),
        traffic.write(SPM_A, 64, dest_tile=TILE + 1),
        traffic.write(SPM_A + 0xF0, 32),  # crosses a 256-byte boundary
        traffic.write(window(TILE + 2, 0x100), 16, dest_tile=TILE),  # target outside dest window
        traffic.write(SPM_A, 16, ack=0x1234_0000),  # ack address outside a tile window
        traffic.read(SPM_A, 16, window(OTHER, 0x100), ack=window(OTHER + 1, 0x40)),  # ack tile
        traffic.read(SPM_A, 16, 0x2000),  # return address outside a tile window
        traffic.read(SPM_A, 64, window(OTHER, 0xE0)),  # return crosses a boundary
    ]
    long_length = traffic.write(SPM_A, 64)
    long_length.flits[0].data = long_length.header.copy(length=300).pack()
    bad_requests.append(long_length)
    short = traffic.write(SPM_A + 0x200, 96)
    short.flits = short.flits[:-1]
    short.flits[-1].tail = 1
    bad_requests.append(short)
    extra = traffic.write(SPM_A + 0x300, 32, ack=traffic.remote_ack())
    extra.flits[-1].tail = 0
    extra.flits.append(Flit(0, 1, 0, 0x1234))
    bad_requests.append(extra)
    no_data = traffic.write(SPM_A, 32)
    no_data.flits = [Flit(1, 1, 0, no_data.flits[0].data)]
    bad_requests.append(no_data)
    read_with_data = traffic.read(SPM_A, 16, window(OTHER, 0x100))
    read_with_data.flits = [Flit(1, 0, 0, read_with_data.flits[0].data), Flit(0, 1, 0, 5)]
    bad_requests.append(read_with_data)
    head_poison = traffic.write(SPM_A + 0x400, 64, ack=traffic.remote_ack())
    head_poison.flits[0].poison = 1
    bad_requests.append(head_poison)
    data_poison = traffic.write(SPM_A + 0x500, 96, ack=traffic.remote_ack())
    data_poison.flits[2].poison = 1
    bad_requests.append(data_poison)
    bad_requests.append(cut(traffic.write(SPM_A + 0x600, 256, ack=traffic.remote_ack()), 3))
    bad_requests.append(cut(traffic.write(SPM_A + 0x700, 256, core=1), 0))
    stray = [Flit(0, 0, 0, 0x55), Flit(0, 1, 0, 0x66)]
    requests.append(Packet(Header(), b"", stray, "stray"))
    # Protection faults with failure replies
    bad_requests += [
        traffic.write(READ_ONLY + 0x40, 32, ack=traffic.remote_ack()),
        traffic.write(FOREIGN + 0x40, 32, ack=traffic.remote_ack()),
        traffic.write(window(TILE, 0x0700_0000), 32, ack=traffic.remote_ack()),  # no region
        traffic.write(window(TILE, 0x8000_8000), 32, ack=traffic.remote_ack()),  # control alias
        traffic.write(0x0000_4000, 32, ack=traffic.remote_ack()),  # DRAM space
        traffic.write(EVENTS + 8, 8, ack=traffic.remote_ack()),  # command line
        traffic.write(EVENTS + 64, 8, ack=traffic.remote_ack()),  # full queue: failure, no error
        traffic.read(FOREIGN, 64, window(OTHER, 0x100)),
        traffic.read(window(TILE, 0x0700_0000), 8, window(OTHER, 0x100), core=1),
        traffic.read(EVENTS + 64, 8, window(OTHER, 0x100)),  # queue line read returns the row
        traffic.write(SPM_A + 0x800, 8, ack=traffic.remote_ack(), incarnation=0),  # not checked
    ]
    for packet in bad_requests:
        requests.append(packet)
        requests.append(good_write())

    replies = []
    bad_replies = [
        traffic.ack(counter(1), 8, opcode=WRITE),
        traffic.ack(counter(1), 8, incarnation=INCARNATION ^ 1),
        traffic.rdata(SPM_B, 32, ack=counter(2), incarnation=INCARNATION ^ 2),
        traffic.ack(counter(1), 8, dest_tile=1),
        traffic.rdata(RDATA_AREA + 0xF8, 16, ack=counter(2)),  # crosses
        traffic.ack(FOREIGN, 8),  # denied
        traffic.ack(SPM_A, 8),  # scratchpad line, not a counter
        traffic.ack(EVENTS, 8),  # command line
        traffic.ack(window(TILE, 0x0700_0000), 8),  # no region
        traffic.rdata(EVENTS + 8, 8, ack=counter(3)),  # command line (R7)
        traffic.rdata(EVENTS + 64, 8, ack=counter(3)),  # queue enqueue word (R7)
        traffic.rdata(READ_ONLY, 8, ack=counter(3)),  # no remote write permission
        traffic.rdata(RDATA_AREA + 0x100, 8, ack=SPM_A),  # ack line is no counter
        traffic.rdata(RDATA_AREA + 0x140, 8, ack=FOREIGN),  # ack denied
        traffic.rdata(RDATA_AREA + 0x180, 8, ack=window(OTHER, 0x40)),  # ack on another tile
    ]
    rdata_poison = traffic.rdata(RDATA_AREA + 0x200, 96, ack=counter(4))
    rdata_poison.flits[1].poison = 1
    bad_replies.append(rdata_poison)
    rdata_head_poison = traffic.rdata(RDATA_AREA + 0x300, 32, ack=counter(4))
    rdata_head_poison.flits[0].poison = 1
    bad_replies.append(rdata_head_poison)
    bad_replies.append(cut(traffic.rdata(RDATA_AREA + 0x400, 256, ack=counter(5)), 2))
    rdata_short = traffic.rdata(RDATA_AREA + 0x500, 80, ack=counter(5))
    rdata_short.flits = rdata_short.flits[:-1]
    rdata_short.flits[-1].tail = 1
    bad_replies.append(rdata_short)
    for packet in bad_replies:
        replies.append(packet)
        replies.append(good_ack())
    await run_case(bench, memory, requests, replies)


@cocotb.test()
async def read_of_uncorrectable_rows(dut):
    """A READ whose source rows are uncorrectable sends the affected flits poisoned."""
    bench = Bench(dut, 17)
    memory = initial_memory(bench.rng)
    for index in range(0, 64, 3):
        memory.bad_rows.add(row_key(SPM_B + 32 * index, 2))
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    requests = []
    for _ in range(30):
        target, length = traffic.span(SPM_B, 2048)
        ret = window(OTHER, 0x8000 + bench.rng.randrange(256 - length + 1))
        requests.append(traffic.read(target, length, ret))
    await run_case(bench, memory, requests, [])


@cocotb.test()
async def random_mix(dut):
    """Requests and replies of every kind, random timing and backpressure."""
    for seed in (21, 22, 23):
        bench = Bench(dut, seed)
        bench.bank_ready_rate = bench.rng.choice((0.3, 0.7, 1.0))
        bench.out_ready_rate = bench.rng.choice((0.2, 0.6, 1.0))
        bench.gap_rate = bench.rng.choice((0.0, 0.3))
        bench.latency = (1, bench.rng.choice((3, 12)))
        memory = initial_memory(bench.rng)
        await bench.start(memory.copy())
        traffic = Traffic(bench.rng)
        requests, replies = random_traffic(bench.rng, traffic, 120)
        await run_case(bench, memory, requests, replies)


def random_traffic(rng, traffic, count):
    requests = []
    replies = []
    for _ in range(count):
        choice = rng.randrange(6)
        if choice == 0:
            target, length = traffic.span(SPM_A, 8192)
            requests.append(traffic.write(target, length, ack=rng.choice((0, traffic.remote_ack())),
                                          core=int(rng.random() < 0.2)))
        elif choice == 1:
            target, length = traffic.span(SPM_A, 8192)
            ret = window(OTHER, 0x8000 + rng.randrange(256 - length + 1))
            requests.append(traffic.read(target, length, ret, core=int(rng.random() < 0.2)))
        elif choice == 2:
            replies.append(traffic.ack(counter(rng.randrange(COUNTER_LINES)), rng.randint(1, 256),
                                       failure=int(rng.random() < 0.1)))
        elif choice == 3:
            target, length = traffic.span(RDATA_AREA, 4096)
            replies.append(traffic.rdata(target, length, ack=counter(rng.randrange(COUNTER_LINES))))
        elif choice == 4:
            packet = traffic.write(SPM_A + 256 * rng.randrange(32), rng.randint(33, 256),
                                   ack=traffic.remote_ack())
            if len(packet.flits) > 2:
                packet.flits[rng.randrange(1, len(packet.flits))].poison = 1
            requests.append(packet)
        else:
            lane = rng.randrange(32)
            replies.append(traffic.rdata(window(TILE, 0x6000_0000 + lane), rng.randint(1, 32 - lane),
                                         core=1))
    return requests, replies


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset with packets half taken; traffic from the first cycle after reset is served."""
    bench = Bench(dut, 31)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    for round_number in range(3):
        requests, replies = random_traffic(bench.rng, traffic, 40)
        for packet in requests:
            bench.request_queue.extend(packet.flits)
        for packet in replies:
            bench.reply_queue.extend(packet.flits)
        for _ in range(bench.rng.randint(20, 120)):
            await bench.step()
        # Reset: the network drops what it still held for the tile
        memory = initial_memory(bench.rng)
        bench.memory = memory.copy()
        await bench.reset(cycles=2)
        requests, replies = random_traffic(bench.rng, traffic, 40)
        model = model_for(memory, requests, replies)
        bench.gap_rate = 0.0  # first flits offered in the first cycle after reset
        await bench.run(requests, replies, model)
        bench.check(model)
        bench.gap_rate = 0.2


@cocotb.test()
async def remote_write_latency(dut):
    """Cycles of the 64-byte remote write path through NI-in, with a fixed bank latency."""
    bench = Bench(dut, 41)
    bench.gap_rate = 0.0
    bench.bank_ready_rate = 1.0
    bench.out_ready_rate = 1.0
    bench.latency = (4, 4)  # crossbar queue to the D1 response
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    write = traffic.write(SPM_A + 0x40, 64, ack=traffic.remote_ack())
    ack = traffic.ack(counter(0), 64)
    model = model_for(memory, [write], [ack])
    bench.request_queue.extend(write.flits)
    bench.reply_queue.extend(ack.flits)
    start = bench.cycle
    write_reply = None
    ack_add = None
    while write_reply is None or ack_add is None:
        await bench.step()
        assert bench.cycle - start < 200, "watchdog"
        # Counted from the cycle both heads are offered to the cycle the output is seen
        if write_reply is None and bench.out_flits:
            write_reply = bench.cycle - 1 - start
        if ack_add is None and bench.seen_adds:
            ack_add = bench.cycle - 1 - start
    await bench.run([], [], model)
    bench.check(model)
    dut._log.info("WRITE head in to ACK out: %d cycles; ACK in to counter add on the bank port: %d cycles",
                  write_reply, ack_add)


# QUEUE FOLLOW-ON
SET_W = 9  # full size
FOLLOW_W = SET_W + 115


def follow_record(addr, way, value, deliver=0, from_entry=0, failure=0, owner=DOMAIN, line_set=0):
    return (line_set << 115 | deliver << 114 | from_entry << 113 | failure << 112 | addr << 72 | way << 68
            | owner << 64 | value)


def queue_entry(addr, incarnation, domain):
    return domain << 48 | incarnation << 40 | addr


def row_word(memory, addr, way):
    bank, bank_set, _, row = row_key(addr, way)
    return (memory.rows[(bank, bank_set, way, row)] >> (64 * ((addr >> 3) & 3))) & ((1 << 64) - 1)


@cocotb.test()
async def queue_follow_and_refusal(dut):
    """Queue work in NI-in: network queue writes reserve a follow-on entry before they issue (and
    wait while none is free), a full queue's refusal is a failure ACK without the error flag and
    without a report, follow-on records become body writes and row reads, and each read ends in one
    8-byte RDATA on the reply class that never splits a request's reply."""
    bench = Bench(dut, 31)
    memory = initial_memory(bench.rng)
    full_queue = EVENTS + 64
    open_queue = EVENTS + 128
    memory.set_line(open_queue, 4, QUEUE, row0=0x77 << 128)
    memory.queue_full.add(queue_line(full_queue, 4))
    bad_body = SPM_A + 0x3C0
    memory.bad_rows.add(row_key(bad_body, 1)[:2] + (1, 0))
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    bench.follow_ready_rate = 0.3
    bench.out_ready_rate = 0.6

    # Requests: enqueues and dequeues from the network among plain writes with acknowledgments. A dequeue
    # answering on its source tile keeps the header's stamp, one answering on this tile takes the own
    # incarnation, and one answering on a third tile the table's entry for that tile.
    requests = []
    stamps = {}
    response_tiles = [OTHER, TILE, THIRD, OTHER]
    for number in range(12):
        requests.append(traffic.write(SPM_B + 64 * number, 40, ack=traffic.remote_ack()))
        if number % 3 == 0:
            requests.append(traffic.write(full_queue, 8, ack=traffic.remote_ack()))
        elif number % 3 == 1:
            tile = response_tiles[number // 3]
            response = window(tile, 0x2000 + 8 * number)
            requests.append(traffic.write(open_queue + 8, 8, incarnation=0x40 + number,
                                          payload=response.to_bytes(8, "little")))
            stamps[number] = {OTHER: 0x40 + number, TILE: INCARNATION, THIRD: table_incarnation(THIRD)}[tile]
        else:
            requests.append(traffic.write(open_queue, 8, core=1))
    # Follow-on records
    records = []
    expected_ops = []
    expected_deliveries = []
    other = window(OTHER, 0x2000)
    own = window(TILE, 0x8100)
    # Body writes of an item and of parked reads, each entry written as its record holds it
    records.append(follow_record(SPM_A + 0x48, 1, 0xABCD))
    expected_ops.append((BOP_WRITE, SPM_A + 0x48, 0xFF00, 0xABCD))
    records.append(follow_record(SPM_A + 0x50, 1, queue_entry(own, INCARNATION, 2)))
    expected_ops.append((BOP_WRITE, SPM_A + 0x50, 0xFF0000, queue_entry(own, INCARNATION, 2)))
    third = window(THIRD, 0x3000)
    records.append(follow_record(SPM_A + 0x58, 1, queue_entry(third, 0x5A, 2)))
    expected_ops.append((BOP_WRITE, SPM_A + 0x58, 0xFF000000, queue_entry(third, 0x5A, 2)))
    # Dequeue meeting an item: the item is read from the body
    item_addr = SPM_A + 0x88
    records.append(follow_record(item_addr, 1, queue_entry(other, 0x21, 5), deliver=1))
    expected_ops.append((BOP_READ, item_addr, None, None))
    expected_deliveries.append((other, 0x21, 5, 0, row_word(memory, item_addr, 1), 0))
    # The stamp is the record's, whatever the table holds when the delivery is sent
    second_item = SPM_A + 0x90
    records.append(follow_record(second_item, 1, queue_entry(other + 0x40, 0x24, 4), deliver=1))
    expected_ops.append((BOP_READ, second_item, None, None))
    expected_deliveries.append((other + 0x40, 0x24, 4, 0, row_word(memory, second_item, 1), 0))
    # Enqueue meeting a parked read: the parked entry is read from the body
    entry_addr = SPM_A + 0x1D8
    entry_value = queue_entry(own + 0x18, 0x33, 6)
    bank, bank_set, _, row = row_key(entry_addr, 1)
    key = (bank, bank_set, 1, row)
    word = (entry_addr >> 3) & 3
    memory.rows[key] = (memory.rows[key] & ~(((1 << 64) - 1) << (64 * word))) | entry_value << (64 * word)
    bench.memory.rows[key] = memory.rows[key]
    records.append(follow_record(entry_addr, 1, 0x5151, deliver=1, from_entry=1))
    expected_ops.append((BOP_READ, entry_addr, None, None))
    expected_deliveries.append((own + 0x18, 0x33, 6, 0, 0x5151, 0))
    # Failure value of a queue full of parked reads, for a local core's dequeue
    records.append(follow_record(open_queue + 16, 4, queue_entry(own + 0x20, INCARNATION, 3), deliver=1, failure=1))
    expected_ops.append((BOP_READ, open_queue + 16, None, None))
    expected_deliveries.append((own + 0x20, INCARNATION, 3, 1, 0x77, 0))
    records.append(follow_record(open_queue + 16, 4, queue_entry(third + 0x28, 0x5B, 3), deliver=1, failure=1))
    expected_ops.append((BOP_READ, open_queue + 16, None, None))
    expected_deliveries.append((third + 0x28, 0x5B, 3, 1, 0x77, 0))
    # An item in an uncorrectable row goes out poisoned; a parked read there is lost
    records.append(follow_record(bad_body + 8, 1, queue_entry(other + 8, 0x22, 5), deliver=1))
    expected_ops.append((BOP_READ, bad_body + 8, None, None))
    expected_deliveries.append((other + 8, 0x22, 5, 0, None, 1))
    records.append(follow_record(bad_body + 16, 1, 0x99, deliver=1, from_entry=1))
    expected_ops.append((BOP_READ, bad_body + 16, None, None))
    # Each record names a descriptor line of its own, which the engine shows while its op is offered
    records = [record | (0x21 + index) << 115 for index, record in enumerate(records)]
    bench.follow_queue.extend(records)

    model = model_for(memory, requests, [])
    await bench.run(requests, [], model, settle=80)
    deliveries = bench.split_deliveries()
    # Follow-on writes landed in the bench's memory; the model takes them too.
    for op, _ in bench.seen_follow_ops:
        if op.op == BOP_WRITE:
            model.memory.apply(op)
    bench.check(model)

    assert bench.engine_lines == [((record >> 68) & 0xF, record >> 115) for record in records], "engine lines"
    seen = [(op.op, op.strb if op.op == BOP_WRITE else None, op.data & ((1 << 64) - 1) if op.op == BOP_WRITE else None)
            for op, _ in bench.seen_follow_ops]
    assert len(bench.seen_follow_ops) == len(expected_ops), f"{len(bench.seen_follow_ops)} follow-on ops"
    for (op, is_read), (kind, addr, strb, value) in zip(bench.seen_follow_ops, expected_ops):
        bank, bank_set, tag, row = row_key(addr, 1)
        assert (op.op, op.bank, op.bank_set, op.row) == (kind, bank, bank_set, row), f"follow-on op {op}"
        assert is_read == int(kind == BOP_READ)
        if kind == BOP_WRITE:
            word = (addr >> 3) & 3
            assert op.strb == strb, f"follow-on strobes {op.strb:#x}"
            assert (op.data >> (64 * word)) & ((1 << 64) - 1) == value, "follow-on data"
    assert len(deliveries) == len(expected_deliveries), f"{len(deliveries)} deliveries"
    for packet, (target, incarnation, domain, failure, item, poison) in zip(deliveries, expected_deliveries):
        header = Header.unpack(packet[0].data)
        assert len(packet) == 2, "a delivery is a head and one data flit"
        assert (header.dest_tile, header.source_tile, header.opcode, header.length) == (
            (target >> 32) & 0x7F, TILE, RDATA, 7), f"delivery header {header}"
        assert (header.target, header.incarnation, header.domain) == (target, incarnation, domain)
        assert (header.failure, header.error, header.ack_addr, header.core) == (failure, 0, 0, 0)
        assert packet[1].poison == poison
        if item is not None:
            lane = (target >> 3) & 3
            assert (packet[1].data >> (64 * lane)) & ((1 << 64) - 1) == item, "delivered item"
    # Every queue-word write reserved its entry; sides carry {source tile, core, ack used, incarnation}.
    assert len(bench.reserved_sides) == 12
    assert sum(side >> 8 & 1 for side in bench.reserved_sides) == 4, "ack used"
    assert sum(side >> 9 & 1 for side in bench.reserved_sides) == 4, "core"
    assert all(side >> 10 == OTHER for side in bench.reserved_sides), "source tile"
    for number, stamp in stamps.items():
        assert bench.reserved_sides[number] & 0xFF == stamp, f"dequeue {number} stamped {bench.reserved_sides[number] & 0xFF:#x}"
    refused = [Header.unpack(f.data) for f in bench.out_flits if f.head]
    assert sum(h.failure and not h.error for h in refused) == 4, "full-queue refusals"


def delivery(traffic, target, incarnation, item, domain=DOMAIN):
    """A queue delivery as the queue's tile sends it: 8 bytes of RDATA, no ack address."""
    header = Header(dest_tile=TILE, source_tile=TILE, opcode=RDATA, length=7, domain=domain,
                    target=target, incarnation=incarnation)
    return build(header, item.to_bytes(8, "little"), label="delivery")


@cocotb.test()
async def queue_reply_on_queue_word(dut):
    """Protocol model counterexample, reply landing on a queue word: a delivery aimed at the own
    enqueue word is dropped, logged and credits nothing, and the reply input keeps draining while
    the reply output is blocked (a reply that waited for the output deadlocked the model)."""
    bench = Bench(dut, 32)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    bench.out_blocked = True
    # A delivery of the own queue waits for the blocked output, and a request's ACK behind it.
    bench.follow_queue.append(follow_record(SPM_A + 0x88, 1, queue_entry(window(TILE, 0x1_0040), INCARNATION, DOMAIN), deliver=1))
    requests = [traffic.write(SPM_B, 32, ack=traffic.remote_ack())]
    replies = [
        delivery(traffic, EVENTS + 64, INCARNATION, 0x1111),  # enqueue word
        delivery(traffic, EVENTS + 72, INCARNATION, 0x2222),  # dequeue word
        delivery(traffic, SPM_A + 0x200, INCARNATION, 0x3333),
        traffic.rdata(EVENTS + 64, 8, ack=counter(2)),  # credits nothing, marks the counter
    ]
    for packet in requests:
        bench.request_queue.extend(packet.flits)
    for packet in replies:
        bench.reply_queue.extend(packet.flits)
    for _ in range(200):
        await bench.step()
    assert not bench.reply_queue and bench.reply_flit is None, "reply input stopped behind the output"
    assert not bench.out_flits
    bench.out_blocked = False
    model = model_for(memory, requests, replies)
    await bench.run([], [], model)
    deliveries = bench.split_deliveries()
    assert len(deliveries) == 1
    bench.check(model)
    dropped = [error for error in bench.errors if error[0] == 4]
    assert len(dropped) == 3, f"dropped replies logged: {dropped}"


@cocotb.test()
async def queue_stale_delivery(dut):
    """Protocol model counterexample, stale incarnation table: a delivery stamped before the tile's
    reset is dropped and logged as stale; the same delivery with the new stamp lands."""
    bench = Bench(dut, 33)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    replies = [
        delivery(traffic, SPM_A + 0x100, (INCARNATION - 1) & 0xFF, 0xDEAD),
        delivery(traffic, SPM_A + 0x108, INCARNATION, 0xBEEF),
    ]
    model = await run_case(bench, memory, [], replies)
    assert [error[0] for error in bench.errors] == [5]
    bank, bank_set, _, row = row_key(SPM_A + 0x108, 1)
    assert (bench.memory.rows[(bank, bank_set, 1, row)] >> 64) & ((1 << 64) - 1) == 0xBEEF
    assert model.errors == bench.errors


@cocotb.test()
async def queue_follow_space(dut):
    """Protocol model counterexample, follow-on space: with no follow-on entry free and the reply
    output blocked, an enqueue from the network waits in the request input; nothing issues and no
    delivery is lost, and it proceeds once an entry frees."""
    bench = Bench(dut, 34)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    bench.follow_ready_rate = 0.0
    bench.out_blocked = True
    bench.follow_queue.append(follow_record(SPM_A + 0x90, 1, queue_entry(window(OTHER, 0x80), 7, DOMAIN), deliver=1))
    requests = [
        traffic.write(EVENTS + 64, 8, ack=traffic.remote_ack()),
        traffic.write(SPM_B + 0x40, 16, ack=traffic.remote_ack()),
    ]
    for packet in requests:
        bench.request_queue.extend(packet.flits)
    for _ in range(150):
        await bench.step()
    assert not bench.reservations and not bench.reserved_sides, "queue write issued without an entry"
    assert not bench.seen_request_ops, "a request overtook the waiting enqueue"
    assert len(bench.seen_follow_ops) == 1, "the follow-on read did not go ahead"
    bench.follow_ready_rate = 1.0
    bench.out_blocked = False
    model = model_for(memory, requests, [])
    await bench.run([], [], model)
    deliveries = bench.split_deliveries()
    assert len(deliveries) == 1 and Header.unpack(deliveries[0][0].data).target == window(OTHER, 0x80)
    bench.check(model)
    assert bench.reservations == [bits_bank(EVENTS + 64)]


def bits_bank(addr):
    return (addr >> 6) & 7


def epoch_flags(dut):
    value = int(dut.lookup_unlanded.value)
    return value & 1, value >> 1


async def drain_by_epoch(bench, model, old_open):
    """Steps until the bench is idle and every reply has left, with epoch 0 shown while old_open() holds;
    returns whether epoch 1 was ever shown."""
    seen_new = False
    expected_out = sum(len(flits) for flits in model.replies)
    quiet = 0
    cycles = 0
    while quiet < 40:
        await bench.step()
        cycles += 1
        assert cycles < 4000, "watchdog"
        old, new = epoch_flags(bench.dut)
        seen_new |= bool(new)
        if old_open():
            assert old == 1, f"epoch 0 shown landed at cycle {bench.cycle} with its rows open"
        done = not bench.busy() and len(bench.out_flits) >= expected_out
        quiet = quiet + 1 if done else 0
    assert epoch_flags(bench.dut) == (0, 0), f"flags {epoch_flags(bench.dut)} after every op answered"
    return seen_new


@cocotb.test()
async def unlanded_writes_by_epoch(dut):
    """A WRITE and an RDATA looked up in one epoch stay unlanded across an epoch change until every
    row and the counter add are answered, however long their data flits take."""
    bench = Bench(dut, 31)
    bench.gap_rate = 0.0
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    write = traffic.write(SPM_A + 0x40, 200, ack=traffic.remote_ack())
    rdata = traffic.rdata(SPM_B + 0x20, 150, ack=counter(1))
    late_ack = traffic.ack(counter(2), 64)
    model = model_for(memory, [write], [rdata, late_ack])

    def data_ops_open():
        return any(entry[4][0] in ("request", "reply") for fifo in bench.bank_fifos for entry in fifo)

    # Heads only: both are looked up in epoch 0, then the epoch changes
    bench.request_queue.append(write.flits[0])
    bench.reply_queue.append(rdata.flits[0])
    for _ in range(6):
        await bench.step()
    assert not bench.request_queue and bench.request_flit is None, "WRITE head not taken"
    assert not bench.reply_queue and bench.reply_flit is None, "RDATA head not taken"
    bench.epoch = 1
    for _ in range(40):
        await bench.step()
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the data flits are held"

    # The flits arrive; epoch 0 holds until the last of its rows is answered
    bench.request_queue.extend(write.flits[1:])
    bench.reply_queue.extend(rdata.flits[1:] + late_ack.flits)
    seen_new = await drain_by_epoch(
        bench, model, lambda: bench.request_queue or bench.reply_queue or data_ops_open())
    assert seen_new, "the ACK looked up after the change never showed in epoch 1"
    bench.check(model)


@cocotb.test()
async def unlanded_reads_by_epoch(dut):
    """A READ looked up in one epoch stays unlanded across an epoch change while its rows wait for the
    banks and then for their answers; a READ looked up after the change counts in the new epoch."""
    bench = Bench(dut, 32)
    bench.gap_rate = 0.0
    bench.latency = (50, 50)
    memory = initial_memory(bench.rng)
    await bench.start(memory.copy())
    traffic = Traffic(bench.rng)
    first = traffic.read(SPM_A + 0x40, 128, window(OTHER, 0x100))
    second = traffic.read(SPM_B + 0x20, 64, window(OTHER, 0x200))
    model = model_for(memory, [first, second], [])

    # Banks held: the READ is looked up in epoch 0, then the epoch changes
    bench.bank_ready_rate = 0.0
    bench.request_queue.extend(first.flits)
    for _ in range(6):
        await bench.step()
    assert not bench.request_queue and bench.request_flit is None, "READ not taken"
    assert not bench.seen_request_ops, "READ row issued while the banks were held"
    bench.epoch = 1
    for _ in range(30):
        await bench.step()
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the READ waits for its banks"

    # Rows taken, answered only after the fixed latency
    bench.bank_ready_rate = 1.0
    for _ in range(30):
        await bench.step()
        assert epoch_flags(dut) == (1, 0), f"flags {epoch_flags(dut)} while the READ rows wait for their answers"
    assert bench.seen_request_ops and not any(bench.request_done), "READ rows answered before their latency"

    # The second READ is looked up in epoch 1 while the first is still open
    bench.request_queue.extend(second.flits)
    seen_new = await drain_by_epoch(bench, model, lambda: bench.request_done and not all(bench.request_done[:4]))
    assert seen_new, "the READ looked up after the change never showed in epoch 1"
    bench.check(model)
