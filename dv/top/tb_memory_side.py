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
async def reset_isolation(dut):
    """A reset with reads outstanding and a write burst cut: the burst is closed with zero strobes, old
    responses never reach the master, and new addresses wait until the old responses are in."""
    master, memory, monitor = await start(dut, busy=0.0)
    rng = random.Random(6)
    old = bytes(rng.randrange(256) for _ in range(512))
    memory.write(BASE, old)
    for index in range(8):
        master.init_read(BASE + LINE_BYTES * index, LINE_BYTES, arid=index, **LINE)
    memory.w.set_pause_generator(iter(lambda: rng.random() < 0.9, None))
    new = bytes(rng.randrange(256) for _ in range(512))
    master.init_write(BASE, new, awid=2, **LINE)
    for _ in range(400):
        await RisingEdge(dut.clk_i)
        if monitor.writes and 2 <= len(monitor.w_beats) < 16:
            break
    old_due = max(item.cycle for item in monitor.history if item.channel == "ar") + LATENCY
    dut.rst_ni.value = 0
    master_reset(master, True)
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    master_reset(master, False)
    memory.w.clear_pause_generator()
    memory.w.pause = False
    reset_cycle = monitor.cycle
    event = master.init_read(BASE, 512, arid=0, **LINE)
    await event.wait()
    first_address = [item.cycle for item in monitor.history if item.channel == "ar"][-1]
    assert first_address >= max(old_due, reset_cycle), "a new address passed while old responses were due"
    assert 0 < memory.zero_beats < 16, f"{memory.zero_beats} zero-strobe beats closed the cut burst"
    sent = 16 - memory.zero_beats
    expected = new[: 32 * sent] + old[32 * sent :]
    assert event.data.data == expected, "memory does not hold the beats sent before the reset and no other"
    assert memory.discarded == 9, f"{memory.discarded} old responses discarded, 9 expected"
    await ClockCycles(dut.clk_i, 2 * LATENCY)
    assert memory.idle()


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
