"""Packet slots of the home: non-coherent READ and WRITE from the input stream to DRAM and back to the reply
output, checked against a model of DRAM and of the reply rules written from the interface specification."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event

from dv.unit.home_mem.memory_bench import (
    BLOCK_BYTES,
    ERR_DRAM_READ,
    ERR_DRAM_WRITE,
    LINE_BITS,
    LINE_BYTES,
    POOL_READ,
    POOL_WRITE,
    REPLY_ACK,
    REPLY_RDATA,
    ROW_BYTES,
    ROWS_PER_SLOT,
    SLOTS,
    Bench,
    pause,
    rows_of_burst,
)

WATCHDOG_US = 5000
BASE = 0x80_0000
TILE_WINDOW = 1 << 39


@dataclass
class Packet:
    write: bool
    target: int
    length: int  # bytes minus one
    source_tile: int = 3
    domain: int = 1
    incarnation: int = 0x21
    ack_addr: int = 0
    return_addr: int = 0
    core_tag: int = 0
    core: int = 0
    data: bytes = b""
    poisoned_flits: set = field(default_factory=set)
    written: list = None  # rows the input writes, when a cut or malformed packet leaves some out
    malformed: bool = False  # flit count broken, no flit poisoned
    slot: int = -1
    accepted: int = -1
    reply: dict = None
    sent: int = -1
    done: Event = field(default_factory=Event)
    checked: bool = True  # outcome defined: no other packet in flight on its lines

    @property
    def rows(self):
        return (self.target % ROW_BYTES + self.length) // ROW_BYTES + 1

    @property
    def first_line(self):
        return self.target // LINE_BYTES

    @property
    def last_line(self):
        return (self.target + self.length) // LINE_BYTES - self.first_line

    @property
    def owes_reply(self):
        return not self.write or ((self.core or self.ack_addr != 0) and not self.malformed)

    @property
    def written_rows(self):
        return list(range(self.rows)) if self.written is None else self.written

    def row_strobes(self, k):
        first = self.target - self.target % ROW_BYTES + ROW_BYTES * k
        strobes = 0
        for lane in range(ROW_BYTES):
            if self.target <= first + lane <= self.target + self.length:
                strobes |= 1 << lane
        return strobes


class InputStream:
    """The input unit's side of the non-coherent request interface: headers in arrival order, each WRITE's
    data flits into its slot rows right after its header, one flit a cycle, then data_done."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.packets = deque()
        self.flits = deque()  # (packet, k) data flits of the accepted WRITE
        self.offered = None
        self.done_due = None
        self.accepted = []
        self.gap = 0.0  # chance of an idle cycle between packets
        bench.agents.append(self)

    def reset(self):
        self.packets.clear()
        self.flits.clear()
        self.done_due = None

    def drive(self, cycle):
        dut = self.dut
        dut.req_valid.value = 0
        self.offered = None
        if self.done_due is not None:
            packet = self.done_due
            dut.data_done.value = 1
            dut.data_tag.value = packet.slot
            dut.data_poisoned.value = int(bool(packet.poisoned_flits))
            dut.data_malformed.value = int(packet.malformed)
            self.done_due = None
        else:
            dut.data_done.value = 0
        if self.flits or self.bench.in_writes:
            return
        if self.packets and not pause(self.bench.rng, self.gap):
            packet = self.packets[0]
            self.offered = packet
            dut.req_valid.value = 1
            dut.req_write.value = int(packet.write)
            dut.req_target.value = packet.target
            dut.req_length.value = packet.length
            dut.req_last_line.value = packet.last_line
            dut.req_source_tile.value = packet.source_tile
            dut.req_domain.value = packet.domain
            dut.req_incarnation.value = packet.incarnation
            dut.req_ack_addr.value = packet.ack_addr
            dut.req_return_addr.value = packet.return_addr
            dut.req_core_tag.value = packet.core_tag
            dut.req_core.value = packet.core

    def sample(self, cycle):
        dut = self.dut
        if not int(dut.rst_ni.value):
            return
        if self.offered is not None and int(dut.req_ready.value):
            packet = self.packets.popleft()
            packet.slot = int(dut.req_slot.value)
            packet.accepted = cycle
            self.accepted.append(packet)
            self.bench.model_accept(packet)
            if packet.write:
                rows_in = packet.written_rows
                if not rows_in:
                    self.done_due = packet
                for k in rows_in:
                    data = packet.data[ROW_BYTES * k:ROW_BYTES * (k + 1)]
                    strobes = 0 if k in packet.poisoned_flits else packet.row_strobes(k)
                    last = k == rows_in[-1]

                    def written(packet=packet, last=last):
                        if last:
                            self.done_due = packet
                    row = packet.slot * ROWS_PER_SLOT + k
                    self.bench.in_writes.append((POOL_WRITE, row, data, strobes, 1, written))


class ReplyOutput:
    """The reply output's side of the slots' reply interface: takes a reply when it has room, reads an
    RDATA's payload rows, sends one flit a cycle and reports the cycle of the last."""

    def __init__(self, bench, depth=2):
        self.bench = bench
        self.dut = bench.dut
        self.jobs = deque()
        self.depth = depth
        self.busy = 0.0
        self.offered_ready = 0
        self.sending = None
        self.sent_now = None
        self.flits = 0
        self.sent_cycles = []
        bench.agents.append(self)

    def reset(self):
        self.jobs.clear()

    def drive(self, cycle):
        dut = self.dut
        self.offered_ready = int(len(self.jobs) < self.depth and not pause(self.bench.rng, self.busy))
        dut.reply_ready.value = self.offered_ready
        dut.reply_sent.value = 0
        if not self.jobs:
            return
        job = self.jobs[0]
        # flit 0 is the header; flit k + 1 needs payload row k
        if job["next"] > 0 and len(job["rows"]) < job["next"]:
            return
        job["next"] += 1
        self.flits += 1
        if job["next"] == job["flits"]:
            self.jobs.popleft()
            dut.reply_sent.value = 1
            dut.reply_sent_tag.value = job["slot"]
            self.bench.model_sent(job, cycle)
            self.sent_cycles.append(cycle)

    def sample(self, cycle):
        dut = self.dut
        if not int(dut.rst_ni.value):
            return
        if int(dut.reply_valid.value) and self.offered_ready:
            reply = {name: int(getattr(dut, f"reply_{name}").value)
                     for name in ("kind", "failure", "error", "dest_tile", "target", "length", "domain", "ack_addr",
                                  "return_addr", "core_tag", "core", "incarnation", "pool", "slot", "rows")}
            payload = reply["rows"] if reply["kind"] == REPLY_RDATA and not reply["failure"] else 0
            job = dict(reply=reply, slot=reply["slot"], rows=[], next=0, flits=1 + payload, cycle=cycle)
            for k in range(payload):
                self.bench.out_reads.append((reply["pool"], reply["slot"] * ROWS_PER_SLOT + k,
                                             lambda data, mask, job=job: job["rows"].append(data)))
            self.jobs.append(job)
            self.bench.model_reply(job)


class SlotBench(Bench):
    """The bench with the model of the packet slots."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.stream = InputStream(self)
        self.output = ReplyOutput(self)
        self.image = {}  # expected DRAM rows, for lines no two packets in flight share
        self.in_flight = {POOL_READ: {}, POOL_WRITE: {}}
        self.expected_errors = []
        self.max_taken = {POOL_READ: 0, POOL_WRITE: 0}
        self.completed = []
        self.memory.on_write_response = self.write_response

    def write_response(self, burst):
        """A WRITE that owes no reply ends at its write response, and its slot frees then."""
        for packet in list(self.in_flight[POOL_WRITE].values()):
            if not packet.owes_reply and packet.first_line * LINE_BYTES == burst.addr:
                self.free(packet)
                self.completed.append(packet)
                packet.done.set()
                return

    def pool_of(self, packet):
        return POOL_WRITE if packet.write else POOL_READ

    def model_accept(self, packet):
        pool = self.in_flight[self.pool_of(packet)]
        if packet.slot in pool:
            self.fail(f"slot {packet.slot} of pool {self.pool_of(packet)} given while taken")
        if not 0 <= packet.slot < SLOTS:
            self.fail(f"slot {packet.slot} out of range")
        pool[packet.slot] = packet
        self.max_taken[self.pool_of(packet)] = max(self.max_taken[self.pool_of(packet)], len(pool))

    def free(self, packet):
        pool = self.in_flight[self.pool_of(packet)]
        if pool.get(packet.slot) is not packet:
            self.fail(f"slot {packet.slot} freed by a packet that does not hold it")
        pool.pop(packet.slot, None)

    def expect(self, packet):
        """The outcome the specification gives the packet, from DRAM as it is before the packet's burst."""
        memory = self.memory
        rows = rows_of_burst(packet.first_line, packet.last_line)
        if packet.write:
            failed = any(row in memory.bad_writes for row in rows)
            if failed:
                self.expected_errors.append((ERR_DRAM_WRITE, rows[0], packet.source_tile))
            return dict(failure=int(failed or bool(packet.poisoned_flits)))
        failed = any(row in memory.bad_reads for row in rows)
        if failed:
            self.expected_errors.append((ERR_DRAM_READ, rows[0], packet.source_tile))
        return dict(failure=int(failed))

    def model_reply(self, job):
        reply = job["reply"]
        pool = self.in_flight[reply["pool"]]
        packet = pool.get(reply["slot"])
        if packet is None:
            self.fail(f"reply for free slot {reply['slot']} of pool {reply['pool']}")
            return
        if packet.reply is not None:
            self.fail(f"second reply for slot {packet.slot}")
        if not packet.owes_reply:
            self.fail(f"reply for a WRITE that owes none (slot {packet.slot})")
        packet.reply = reply
        packet.replied = job["cycle"]
        job["packet"] = packet
        if not packet.checked:
            return
        outcome = packet.outcome
        expected = dict(kind=REPLY_ACK if packet.write else REPLY_RDATA, failure=outcome["failure"],
                        error=outcome["failure"], dest_tile=packet.source_tile, target=packet.target,
                        length=packet.length, domain=packet.domain, ack_addr=packet.ack_addr,
                        core_tag=packet.core_tag, core=packet.core, incarnation=packet.incarnation)
        if not packet.write:
            expected["return_addr"] = packet.return_addr
            expected["rows"] = 0 if outcome["failure"] else packet.rows
        for name, value in expected.items():
            if reply[name] != value:
                self.fail(f"reply for slot {packet.slot} ({'WRITE' if packet.write else 'READ'} at "
                          f"{packet.target:#x}): {name} {reply[name]:#x}, expected {value:#x}")

    def model_sent(self, job, cycle):
        packet = job.get("packet")
        if packet is None:
            return
        packet.sent = cycle
        if packet.checked and not packet.write and not packet.reply["failure"]:
            for k, data in enumerate(job["rows"]):
                addr = packet.target - packet.target % ROW_BYTES + ROW_BYTES * k
                expected = self.image.get(addr, self.memory.read_row(addr)) if packet.expected_rows is None \
                    else packet.expected_rows[k]
                strobes = packet.row_strobes(k)
                if any(data[lane] != expected[lane] for lane in range(ROW_BYTES) if strobes >> lane & 1):
                    self.fail(f"RDATA of READ at {packet.target:#x} row {k}: {data.hex()} expected {expected.hex()}")
        self.free(packet)
        self.completed.append(packet)
        packet.done.set()


def block_data(rng, nbytes):
    return bytes(rng.randrange(256) for _ in range(nbytes))


def make_write(rng, target, length, ack=True, core=False, poison_rate=0.0):
    data = bytearray(block_data(rng, BLOCK_BYTES))
    packet = Packet(True, target, length, source_tile=rng.randrange(128), domain=rng.randrange(16),
                    incarnation=rng.randrange(256), ack_addr=(TILE_WINDOW | rng.randrange(1 << 32) << 6) if ack else 0,
                    core_tag=rng.randrange(256), core=int(core))
    packet.data = bytes(data[:ROW_BYTES * packet.rows])
    if poison_rate and rng.random() < poison_rate:
        packet.poisoned_flits = {rng.randrange(packet.rows)}
    return packet


def make_read(rng, target, length, core=False):
    return Packet(False, target, length, source_tile=rng.randrange(128), domain=rng.randrange(16),
                  incarnation=rng.randrange(256), ack_addr=TILE_WINDOW | rng.randrange(1 << 30),
                  return_addr=TILE_WINDOW | rng.randrange(1 << 30), core_tag=rng.randrange(256), core=int(core))


def random_extent(rng, block):
    start = rng.randrange(BLOCK_BYTES)
    length = rng.randrange(BLOCK_BYTES - start)
    return block * BLOCK_BYTES + start, length


def apply_write(bench, packet):
    """A WRITE that succeeds stores the bytes that its flits carried, but those of a poisoned flit. Every
    other byte of its lines keeps its value."""
    memory = bench.memory
    rows = rows_of_burst(packet.first_line, packet.last_line)
    for addr in rows:
        bench.image.setdefault(addr, memory.read_row(addr))
    if packet.outcome["failure"] and not packet.poisoned_flits:
        return
    if any(row in memory.bad_writes for row in rows):
        return
    for k in packet.written_rows:
        if k in packet.poisoned_flits:
            continue
        addr = packet.target - packet.target % ROW_BYTES + ROW_BYTES * k
        row = bytearray(bench.image.get(addr, memory.read_row(addr)))
        strobes = packet.row_strobes(k)
        for lane in range(ROW_BYTES):
            if strobes >> lane & 1:
                row[lane] = packet.data[ROW_BYTES * k + lane]
        bench.image[addr] = bytes(row)


def offer(bench, packet):
    packet.outcome = bench.expect(packet)
    packet.expected_rows = None
    if not packet.write:
        memory = bench.memory
        packet.expected_rows = []
        for k in range(packet.rows):
            addr = packet.target - packet.target % ROW_BYTES + ROW_BYTES * k
            packet.expected_rows.append(bench.image.get(addr, memory.read_row(addr)))
    else:
        apply_write(bench, packet)
    bench.stream.packets.append(packet)


async def settle(bench, packets):
    for packet in packets:
        await packet.done.wait()
    await bench.wait_for(lambda: not int(bench.dut.nc_outstanding.value) and not int(bench.dut.mem_outstanding.value)
                         and bench.memory.idle(), text="slots and port idle")
    for packet in packets:
        if not packet.owes_reply and packet.reply is not None:
            bench.fail(f"WRITE at {packet.target:#x} owes no reply but got one")
    await bench.cycles(4)


def final_check(bench):
    for addr, row in bench.image.items():
        if bench.memory.read_row(addr) != row:
            bench.fail(f"DRAM row {addr:#x}: {bench.memory.read_row(addr).hex()} expected {row.hex()}")
    if sorted(bench.errors) != sorted(bench.expected_errors):
        bench.fail(f"error reports {sorted(bench.errors)[:6]} expected {sorted(bench.expected_errors)[:6]}")
    for pool, taken in bench.in_flight.items():
        if taken:
            bench.fail(f"pool {pool} still holds slots {sorted(taken)}")
    bench.check()


# TESTS


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def WriteThenRead(dut):
    """Directed: WRITEs of whole and partial blocks, one with a poisoned flit, each acknowledged; READs sent
    after the ACKs return the written bytes, a core READ and a READ of a failing row."""
    bench = SlotBench(dut, seed=21, latency=150)
    rng = bench.rng
    bench.memory.fill(BASE, block_data(rng, 4 * BLOCK_BYTES))
    bench.memory.bad_reads = {BASE + 3 * BLOCK_BYTES + 2 * ROW_BYTES}
    await bench.start()
    writes = [make_write(rng, BASE, 255), make_write(rng, BASE + BLOCK_BYTES + 70, 100),
              make_write(rng, BASE + 2 * BLOCK_BYTES + 5, 200, core=True, ack=False)]
    writes[1].poisoned_flits = {1}
    for packet in writes:
        offer(bench, packet)
    await settle(bench, writes)
    reads = [make_read(rng, BASE + 3, 250), make_read(rng, BASE + BLOCK_BYTES + 64, 127),
             make_read(rng, BASE + 2 * BLOCK_BYTES + 8, 7, core=True), make_read(rng, BASE + 3 * BLOCK_BYTES, 255)]
    for packet in reads:
        offer(bench, packet)
    await settle(bench, reads)
    assert reads[3].reply["failure"] == 1 and reads[3].reply["rows"] == 0
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def RandomPackets(dut):
    """Random READs and WRITEs of any extent in a 256-byte block, with and without ACK, some poisoned, over
    blocks with failing rows, with reordered answers and backpressure on the memory, the row reads and
    the reply output. Packets in flight together never share a line, so each outcome is defined."""
    bench = SlotBench(dut, seed=22, latency=60, jitter=80, busy=0.3, response_busy=0.3)
    bench.out_busy = 0.2
    bench.output.busy = 0.3
    bench.stream.gap = 0.2
    rng = bench.rng
    blocks = 64
    bench.memory.fill(BASE, block_data(rng, blocks * BLOCK_BYTES))
    rows = [BASE + ROW_BYTES * row for row in range(blocks * ROWS_PER_SLOT)]
    bench.memory.bad_reads = set(rng.sample(rows, 6))
    bench.memory.bad_writes = set(rng.sample(rows, 6))
    await bench.start()
    packets = []
    busy_until = {}  # block -> packet still in flight
    for _ in range(400):
        while True:
            block = BASE // BLOCK_BYTES + rng.randrange(blocks)
            holder = busy_until.get(block)
            if holder is None or holder.done.is_set():
                break
            await bench.cycles(1)
        target, length = random_extent(rng, block)
        if rng.random() < 0.5:
            packet = make_write(rng, target, length, ack=rng.random() < 0.8, core=rng.random() < 0.1,
                                poison_rate=0.1)
        else:
            packet = make_read(rng, target, length, core=rng.random() < 0.1)
        busy_until[block] = packet
        offer(bench, packet)
        packets.append(packet)
        while len(bench.stream.packets) > 4:
            await bench.cycles(1)
    await settle(bench, packets)
    print(f"random packets: {len(packets)}, most slots taken {bench.max_taken}")
    final_check(bench)


async def rate_run(dut, write, count=256, seed=23, interleave=False):
    bench = SlotBench(dut, seed=seed, latency=150, interleave=interleave)
    rng = bench.rng
    bench.memory.fill(BASE, block_data(rng, count * BLOCK_BYTES))
    await bench.start()
    packets = []
    for index in range(count):
        target = BASE + index * BLOCK_BYTES
        packet = make_write(rng, target, 255) if write else make_read(rng, target, 255)
        offer(bench, packet)
        packets.append(packet)
    await settle(bench, packets)
    final_check(bench)
    # The sustained rate leaves out the first pool's worth of packets, which fill the pipeline. For READ it
    # is taken at the reply output, for WRITE at the input.
    if write:
        cycles = [packet.accepted for packet in packets]
        what = "WRITE, link to DRAM"
    else:
        cycles = bench.output.sent_cycles
        what = "READ, DRAM to link"
    steady = (count - 1 - SLOTS) * BLOCK_BYTES / (cycles[-1] - cycles[SLOTS])
    from_first = (count - 1) * BLOCK_BYTES / (cycles[-1] - cycles[0])
    whole = count * BLOCK_BYTES / (packets[-1].sent - packets[0].accepted)
    to_reply = sum(packet.replied - packet.accepted for packet in packets) / count
    to_sent = sum(packet.sent - packet.replied for packet in packets) / count
    print(f"non-coherent {what}: {count} packets of 256 bytes, sustained {steady:.2f} B/cycle, "
          f"{from_first:.2f} from the first packet, first header to last reply {whole:.2f} B/cycle, "
          f"most slots taken {bench.max_taken}, header to reply taken {to_reply:.1f} cycles, "
          f"reply taken to sent {to_sent:.1f}")
    return steady


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ReadRate(dut):
    """256-byte READs offered at full rate against a 150-cycle memory: RDATA leaves back to back, at least
    28 B/cycle."""
    steady = await rate_run(dut, write=False)
    assert steady >= 28.0, steady


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ReadRateInterleaved(dut):
    """As ReadRate, with a memory that interleaves the beats of every burst that is due."""
    steady = await rate_run(dut, write=False, interleave=True)
    assert steady >= 28.0, steady


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def WriteRate(dut):
    """256-byte WRITEs arriving at full link rate against a 150-cycle memory: the slots take one every nine
    cycles, at least 28 B/cycle."""
    steady = await rate_run(dut, write=True)
    assert steady >= 28.0, steady


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def BusyLineHold(dut):
    """An entry names a line as its line, another one as its victim line: a WRITE and a READ touching them
    wait before DRAM until the entries let go, while a packet elsewhere goes at once."""
    bench = SlotBench(dut, seed=24, latency=40)
    rng = bench.rng
    await bench.start()
    line = BASE // LINE_BYTES + 4 * 10 + 2
    victim = BASE // LINE_BYTES + 4 * 11 + 1
    dut.busy_line_valid.value = 1 << 7
    dut.busy_line.value = line << (LINE_BITS * 7)
    dut.busy_victim_valid.value = 1 << 30
    dut.busy_victim.value = victim << (LINE_BITS * 30)
    held = [make_write(rng, line * LINE_BYTES - 64, 255 - 128), make_read(rng, victim * LINE_BYTES + 10, 20)]
    free = make_read(rng, BASE + 20 * BLOCK_BYTES, 255)
    for packet in held + [free]:
        offer(bench, packet)
    await free.done.wait()
    await bench.cycles(200)
    assert bench.memory.write_bursts == 0 and bench.memory.read_bursts == 1, "a packet on a busy line went to DRAM"
    assert all(packet.reply is None for packet in held)
    dut.busy_line_valid.value = 0
    await bench.cycles(50)
    assert bench.memory.write_bursts == 1 and bench.memory.read_bursts == 1
    dut.busy_victim_valid.value = 0
    await settle(bench, held + [free])
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def SilentWrites(dut):
    """WRITEs with ack address 0 and no core flag owe no reply: their slots free at the write response, so
    three pools' worth of them and then acknowledged traffic all pass."""
    bench = SlotBench(dut, seed=25, latency=150)
    rng = bench.rng
    await bench.start()
    silent = [make_write(rng, BASE + index * BLOCK_BYTES, 255, ack=False) for index in range(3 * SLOTS)]
    for packet in silent:
        offer(bench, packet)
    loud = [make_write(rng, BASE + (100 + index) * BLOCK_BYTES, 63) for index in range(SLOTS)]
    loud += [make_read(rng, BASE + index * BLOCK_BYTES, 255) for index in range(0, 3 * SLOTS, 3)]
    await bench.wait_for(lambda: not bench.stream.packets, text="silent writes taken")
    for packet in loud:
        offer(bench, packet)
    await settle(bench, silent + loud)
    assert all(packet.reply is None for packet in silent)
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def CutAndMalformedWrites(dut):
    """Slots first used by whole-block WRITEs, then reused by WRITEs that leave rows unwritten. A 128-byte
    WRITE cut by its sender's reset after two good flits (poisoned tail) and one cut right after its head
    get a failure ACK and change only their good rows. WRITEs of 152 bytes sent with four or six data flits
    and no poison (malformed) get no reply and change only the rows whose flits agreed with the length."""
    bench = SlotBench(dut, seed=27, latency=150)
    rng = bench.rng
    bench.memory.fill(BASE, block_data(rng, 16 * BLOCK_BYTES))
    await bench.start()
    earlier = [make_write(rng, BASE + (8 + index) * BLOCK_BYTES, 255, ack=True) for index in range(4)]
    for packet in earlier:
        offer(bench, packet)
    await settle(bench, earlier)
    cut = make_write(rng, BASE, 127, core=True)
    cut.poisoned_flits, cut.written = {2}, [0, 1, 2]
    headless = make_write(rng, BASE + BLOCK_BYTES, 127, core=True)
    headless.poisoned_flits, headless.written = {0}, []
    early = make_write(rng, BASE + 2 * BLOCK_BYTES, 151, core=True)
    early.malformed, early.written = True, [0, 1, 2]
    late = make_write(rng, BASE + 3 * BLOCK_BYTES, 151, core=True)
    late.malformed, late.written = True, [0, 1, 2, 3]
    packets = [cut, headless, early, late]
    for packet in packets:
        offer(bench, packet)
    await settle(bench, packets)
    for packet in (cut, headless):
        assert packet.reply is not None and packet.reply["failure"] == 1, packet.reply
    for packet in (early, late):
        assert packet.reply is None, packet.reply
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ResetUnderTraffic(dut):
    """A reset of the memory tile alone in the middle of READs and WRITEs, with the memory side running on:
    the slots start empty, the old accesses drain through the isolator, and packets offered from the first
    cycle after the reset are served in full."""
    bench = SlotBench(dut, seed=26, latency=100, jitter=40, busy=0.2, response_busy=0.2)
    rng = bench.rng
    bench.memory.fill(BASE, block_data(rng, 128 * BLOCK_BYTES))
    await bench.start()
    for round_index in range(3):
        old = []
        for index in range(40):
            block = BASE // BLOCK_BYTES + 64 + (index % 32)
            target, length = random_extent(rng, block)
            packet = make_write(rng, target, length) if index % 2 else make_read(rng, target, length)
            packet.checked = False
            bench.stream.packets.append(packet)
            old.append(packet)
        await bench.cycles(rng.randrange(50, 400))
        await bench.tile_reset()
        for pool in bench.in_flight.values():
            pool.clear()
        bench.image = {addr: row for addr, row in bench.image.items() if addr < BASE + 64 * BLOCK_BYTES}
        new = []
        for index in range(30):
            block = BASE // BLOCK_BYTES + (index + 30 * round_index) % 64
            target, length = random_extent(rng, block)
            packet = make_write(rng, target, length) if index < 15 else make_read(rng, target, length)
            new.append(packet)
        for packet in new[:15]:
            offer(bench, packet)
        await settle(bench, new[:15])
        for packet in new[15:]:
            offer(bench, packet)
        await settle(bench, new[15:])
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def EntryWriteFirst(dut):
    """An entry's write of a line is outstanding at a slow memory when a non-coherent WRITE and READ of the
    same line arrive: both wait for its response, so the packet's bytes land over the entry's and the READ
    returns them."""
    from dv.unit.home_mem.tb_home_mem import EntryAgent, random_row

    bench = SlotBench(dut, seed=27, latency=300)
    agent = EntryAgent(bench)
    agent.image = bench.image
    rng = bench.rng
    await bench.start()
    line = BASE // LINE_BYTES + 4 * 40 + 1
    entries = await agent.take(1)
    await agent.write_rows([(2 * entries[0], random_row(rng), 0xFFFFFFFF, 1),
                            (2 * entries[0] + 1, random_row(rng), 0xFFFFFFFF, 1)])
    entry_write = cocotb.start_soon(agent.burst(True, 9, line, 0, entries))
    await bench.cycles(20)
    write = make_write(rng, line * LINE_BYTES + 16, 31)
    offer(bench, write)
    await write.done.wait()
    read = make_read(rng, line * LINE_BYTES, 63)
    offer(bench, read)
    await entry_write
    await settle(bench, [write, read])
    assert bench.memory.write_bursts == 2 and not bench.memory.violations
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def EntriesAndSlots(dut):
    """Entry bursts and packets at once on separate blocks, with failing rows on both, so completions of
    both owners and error reports meet in one cycle."""
    from dv.unit.home_mem.tb_home_mem import EntryAgent, read_op, write_op

    bench = SlotBench(dut, seed=28, latency=50, jitter=50, busy=0.2, response_busy=0.2)
    agent = EntryAgent(bench)
    agent.image = bench.image
    agent.expected_errors = bench.expected_errors
    rng = bench.rng
    blocks = 16
    bench.memory.fill(BASE, block_data(rng, 2 * blocks * BLOCK_BYTES))
    rows = [BASE + ROW_BYTES * row for row in range(2 * blocks * ROWS_PER_SLOT)]
    bench.memory.bad_reads = set(rng.sample(rows, 8))
    bench.memory.bad_writes = set(rng.sample(rows, 8))
    await bench.start()
    tasks = []
    packets = []
    busy_until = {}
    for index in range(300):
        if index % 2:
            block = BASE // BLOCK_BYTES + blocks + rng.randrange(blocks)
            op = write_op if rng.random() < 0.5 else read_op
            first = rng.randrange(4)
            tasks.append(cocotb.start_soon(op(bench, agent, block, first, rng.randrange(1, 5 - first),
                                              rng.randrange(128))))
        else:
            while True:
                block = BASE // BLOCK_BYTES + rng.randrange(blocks)
                holder = busy_until.get(block)
                if holder is None or holder.done.is_set():
                    break
                await bench.cycles(1)
            target, length = random_extent(rng, block)
            packet = make_write(rng, target, length, ack=rng.random() < 0.8) if rng.random() < 0.5 \
                else make_read(rng, target, length)
            busy_until[block] = packet
            offer(bench, packet)
            packets.append(packet)
        while len(agent.free) < 4 or len(bench.stream.packets) > 4:
            await bench.cycles(1)
    for task in tasks:
        await task
    await settle(bench, packets)
    final_check(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def BothWays(dut):
    """256-byte READs and WRITEs taking turns at full rate against a 150-cycle memory. Each link direction
    then carries ten flits per 256 bytes, so 25.6 B/cycle each way is its bound; the rates are reported."""
    bench = SlotBench(dut, seed=29, latency=150, interleave=False)
    rng = bench.rng
    count = 128
    bench.memory.fill(BASE, block_data(rng, count * BLOCK_BYTES))
    await bench.start()
    reads = [make_read(rng, BASE + index * BLOCK_BYTES, 255) for index in range(count)]
    writes = [make_write(rng, BASE + (count + index) * BLOCK_BYTES, 255) for index in range(count)]
    for read, write in zip(reads, writes):
        offer(bench, read)
        offer(bench, write)
    await settle(bench, reads + writes)
    final_check(bench)
    read_sent = sorted(packet.sent for packet in reads)
    write_taken = [packet.accepted for packet in writes]
    read_rate = (count - 1 - SLOTS) * BLOCK_BYTES / (read_sent[-1] - read_sent[SLOTS])
    write_rate = (count - 1 - SLOTS) * BLOCK_BYTES / (write_taken[-1] - write_taken[SLOTS])
    print(f"non-coherent READ and WRITE at once: READ {read_rate:.2f} B/cycle, WRITE {write_rate:.2f} B/cycle "
          f"(link bound 25.6 each), most slots taken {bench.max_taken}")
