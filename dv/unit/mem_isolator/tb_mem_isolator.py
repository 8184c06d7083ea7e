"""The memory-port isolator between an AXI master playing the tile and the memory side of the cache top's
testbench, which is never reset with the tile."""

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiProt

from dv.model.params import OKAY
from dv.top.memory import MemoryPortMonitor, MemorySide, pause_pattern

PERIOD_NS = 2
READ_BASE = 0x10_0000
READ_BYTES = 0x4000
WRITE_BASE = 0x20_0000
WRITE_BYTES = 0x80000
LINE_BYTES = 64
ROW_BYTES = 32
CACHE_LINE = 0b0011
CACHE_NONE = 0b0000
MISS_IDS = list(range(16))
DMA_IDS = list(range(16, 32))
PLAIN = AxiProt(0)
WATCHDOG_US = 200  # a hang fails the test, it never runs out the harness's time


class TileSide:
    """Handshake cycles on the tile side, counted like the port monitor's."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cycles = {channel: [] for channel in ("aw", "w", "ar", "r", "b")}
        cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            for channel in self.cycles:
                valid = getattr(self.dut, f"s_axi_{channel}valid")
                ready = getattr(self.dut, f"s_axi_{channel}ready")
                if int(valid.value) and int(ready.value):
                    self.cycles[channel].append(self.cycle)


class Bench:
    def __init__(self, dut, latency, busy, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        dut.rst_ni.value = 0
        dut.mem_rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        self.master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk_i)
        self.memory = MemorySide(dut, latency=latency, busy=busy, seed=seed)
        self.port = MemoryPortMonitor(dut)
        self.memory.monitor = self.port
        self.tile = TileSide(dut)

    async def power_on(self):
        await ClockCycles(self.dut.clk_i, 4)
        self.dut.rst_ni.value = 1
        self.dut.mem_rst_ni.value = 1
        await ClockCycles(self.dut.clk_i, 2)

    def tile_reset(self, active):
        self.dut.rst_ni.value = int(not active)
        for port in (self.master.write_if, self.master.read_if):
            channels = [getattr(port, name) for name in ("aw_channel", "w_channel", "b_channel", "ar_channel",
                                                         "r_channel") if hasattr(port, name)]
            for unit in [port, *channels]:
                unit.assert_reset(active)

    def tile_backpressure(self, busy):
        for seed, channel in enumerate((self.master.read_if.r_channel, self.master.write_if.b_channel)):
            channel.set_pause_generator(pause_pattern(random.Random(seed + 7), busy))

    def check_port(self):
        assert not self.port.violations, f"memory port rules broken: {self.port.violations[:4]}"


def deltas(before, after):
    return [late - early for early, late in zip(before, after)]


# NORMAL OPERATION


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def SliceCost(dut):
    """Back-to-back reads and a 16-beat write with the memory always ready: each address and data beat
    reaches memory one cycle after the tile hands it over, at the tile's rate; responses pass in the same
    cycle."""
    bench = Bench(dut, latency=20, busy=0.0, seed=1)
    await bench.power_on()
    master = bench.master
    reads = [master.init_read(READ_BASE + ROW_BYTES * index, ROW_BYTES, arid=index, cache=CACHE_NONE, prot=PLAIN)
             for index in range(16)]
    for event in reads:
        await event.wait()
    data = bytes(bench.rng.randrange(256) for _ in range(512))
    write = master.init_write(WRITE_BASE, data, awid=16, cache=CACHE_LINE, prot=PLAIN)
    await write.wait()
    await ClockCycles(dut.clk_i, 4)
    port = bench.port
    tile = bench.tile.cycles
    memory_ar = [item.cycle for item in port.history if item.channel == "ar"]
    memory_aw = [item.cycle for item in port.history if item.channel == "aw"]
    memory_w = [cycle for cycle, _, _ in port.w_beats]
    memory_r = [cycle for cycle, _, _ in port.r_beats]
    memory_b = [cycle for cycle, _, _ in port.b_responses]
    cost = {
        "AR": set(deltas(tile["ar"], memory_ar)),
        "AW": set(deltas(tile["aw"], memory_aw)),
        "W": set(deltas(tile["w"], memory_w)),
        "R": set(deltas(memory_r, tile["r"])),
        "B": set(deltas(memory_b, tile["b"])),
    }
    cocotb.log.info("isolator latency per channel in cycles: %s", cost)
    assert cost == {"AR": {1}, "AW": {1}, "W": {1}, "R": {0}, "B": {0}}, cost
    # full rate: the memory side is never slower than the tile side over a run of handshakes
    span = {channel: (cycles[-1] - cycles[0]) for channel, cycles in (("ar", memory_ar), ("w", memory_w))}
    assert span["ar"] == tile["ar"][-1] - tile["ar"][0] and span["w"] == 15, span
    print(f"isolator cost: one cycle on AW, W and AR, none on R and B; 16 write beats in {span['w'] + 1} cycles")
    assert all(event.data.resp == OKAY for event in reads)
    assert bench.memory.read(WRITE_BASE, 512) == data
    bench.check_port()


# RESETS OF THE TILE SIDE


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ResetWithAddressHeld(dut):
    """Memory holds AWREADY, ARREADY and WREADY low while the tile resets: the offered address and beat stay
    up across the reset, the burst is closed with zero strobes, and a read issued in the first cycle after
    the reset waits until the old read is answered."""
    bench = Bench(dut, latency=30, busy=0.0, seed=2)
    await bench.power_on()
    memory = bench.memory
    rng = bench.rng
    old = bytes(rng.randrange(256) for _ in range(128))
    lines = bytes(rng.randrange(256) for _ in range(256))
    memory.write(WRITE_BASE, old)
    memory.write(READ_BASE, lines)
    for sink in (memory.aw, memory.ar):
        sink.set_pause_generator(itertools.repeat(True))
    memory.hold_write_data(True)
    new = bytes(rng.randrange(256) for _ in range(128))
    bench.master.init_write(WRITE_BASE, new, awid=17, cache=CACHE_LINE, prot=PLAIN)
    bench.master.init_read(READ_BASE + 0x80, LINE_BYTES, arid=3, cache=CACHE_LINE, prot=PLAIN)
    await ClockCycles(dut.clk_i, 12)
    assert int(dut.m_axi_awvalid.value) and int(dut.m_axi_arvalid.value) and int(dut.m_axi_wvalid.value)
    bench.tile_reset(True)
    await ClockCycles(dut.clk_i, 3)
    memory.set_busy(0.0)
    memory.hold_write_data(False)
    await RisingEdge(dut.clk_i)
    bench.tile_reset(False)
    event = bench.master.init_read(READ_BASE, LINE_BYTES, arid=3, cache=CACHE_LINE, prot=PLAIN)
    await event.wait()
    port = bench.port
    reads = [item for item in port.history if item.channel == "ar"]
    assert len(reads) == 2 and reads[1].cycle > reads[0].data_cycles[-1], "the new read passed the old one"
    assert event.data.resp == OKAY and event.data.data == lines[:LINE_BYTES], "the new read took old data"
    await ClockCycles(dut.clk_i, 60)
    assert memory.read(WRITE_BASE, 128) == new[:ROW_BYTES] + old[ROW_BYTES:], "only the offered beat is written"
    assert port.zero_beats == 3 and port.discarded == 2, (port.zero_beats, port.discarded)
    bench.check_port()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def RandomResets(dut):
    """Lines, single beats and DMA bursts both ways with backpressure on every channel, and a reset of the
    tile side at a random point of each round: old data never reaches the tile, finished writes are in
    memory, cut ones leave each byte old or new."""
    bench = Bench(dut, latency=60, busy=0.4, seed=3)
    bench.tile_backpressure(0.3)
    await bench.power_on()
    rng = bench.rng
    memory = bench.memory
    read_image = bytes(rng.randrange(256) for _ in range(READ_BYTES))
    memory.write(READ_BASE, read_image)
    old_image = rng.randbytes(WRITE_BYTES)
    memory.write(WRITE_BASE, old_image)
    next_write = [WRITE_BASE]
    ops = []

    def done(op):
        # the master answers an operation it flushed in reset with no data
        return op["event"].is_set() and op["event"].data is not None

    def allocate(nbytes):
        addr = next_write[0]
        next_write[0] += (nbytes + 511) // 512 * 512
        assert next_write[0] <= WRITE_BASE + WRITE_BYTES
        return addr

    def shape(rng, ident):
        if ident in DMA_IDS:
            nbytes = ROW_BYTES * rng.randrange(1, 17)
            return nbytes, CACHE_LINE
        if rng.random() < 0.6:
            return LINE_BYTES, CACHE_LINE
        return ROW_BYTES, CACHE_NONE

    async def traffic(round_index, stop):
        free = {"r": MISS_IDS + DMA_IDS, "w": MISS_IDS + DMA_IDS}
        busy = {"r": {}, "w": {}}
        while not stop[0]:
            for side in ("r", "w"):
                for ident, op in list(busy[side].items()):
                    if op["event"].is_set():
                        del busy[side][ident]
                        free[side].append(ident)
            side = rng.choice(("r", "w"))
            if free[side] and rng.random() < 0.3:
                ident = free[side].pop(rng.randrange(len(free[side])))
                nbytes, cache = shape(rng, ident)
                if side == "r":
                    addr = READ_BASE + rng.randrange(0, READ_BYTES - 512, 512)
                    event = bench.master.init_read(addr, nbytes, arid=ident, cache=cache, prot=PLAIN)
                    op = dict(kind="read", addr=addr, nbytes=nbytes, event=event, round=round_index)
                else:
                    addr = allocate(nbytes)
                    data = bytes(rng.randrange(256) for _ in range(nbytes))
                    event = bench.master.init_write(addr, data, awid=ident, cache=cache, prot=PLAIN)
                    op = dict(kind="write", addr=addr, nbytes=nbytes, data=data, event=event, round=round_index)
                busy[side][ident] = op
                ops.append(op)
            await RisingEdge(dut.clk_i)

    rounds = 10
    for round_index in range(rounds):
        stop = [False]
        runner = cocotb.start_soon(traffic(round_index, stop))
        await ClockCycles(dut.clk_i, rng.randrange(20, 400))
        stop[0] = True
        await runner
        if round_index == rounds - 1:
            break
        bench.tile_reset(True)
        await ClockCycles(dut.clk_i, rng.randrange(1, 7))
        bench.tile_reset(False)
    last = [op for op in ops if op["round"] == rounds - 1]
    for op in last:
        for _ in range(20000):
            if op["event"].is_set():
                break
            await RisingEdge(dut.clk_i)
        assert done(op), f"{op['kind']} at {op['addr']:#x} after the last reset never finished"
    await ClockCycles(dut.clk_i, 400)
    assert memory.idle(), "memory still has transactions after the run"
    finished = cut = 0
    for op in ops:
        if op["kind"] == "read":
            if done(op):
                finished += 1
                expected = read_image[op["addr"] - READ_BASE:][: op["nbytes"]]
                assert op["event"].data.resp == OKAY and op["event"].data.data == expected, \
                    f"read at {op['addr']:#x} of round {op['round']} returned other data"
            continue
        held = memory.read(op["addr"], op["nbytes"])
        old = old_image[op["addr"] - WRITE_BASE:][: op["nbytes"]]
        if done(op):
            finished += 1
            assert op["event"].data.resp == OKAY and held == op["data"], f"write at {op['addr']:#x} lost"
        else:
            cut += 1
            bad = [index for index in range(op["nbytes"]) if held[index] not in (old[index], op["data"][index])]
            assert not bad, f"cut write at {op['addr']:#x}: {len(bad)} bytes neither old nor new"
    port = bench.port
    cocotb.log.info("%d operations, %d finished, %d writes cut, %d tile resets; %d old responses discarded, "
                    "%d zero-strobe beats", len(ops), finished, cut, port.resets, port.discarded,
                    port.zero_beats)
    assert port.discarded and port.zero_beats, "no reset met an open transaction"
    bench.check_port()
