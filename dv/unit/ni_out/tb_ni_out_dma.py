"""DRAM transfers of NI-out against a Python memory on the burst interface."""

from collections import Counter, deque

import cocotb

from dv.model.art import KIND_CACHEABLE
from dv.net.packet import tile_of
from ni_out_model import err_source
from tb_ni_out import (
    BRSP_OKAY,
    OWNER,
    REGIONS,
    REMOTE,
    TAG_LSB,
    THIRD,
    TILE,
    Bench,
    own,
    region,
    remote,
)

ERR_LOCAL_ACCESS = 2
ERR_REMOTE_ACCESS = 3
ERR_REPLY_DROPPED = 4
OP_WRITE = 1
OP_ACK_ADD = 2
DMA_BIT = 6
DIRECT_BIT = 5
BRSP_ERROR = 1
DRAM = 0x40000000  # a 1 GiB cacheable region
MEMORY_LATENCY = 150

# The unit's table with the empty last entry replaced by a DRAM region
DMA_REGIONS = REGIONS[:7] + [region(DRAM, 30, KIND_CACHEABLE, OWNER)]


class DmaBench(Bench):
    """The NI-out bench with a memory on the burst interface: 150-cycle reads, random ready on AR, AW and W."""

    def __init__(self, dut, seed, dma_ready=0.8, r_rate=0.9, latency=MEMORY_LATENCY, **kwargs):
        super().__init__(dut, seed, regions=DMA_REGIONS, **kwargs)
        self.dma_ready = dma_ready
        self.r_rate = r_rate
        self.latency = latency
        self.write_bad = set()  # DRAM burst addresses answered with an error response
        self.dram_written = {}
        self.adds_expected = Counter()
        self.adds_seen = Counter()
        self.dram_transfers = {}
        self.direct = {}  # transfer -> {destination byte: value} still to land
        self.refused_rows = set()  # destination rows whose direct writes the banks refuse
        self.direct_writes = []  # (cycle, burst tag, destination row) of every direct write
        self.r_log = []  # (cycle, tag, burst number) of every read beat
        self.burst_of_tag = {}  # tag -> number of its burst in AR order
        self.shuffle = False  # due bursts return in a fully random order
        self.max_reads = 0
        self.max_writes = 0
        self.ar_log = []
        self.dma_clear()

    def dma_clear(self):
        self.reads = {}  # tag -> (due, deque of (data, error))
        self.writes = deque()  # (tag, addr, beats) in AW order
        self.w_beats = []
        self.responses = {}  # tag -> (due, error)
        self.ar_ready_now = 0
        self.aw_ready_now = 0
        self.w_ready_now = 0

    def busy(self):
        return (super().busy() or bool(self.reads or self.writes or self.responses or self.dram_transfers)
                or any(self.direct.values()) or self.adds_expected != self.adds_seen)

    # COMMANDS
    def accept_command(self, command):
        size, source, dest, ack, owner = command
        before = self.next_transfer
        super().accept_command(command)
        if self.next_transfer == before:
            return
        ident = before
        result = self.model.transfer(size, source, dest, ack, owner, self.memory)
        for addr, rows in result.bursts:
            if any(addr + 32 * row in self.memory.bad_rows for row in range(rows)):
                self.errors_expected.append((ERR_LOCAL_ACCESS, addr, err_source(TILE, owner)))
        if tile_of(dest) is None and ident in self.transfers:
            self.dram_transfers[ident] = self.transfers.pop(ident)
        if tile_of(source) is None and tile_of(dest) == TILE and not result.refused:
            self.transfers.pop(ident, None)
            self.expect_direct(ident, result.bursts, size, source, dest, ack, owner)

    def expect_direct(self, ident, bursts, size, source, dest, ack, owner):
        """Own-tile destination: the bytes each burst writes through the bank port, and one add per burst."""
        landing = {}
        for addr, rows in bursts:
            first = max(addr, source)
            end = min(addr + 32 * rows, source + size)
            bad = any(addr + 32 * row in self.memory.bad_rows for row in range(rows))
            refused = False
            for offset in range(first, end):
                if (offset & ~31) in self.memory.bad_rows:
                    continue
                target = offset - source + dest
                refused |= (target & ~31) in self.refused_rows
                landing[target] = self.memory.read(offset, 1)[0]
            if refused:
                self.errors_expected.append((ERR_REMOTE_ACCESS, first - source + dest, err_source(TILE, owner)))
            if ack and not self.model.allowed(ack, owner, write=True):
                self.errors_expected.append((ERR_REPLY_DROPPED, ack, err_source(TILE, owner)))
            elif ack:
                failure = int(bad or refused)
                self.adds_expected[(ack & ~63, 0 if failure else end - first, failure)] += 1
        for target in [target for target in landing if (target & ~31) in self.refused_rows]:
            del landing[target]
        self.direct[ident] = landing

    # BANK PORT
    def bank_read(self):
        dut = self.dut
        if int(dut.bank_req_op.value) == OP_WRITE:
            self.direct_write()
            return
        if int(dut.bank_req_op.value) != OP_ACK_ADD:
            super().bank_read()
            return
        where = f"cycle {self.cycle}: counter add"
        bank = int(dut.bank_req_bank.value)
        addr = ((1 << 39) | (int(dut.bank_req_tag.value) << TAG_LSB) | (int(dut.bank_req_bank_set.value) << 9)
                | (bank << 6))
        assert int(dut.bank_req_row.value) == 0, f"{where}: row 1"
        assert int(dut.bank_req_rtag.value) >> DMA_BIT & 1, f"{where}: rtag"
        entry = self.model.lookup(addr)
        assert entry is not None and int(dut.bank_req_way.value) == entry.way, f"{where}: way of {addr:#x}"
        data = int(dut.bank_req_data.value)
        value = data & ((1 << 64) - 1)
        failure = (data >> 64) & 1
        self.adds_seen[(addr, value, failure)] += 1
        self.banks.push(self.cycle, bank, int(dut.bank_req_rtag.value), BRSP_OKAY, 0)

    def direct_write(self):
        """A DRAM row written into the own scratchpad: its bytes must be still due from some direct transfer."""
        dut = self.dut
        bank = int(dut.bank_req_bank.value)
        row = ((1 << 39) | (int(dut.bank_req_tag.value) << TAG_LSB) | (int(dut.bank_req_bank_set.value) << 9)
               | (bank << 6) | (int(dut.bank_req_row.value) << 5))
        rtag = int(dut.bank_req_rtag.value)
        where = f"cycle {self.cycle}: direct write {row:#x}"
        assert rtag >> DMA_BIT & 1 and rtag >> DIRECT_BIT & 1 and not rtag >> 7, f"{where}: rtag {rtag:#x}"
        entry = self.model.lookup(row)
        assert entry is not None and int(dut.bank_req_way.value) == entry.way, f"{where}: way"
        assert int(dut.bank_req_owner.value) == OWNER, f"{where}: owner"
        assert int(dut.bank_req_cached.value) == 0, f"{where}: cached"
        strb = int(dut.bank_req_strb.value)
        data = int(dut.bank_req_data.value)
        assert strb, f"{where}: no strobe"
        refused = row in self.refused_rows
        self.direct_writes.append((self.cycle, self.burst_of_tag[rtag & 15], row))
        for lane in range(32):
            if not strb >> lane & 1:
                continue
            value = (data >> (8 * lane)) & 0xFF
            owners = [ident for ident, landing in self.direct.items() if landing.get(row + lane) == value]
            if refused:
                continue
            assert owners, f"{where}: byte {row + lane:#x} = {value:#x} is due from no transfer"
            del self.direct[owners[0]][row + lane]
        self.banks.push(self.cycle, bank, rtag, BRSP_ERROR if refused else BRSP_OKAY, 0)

    # MEMORY
    def sample(self, reply):
        super().sample(reply)
        self.serve_dma()

    def serve_dma(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle
        where = f"cycle {cycle}"

        # Ready for the coming edge, taken against the valids seen now
        self.ar_ready_now = int(rng.random() < self.dma_ready)
        self.aw_ready_now = int(rng.random() < self.dma_ready)
        self.w_ready_now = int(rng.random() < self.dma_ready)
        dut.dma_ar_ready.value = self.ar_ready_now
        dut.dma_aw_ready.value = self.aw_ready_now
        dut.dma_w_ready.value = self.w_ready_now

        if int(dut.dma_ar_valid.value) and self.ar_ready_now:
            tag = int(dut.dma_ar_tag.value)
            addr = int(dut.dma_ar_addr.value)
            beats = int(dut.dma_ar_len.value) + 1
            assert tag not in self.reads, f"{where}: read tag {tag} reused while outstanding"
            assert addr % 32 == 0 and beats <= 16, f"{where}: burst {addr:#x} of {beats}"
            assert addr // 512 == (addr + 32 * beats - 1) // 512, f"{where}: burst crosses 512 bytes"
            data = deque((int.from_bytes(self.memory.read(addr + 32 * k, 32), "little"),
                          int(addr + 32 * k in self.memory.bad_rows)) for k in range(beats))
            self.reads[tag] = (cycle + self.latency, data)
            self.max_reads = max(self.max_reads, len(self.reads))
            self.burst_of_tag[tag] = len(self.ar_log)
            self.ar_log.append((cycle, addr, beats))

        if int(dut.dma_aw_valid.value) and self.aw_ready_now:
            tag = int(dut.dma_aw_tag.value)
            addr = int(dut.dma_aw_addr.value)
            beats = int(dut.dma_aw_len.value) + 1
            busy = {entry[0] for entry in self.writes} | set(self.responses)
            assert tag not in busy, f"{where}: write tag {tag} reused while outstanding"
            self.writes.append((tag, addr, beats))
            self.max_writes = max(self.max_writes, len(busy) + 1)

        if int(dut.dma_w_valid.value) and self.w_ready_now:
            assert self.writes, f"{where}: write data before its address"
            self.w_beats.append((int(dut.dma_w_data.value), int(dut.dma_w_strb.value), int(dut.dma_w_last.value)))
            tag, addr, beats = self.writes[0]
            if self.w_beats[-1][2] or len(self.w_beats) == beats:
                assert len(self.w_beats) == beats and self.w_beats[-1][2], f"{where}: WLAST of a {beats}-beat burst"
                self.writes.popleft()
                self.burst_written(tag, addr, self.w_beats)
                self.w_beats = []

        # Read data: one beat of a burst that is due, in order within the burst
        due = [tag for tag, (when, _) in self.reads.items() if when <= cycle]
        dut.dma_r_valid.value = 0
        if due and rng.random() < self.r_rate:
            if self.shuffle or rng.random() < 0.3:
                tag = rng.choice(due)
            else:
                tag = min(due, key=lambda t: self.reads[t][0])
            _, beats = self.reads[tag]
            data, error = beats.popleft()
            dut.dma_r_valid.value = 1
            dut.dma_r_tag.value = tag
            dut.dma_r_data.value = data
            dut.dma_r_error.value = error
            dut.dma_r_last.value = int(not beats)
            self.r_log.append((cycle, tag, self.burst_of_tag[tag]))
            if not beats:
                del self.reads[tag]

        # Write responses
        done = [tag for tag, (when, _) in self.responses.items() if when <= cycle]
        dut.dma_b_valid.value = 0
        if done and rng.random() < 0.8:
            tag = rng.choice(done)
            _, error = self.responses.pop(tag)
            dut.dma_b_valid.value = 1
            dut.dma_b_tag.value = tag
            dut.dma_b_error.value = error

    def burst_written(self, tag, addr, beats):
        """Match a finished write burst with the next expected packet of a DRAM-destination transfer."""
        where = f"cycle {self.cycle}: write burst {addr:#x}"
        candidates = [ident for ident, packets in self.dram_transfers.items()
                      if packets and packets[0].header.target & ~31 == addr]
        assert candidates, f"{where}: no transfer expects it"
        ident = candidates[0]
        expected = self.dram_transfers[ident].popleft()
        if not self.dram_transfers[ident]:
            del self.dram_transfers[ident]
        header = expected.header
        target, nbytes = header.target, header.nbytes
        assert len(beats) == (target % 32 + nbytes + 31) // 32, f"{where}: {len(beats)} beats"
        poisoned = False
        for k, (data, strb, _) in enumerate(beats):
            row = addr + 32 * k
            lanes = [lane for lane in range(32) if target <= row + lane < target + nbytes]
            bad = any(((expected.source + row + lane - target) & ~31) in self.memory.bad_rows for lane in lanes)
            poisoned |= bad
            wanted = 0 if bad else sum(1 << lane for lane in lanes)
            assert strb == wanted, f"{where}: beat {k} strobes {strb:#x} expected {wanted:#x}"
            for lane in lanes:
                if not bad:
                    value = (data >> (8 * lane)) & 0xFF
                    assert value == expected.payload[row + lane - target], f"{where}: byte {row + lane:#x}"
                    self.dram_written[row + lane] = value
        error = int(addr in self.write_bad)
        self.responses[tag] = (self.cycle + self.latency // 3, error)
        owner = header.domain
        if error:
            self.errors_expected.append((ERR_LOCAL_ACCESS, addr, err_source(TILE, owner)))
        if header.ack_addr and not self.model.allowed(header.ack_addr, owner, write=True):
            self.errors_expected.append((ERR_REPLY_DROPPED, header.ack_addr, err_source(TILE, owner)))
        elif header.ack_addr:
            failure = int(error or poisoned)
            self.adds_expected[(header.ack_addr & ~63, 0 if failure else nbytes, failure)] += 1

    async def reset(self, cycles=4):
        await super().reset(cycles)
        self.dma_clear()
        self.dram_transfers = {}
        self.direct = {}
        self.adds_expected = Counter()
        self.adds_seen = Counter()

    def check_dma(self):
        assert not self.dram_transfers, "DRAM-destination packets never written"
        missing = {ident: len(landing) for ident, landing in self.direct.items() if landing}
        assert not missing, f"direct bytes never written, per transfer: {missing}"
        assert self.adds_seen == self.adds_expected, (
            f"counter adds {sorted(self.adds_seen.items())} expected {sorted(self.adds_expected.items())}")


async def start_dma(dut, seed, **kwargs):
    bench = DmaBench(dut, seed, **kwargs)
    await bench.start()
    return bench


def dram(offset):
    return DRAM + offset


def random_dram_command(rng, kind):
    size = rng.choice([1, 5, 32, 33, 64, 100, 255, 256, 257, 511, 512, 513, 700, 1024, 1500, 3000, 5000])
    ack_own = own(0x7F00 + 64 * rng.randrange(4))
    local = rng.randrange(0, 0x8000 - size)
    if kind == "dram_to_own":
        return size, dram(rng.randrange(1 << 20)), own(rng.randrange(0x8000, 0x10000 - size)), ack_own
    if kind == "dram_to_remote":
        return size, dram(rng.randrange(1 << 20)), remote(REMOTE, rng.randrange(1 << 24)), remote(THIRD, 0x80)
    if kind == "own_to_dram":
        return size, own(local), dram(rng.randrange(1 << 20)), rng.choice([ack_own, 0])
    if kind == "dram_to_dram":
        return size, dram(0x1000), dram(0x9000), ack_own
    if kind == "remote_to_dram":
        return size, remote(REMOTE, 0x40), dram(0x2000), ack_own
    if kind == "dram_ack_denied":  # the counter belongs to another domain: the add is dropped
        return size, own(local), dram(rng.randrange(1 << 20)), own(0x20040)
    if kind == "dram_ack_far":
        return size, own(local), dram(0x3000), remote(THIRD, 0x40)
    if kind == "direct_ack_far":  # the own tile writes and credits the bytes, so the counter must be local
        return size, dram(rng.randrange(1 << 20)), own(rng.randrange(0x8000, 0x10000 - size)), remote(THIRD, 0x40)
    if kind == "dram_past_region":
        return 4096, dram((1 << 30) - 2048), own(0x8000), ack_own
    if kind == "dram_no_region":
        return size, 0x1000, own(0x8000), ack_own
    raise ValueError(kind)


DMA_GOOD = ["dram_to_own", "dram_to_remote", "own_to_dram"]
DMA_ADD_DENIED = ["dram_ack_denied"]
DMA_BAD = ["dram_to_dram", "remote_to_dram", "dram_ack_far", "direct_ack_far", "dram_past_region",
           "dram_no_region"]


@cocotb.test()
async def test_dram_random(dut):
    """DRAM sources and destinations mixed with local transfers and refusals, backpressure on every channel."""
    bench = await start_dma(dut, 31, out_ready=0.8, bank_ready=0.8)
    rng = bench.rng
    for _ in range(80):
        kind = rng.choice(DMA_GOOD * 3 + DMA_BAD + DMA_ADD_DENIED + ["local"])
        if kind == "local":
            bench.command(rng.randrange(1, 600), own(rng.randrange(0x4000)), remote(REMOTE, rng.randrange(1 << 20)),
                          own(0x7F00))
        else:
            bench.command(*random_dram_command(rng, kind))
    await bench.run()
    assert bench.released_total == bench.commands_total, "every slot released"
    bench.check_errors()
    bench.check_dma()
    dut._log.info(f"{len(bench.ar_log)} read bursts, at most {bench.max_reads} reads and {bench.max_writes} writes "
                  f"in flight")


@cocotb.test()
async def test_dram_errors(dut):
    """Error responses on reads and writes and uncorrectable source rows: poison, failure adds and log entries."""
    bench = await start_dma(dut, 32)
    rng = bench.rng
    for _ in range(6):
        bench.memory.bad_rows.add(dram(rng.randrange(1 << 16)) & ~31)
        bench.memory.bad_rows.add(own(rng.randrange(0x4000)) & ~31)
    for _ in range(24):
        bench.write_bad.add(dram(rng.randrange(1 << 16)) & ~255)
    for _ in range(40):
        kind = rng.choice(DMA_GOOD)
        size, source, dest, ack = random_dram_command(rng, kind)
        if kind == "own_to_dram":
            source, dest, ack = own(rng.randrange(0x4000)), dram(rng.randrange(1 << 16)), own(0x7F00)
        else:
            source = dram(rng.randrange(1 << 16))
        bench.command(size, source, dest, ack)
    await bench.run()
    bench.check_errors()
    bench.check_dma()
    assert any(cls == ERR_LOCAL_ACCESS for cls, _, _ in bench.errors_seen), "no memory error logged"
    assert bench.poisoned_flits, "no poisoned flit"


@cocotb.test()
async def test_dram_bursts_in_flight(dut):
    """Sixteen read bursts of 512 bytes are in flight at once against a 150-cycle memory."""
    bench = await start_dma(dut, 33, out_ready=1.0, dma_ready=1.0, r_rate=1.0)
    bench.command(65536, dram(0x10000), own(0x0000), own(0x7F00))
    await bench.run()
    bench.check_errors()
    assert bench.max_reads == 16, f"at most {bench.max_reads} bursts in flight"
    assert all(beats == 16 for _, _, beats in bench.ar_log), "a burst of less than 512 bytes"


@cocotb.test()
async def test_dram_to_scratchpad_rate(dut):
    """64 KiB from DRAM to the own scratchpad at a 150-cycle memory, bytes per cycle from the first to the last
    read beat, as the specification's figure counts them."""
    bench = await start_dma(dut, 34, out_ready=1.0, dma_ready=1.0, r_rate=1.0, bank_ready=1.0)
    bench.command(65536, dram(0x20000), own(0x0000), own(0x7F00))
    await bench.run()
    bench.check_errors()
    bench.check_dma()
    first, last = bench.r_log[0][0], bench.r_log[-1][0]
    rate = 65536 / (last - first + 1)
    total = 65536 / (bench.cycle - bench.command_cycles[0] + 1)
    dut._log.info(f"DRAM to scratchpad, 64 KiB, {MEMORY_LATENCY}-cycle memory: {rate:.2f} B/cycle from first to "
                  f"last read beat, {total:.2f} B/cycle from the command to the last add")
    assert not any(header.dest_tile == TILE for _, header, _ in bench.sent_packets), "a packet to the own tile"
    assert rate >= 28.0, f"{rate:.2f} B/cycle"


@cocotb.test()
async def test_dram_direct_out_of_order(dut):
    """Bursts return in any order and interleave; each one's rows are written while earlier bursts are still
    outstanding, at odd sizes and lane offsets, with bank and memory backpressure."""
    bench = await start_dma(dut, 37, bank_ready=0.7, r_rate=0.8)
    bench.shuffle = True
    rng = bench.rng
    for _ in range(12):
        size = rng.choice([700, 1024, 2047, 3000, 4096, 5000])
        source = dram(rng.randrange(1 << 20))
        dest = own(rng.randrange(0x8000, 0x10000 - size))
        bench.command(size, source, dest, own(0x7F00 + 64 * rng.randrange(4)))
    await bench.run()
    bench.check_errors()
    bench.check_dma()
    # A write ahead of an older burst's last beat shows that the buffer does not wait on issue order.
    last_beat = {}
    for cycle, _, burst in bench.r_log:
        last_beat[burst] = cycle
    ahead = sum(any(last_beat.get(older, 0) > cycle for older in range(burst))
                for cycle, burst, _ in bench.direct_writes)
    dut._log.info(f"{len(bench.direct_writes)} direct writes, {ahead} of them while an older burst still had "
                  f"beats to come; at most {bench.max_reads} bursts in flight")
    assert ahead, "no row written before an older burst returned"
    assert bench.max_reads >= 8, f"at most {bench.max_reads} bursts in flight"


@cocotb.test()
async def test_dram_direct_refused_rows(dut):
    """Direct writes that the banks refuse fail their burst: a failure add, one remote access error per burst,
    and the other bursts credited."""
    bench = await start_dma(dut, 38)
    for offset in (0x8400, 0x9020, 0xA1E0):
        bench.refused_rows.add(own(offset))
    bench.command(8192, dram(0x3000), own(0x8000), own(0x7F00))
    bench.command(1500, dram(0x7013), own(0x9C05), own(0x7F40))
    await bench.run()
    bench.check_errors()
    bench.check_dma()
    assert any(cls == ERR_REMOTE_ACCESS for cls, _, _ in bench.errors_seen), "no refusal logged"
    assert any(failure for (_, _, failure) in bench.adds_seen), "no failure add"


@cocotb.test()
async def test_dram_reset_mid_transfer(dut):
    """Reset with bursts outstanding; the memory side forgets them, and a new transfer runs after the reset."""
    bench = await start_dma(dut, 35)
    bench.command(8192, dram(0x4000), own(0x8000), own(0x7F00))
    bench.command(2048, own(0x1000), dram(0x8000), own(0x7F40))
    while len(bench.ar_log) < 8 or not bench.responses:
        await bench.step()
    await bench.reset()
    bench.command(1000, dram(0x5010), remote(REMOTE, 0x300), own(0x7F00))
    bench.command(700, own(0x2004), dram(0x9000), own(0x7F40))
    await bench.run()
    bench.check_errors()
    bench.check_dma()




@cocotb.test()
async def test_dram_jobs_wait_alone(dut):
    """Local transfers go on while more DRAM-source transfers wait than the burst reader takes."""
    bench = await start_dma(dut, 36, out_ready=1.0)
    for number in range(5):
        bench.command(16384, dram(0x40000 * (number + 1)), remote(REMOTE, 0x100000 * (number + 1)), own(0x7F00))
    for _ in range(40):
        await bench.step()
    bench.command(512, own(0x1000), remote(THIRD, 0x2000), own(0x7F40))
    await bench.run()
    bench.check_errors()
    local = [cycle for cycle, header, _ in bench.sent_packets if header.dest_tile == THIRD]
    dram_packets = [cycle for cycle, header, _ in bench.sent_packets if header.dest_tile == REMOTE]
    first_job_end = sorted(dram_packets)[63]
    assert max(local) < first_job_end, f"the local transfer ended at {max(local)}, the first DRAM one at {first_job_end}"


@cocotb.test()
async def test_dram_direct_unlanded_by_epoch(dut):
    """A direct burst checked before an epoch change stays unlanded in its epoch while its beats trickle in
    from memory and until its writes and its counter add are answered; bursts checked after it count in the
    new epoch."""
    bench = await start_dma(dut, 39, r_rate=0.25)
    bench.shuffle = True
    bench.command(4096, dram(0x5000), own(0x8000), own(0x7F00))

    def unlanded():
        value = int(dut.lookup_unlanded.value)
        return value & 1, value >> 1

    while not bench.direct_writes:
        await bench.step()
    # The burst just written was checked in epoch 0; from here on the table is in epoch 1.
    number = bench.direct_writes[-1][1]
    tag = next(t for t, n in bench.burst_of_tag.items() if n == number)
    bench.epoch = 1
    held = 0
    seen_new = False
    start = bench.cycle
    while bench.busy() or bench.completions:
        await bench.step()
        assert bench.cycle - start < 20000, "watchdog"
        old, new = unlanded()
        seen_new |= bool(new)
        if tag in bench.reads:
            held += 1
            assert old == 1, f"cycle {bench.cycle}: burst {number} shown landed with beats still to come"
    for _ in range(40):
        await bench.step()
    bench.check_errors()
    bench.check_dma()
    dut._log.info(f"burst {number} unlanded over {held} cycles of its read")
    assert held > 0, "the burst had no beats left after the change"
    assert seen_new, "no burst checked after the change showed in epoch 1"
    assert unlanded() == (0, 0), f"flags {unlanded()} after every write and add answered"
