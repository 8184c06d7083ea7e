import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiProt

from dv.model.cached import MemoryFault
from dv.model.params import DECERR, LINE_BYTES, OKAY, SLVERR

from .memory import MemoryPortMonitor, MemorySide

LATENCY = 150
BASE = 0x10_0000
LINE = {"cache": 0b0011, "prot": AxiProt(0)}


async def start(dut, busy):
    dut.rst_ni.value = 1
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk_i)
    memory = MemorySide(dut, latency=LATENCY, busy=busy, seed=3)
    monitor = MemoryPortMonitor(dut)
    await ClockCycles(dut.clk_i, 2)
    return master, memory, monitor


def master_reset(master, active):
    for port in (master.write_if, master.read_if):
        channels = [getattr(port, name) for name in ("aw_channel", "w_channel", "b_channel", "ar_channel",
                                                     "r_channel") if hasattr(port, name)]
        for unit in [port, *channels]:
            unit.assert_reset(active)


@cocotb.test()
async def latency_order_and_errors(dut):
    """Lines written and read back on distinct IDs under backpressure: data, latency, reordering, errors."""
    master, memory, monitor = await start(dut, busy=0.3)
    rng = random.Random(5)
    image = {BASE + LINE_BYTES * index: bytes(rng.randrange(256) for _ in range(LINE_BYTES)) for index in range(24)}
    memory.faults.append(MemoryFault(BASE + 0x40, BASE + 0x80, DECERR, reads=True, writes=False, count=1))
    memory.faults.append(MemoryFault(BASE + 0x1000, BASE + 0x1040, SLVERR, reads=False, writes=True, count=1))
    events = [master.init_write(addr, image[addr], awid=index, **LINE) for index, addr in enumerate(image)]
    for event in events:
        await event.wait()
        assert event.data.resp == OKAY
    events = [(addr, master.init_read(addr, LINE_BYTES, arid=index, **LINE)) for index, addr in enumerate(image)]
    for addr, event in events:
        await event.wait()
        if addr == BASE + 0x40:
            assert event.data.resp == DECERR
        else:
            assert event.data.resp == OKAY and event.data.data == image[addr], f"line {addr:#x}"
    reads = [item for item in monitor.history if item.channel == "ar"]
    latencies = [item.data_cycles[0] - item.cycle for item in reads]
    assert min(latencies) >= LATENCY, f"first R beat {min(latencies)} cycles after its address"
    finished = [item.ident for item in sorted(reads, key=lambda item: item.data_cycles[-1])]
    assert finished != sorted(finished), "responses came back in address order only"
    event = master.init_write(BASE + 0x1000, bytes(LINE_BYTES), awid=1, **LINE)
    await event.wait()
    assert event.data.resp == SLVERR
    assert memory.read(BASE + 0x1000, LINE_BYTES) == bytes(LINE_BYTES)
    assert not monitor.violations, monitor.violations[:3]


@cocotb.test()
async def error_map_rows(dut):
    """The error map fails the read beats of its rows only, and a whole write burst that covers one of them,
    which then stores nothing; cleared rows answer OKAY again."""
    master, memory, monitor = await start(dut, busy=0.2)
    base = BASE + 0x2000
    rng = random.Random(9)
    image = bytes(rng.randrange(256) for _ in range(128))
    memory.write(base, image)
    burst = {"cache": 0b0011, "prot": AxiProt(0), "size": 5}
    memory.set_errors(base + 0x20, base + 0x40, SLVERR)
    memory.set_errors(base + 0x60, base + 0x61, DECERR, reads=False, writes=True)
    answer = await master.read(base, 128, arid=17, **burst)
    item = [item for item in monitor.history if item.channel == "ar"][-1]
    assert item.resp == [OKAY, SLVERR, OKAY, OKAY], f"read beats answered {item.resp}"
    assert answer.data[:32] + answer.data[64:] == image[:32] + image[64:]
    answer = await master.write(base, bytes(128), awid=17, **burst)
    assert answer.resp == DECERR and memory.read(base, 128) == image, "a failed write burst stored bytes"
    answer = await master.write(base, bytes(64), awid=18, **burst)
    assert answer.resp == OKAY and memory.read(base, 64) == bytes(64)
    assert [(item.write, item.addr, item.resp) for item in memory.failures(base, base + 128)] == [
        (False, base, SLVERR), (True, base, DECERR)]
    memory.clear_errors(base, base + 128)
    answer = await master.read(base, 128, arid=19, **burst)
    assert answer.resp == OKAY and answer.data == bytes(64) + image[64:]
    assert len(memory.failed) == 2 and not monitor.violations, monitor.violations[:3]


@cocotb.test()
async def monitor_finds_reset_breaches(dut):
    """Nothing isolates this loop, so a master reset with reads outstanding and a write beat offered breaks
    the reset rules: the monitor flags the beat withdrawn and the new address issued while old responses are
    due."""
    master, memory, monitor = await start(dut, busy=0.0)
    # responses held back, as the master would take old ones for new
    for source in (memory.r, memory.b):
        source.set_pause_generator(itertools.repeat(True))
    for index in range(4):
        master.init_read(BASE + LINE_BYTES * index, LINE_BYTES, arid=index, **LINE)
    memory.hold_write_data(True)
    master.init_write(BASE + 0x400, bytes(LINE_BYTES), awid=2, **LINE)
    for _ in range(50):
        await RisingEdge(dut.clk_i)
        if int(dut.m_axi_wvalid.value):
            break
    await ClockCycles(dut.clk_i, 2)
    dut.rst_ni.value = 0
    master_reset(master, True)
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    master_reset(master, False)
    memory.hold_write_data(False)
    master.init_read(BASE + 0x800, LINE_BYTES, arid=7, **LINE)
    await ClockCycles(dut.clk_i, 2 * LATENCY)
    text = " | ".join(message for _, message in monitor.violations)
    for expected in ("W payload or valid changed before its handshake", "a new address while old responses are due"):
        assert expected in text, f"monitor missed: {expected}; it said {text}"


@cocotb.test()
async def monitor_finds_breaches(dut):
    """The port monitor flags an ID reused while outstanding, a read of a line being written, prot and
    cache values the port never carries."""
    master, memory, monitor = await start(dut, busy=0.0)
    master.init_read(BASE, LINE_BYTES, arid=3, **LINE)
    master.init_read(BASE + 0x200, LINE_BYTES, arid=3, **LINE)
    master.init_write(BASE + 0x400, bytes(LINE_BYTES), awid=4, **LINE)
    await ClockCycles(dut.clk_i, 4)
    master.init_read(BASE + 0x400, LINE_BYTES, arid=5, **LINE)
    master.init_read(BASE + 0x800, LINE_BYTES, arid=6, cache=0b0111)
    await ClockCycles(dut.clk_i, 3 * LATENCY)
    text = " | ".join(message for _, message in monitor.violations)
    for expected in ("ID already outstanding", "read of a line with a write outstanding", "prot 2", "AxCACHE"):
        assert expected in text, f"monitor missed: {expected}; it said {text}"
