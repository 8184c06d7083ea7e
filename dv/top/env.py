import logging
import os
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster, AxiRam
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd
from cocotbext.axi.axi_ram import AxiRamRead
from cocotbext.axi.constants import AxiProt

from dv.model import registers as reg
from dv.model.link_tile import QueueTileModel
from dv.model.params import ST_SCRATCHPAD
from dv.model.registers import Registers
from dv.model.tile import Release

from .scoreboard import AddressBeat, CoreScoreboard

CLOCK_NS = 2
MEMORY_LATENCY = 150
TILE_ID = 5
SETS = int(os.environ.get("SCN_SETS", "128"))


def release_from_env():
    """Units of the release under test, from SCN_RELEASE."""
    built = set(filter(None, os.environ.get("SCN_RELEASE", "reconfig,network").split(",")))
    return Release(
        reconfig="reconfig" in built,
        miss="miss" in built,
        queues="queues" in built,
        network="network" in built,
    )


def window(tile=TILE_ID):
    return (1 << 39) | (tile << 32)


def user(domain, privileged=False):
    return (int(privileged) << 4) | domain


def pause_pattern(rng, busy):
    """Endless ready pattern: low with probability busy."""
    while True:
        yield rng.random() < busy


async def send_held(clock, network, send, header, payload, after=3, limit=2000):
    """Send a packet whose delivery the network stops after its first flits, and return the pause once those
    flits have reached the tile and 100 more cycles have passed."""
    pause = network.pause(lambda head: head.opcode == header.opcode and head.source_tile == header.source_tile,
                          after=after)
    send(header, payload)
    for _ in range(limit):
        if pause.packet is not None and len(pause.packet.delivered_cycles) == after:
            await ClockCycles(clock, 100)
            return pause
        await RisingEdge(clock)
    raise AssertionError(f"the first {after} flits of {header} did not reach the tile")


async def last_flit_cycle(clock, network, pause, cycle, limit=2000):
    """Tile cycle of a held packet's last flit, once the network has delivered it."""
    for _ in range(limit):
        if pause.packet.delivered:
            # the network counts its own cycles from the first reset
            return pause.packet.delivered_cycles[-1] + cycle() - network.cycle
        await RisingEdge(clock)
    raise AssertionError(f"the last flit of {pause.packet} never reached the tile")


class SlowRamRead(AxiRamRead):
    """Read side of the memory model, answering each burst after a fixed latency."""

    latency = MEMORY_LATENCY

    async def _read(self, address, length):
        await ClockCycles(self.clock, self.latency)
        return await super()._read(address, length)


class MemoryModel(AxiRam):
    def __init__(self, bus, clock, reset, size):
        super().__init__(bus, clock, reset, reset_active_level=False, size=size)
        self.read_if = SlowRamRead(bus.read, clock, reset, reset_active_level=False, mem=self.mem)


class WatchdogExpired(AssertionError):
    pass


# MONITOR


class CoreMonitor(pyuvm.uvm_component):
    """Samples every handshake of the core port, the reset rules and the idle link."""

    def build_phase(self):
        self.dut = cocotb.top
        self.scoreboard = None
        self.cycle = 0
        self.rvalid_seen = {}
        self.reset_violations = []
        self.credits = [0, 0]
        self.noc_out_flits = 0
        self.memory_requests = 0
        self.apb_wait_states = []
        self.in_reset = False
        self.memory_port = True
        self.memory_reset_cycles = 0

    async def run_phase(self):
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            if self.memory_port:
                self.memory_reset_cycles = 0 if int(dut.mem_rst_ni.value) else self.memory_reset_cycles + 1
            if not int(dut.rst_ni.value):
                # Reset is synchronous: outputs answer it from the edge after the first one that samples it
                if self.in_reset:
                    self._check_closed("reset")
                self.in_reset = True
                continue
            self.in_reset = False
            self._sample()

    def _check_closed(self, phase):
        dut = self.dut
        closed = [
            "s_axi_awready",
            "s_axi_wready",
            "s_axi_arready",
            "s_axi_bvalid",
            "s_axi_rvalid",
            "apb_pready",
            "noc_out_valid",
            "irq_o",
        ]
        # The memory port closes with its own reset; a reset of the tile alone leaves old transactions open
        if self.memory_port and self.memory_reset_cycles > 1:
            closed += ["m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready"]
        for name in closed:
            if int(getattr(dut, name).value):
                self.reset_violations.append((self.cycle, phase, name))
        if int(dut.noc_in_credit.value):
            self.reset_violations.append((self.cycle, phase, "noc_in_credit"))

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        ar = aw = w = r = b = None
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            ar = AddressBeat(
                cycle,
                int(dut.s_axi_arid.value),
                int(dut.s_axi_araddr.value),
                int(dut.s_axi_arlen.value),
                int(dut.s_axi_arsize.value),
                int(dut.s_axi_arburst.value),
                int(dut.s_axi_aruser.value),
                int(dut.s_axi_arlock.value),
            )
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            aw = AddressBeat(
                cycle,
                int(dut.s_axi_awid.value),
                int(dut.s_axi_awaddr.value),
                int(dut.s_axi_awlen.value),
                int(dut.s_axi_awsize.value),
                int(dut.s_axi_awburst.value),
                int(dut.s_axi_awuser.value),
                int(dut.s_axi_awlock.value),
            )
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            data = int(dut.s_axi_wdata.value).to_bytes(32, "little")
            w = (data, int(dut.s_axi_wstrb.value), int(dut.s_axi_wlast.value))
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            r = (
                int(dut.s_axi_rid.value),
                int(dut.s_axi_rdata.value),
                int(dut.s_axi_rresp.value),
                int(dut.s_axi_rlast.value),
            )
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            b = (int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
        credit = int(dut.noc_in_credit.value)
        for cls in range(2):
            self.credits[cls] += credit >> cls & 1
        self.noc_out_flits += int(dut.noc_out_valid.value)
        if int(dut.apb_psel.value) and int(dut.apb_penable.value) and not int(dut.apb_pready.value):
            self.apb_wait_states.append((cycle, int(dut.apb_paddr.value)))
        if self.memory_port:
            self.memory_requests += int(dut.m_axi_arvalid.value) + int(dut.m_axi_awvalid.value)
        if self.scoreboard is not None and (ar or aw or w or r or b):
            self.scoreboard.cycle(cycle, ar=ar, aw=aw, w=w, r=r, b=b)


# REGISTER AGENT


class RegisterAgent(pyuvm.uvm_component):
    """APB accesses checked against the register model."""

    def build_phase(self):
        self.dut = cocotb.top
        self.master = None
        self.model = None
        self.monitor = None

    def start(self):
        self.master = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.clk_i, timeout_max=4000, seednum=1)

    async def read(self, offset, check=True):
        expected, error = self.model.read(offset)
        self.log = logging.getLogger("cocotb.tb")
        self.log.info("APB read %#05x, model %#010x%s", offset, expected, " PSLVERR" if error else "")
        value = await self.master.read(offset, error_expected=bool(error))
        value = int.from_bytes(value, "little")
        unpredicted = Registers.UNPREDICTED.get(offset, 0)
        if check and value & ~unpredicted != expected & ~unpredicted:
            raise AssertionError(f"APB read {offset:#05x}: got {value:#010x}, model {expected:#010x}")
        return value

    async def write(self, offset, value, strobes=0xF):
        expect_error = self._write_error(offset, strobes)
        logging.getLogger("cocotb.tb").info(
            "APB write %#05x = %#010x strobes %#x%s", offset, value, strobes, " PSLVERR" if expect_error else "")
        await self.master.write(offset, value, strb=strobes, error_expected=bool(expect_error))
        self.model.write(offset, value, strobes)

    def _write_error(self, offset, strobes):
        _, error = self.model.read(offset)
        return error or offset in Registers.READ_ONLY

    async def program(self, index, region):
        await self.write(reg.ART_INDEX, index)
        await self.write(reg.ART_BASE_LO, region.base & 0xFFFFFFFF)
        await self.write(reg.ART_BASE_HI, (region.base >> 32) & 0xFF)
        await self.write(reg.ART_CONTROL, reg.control_word(region))

    async def commit(self, index):
        await self.write(reg.ART_INDEX, index)
        await self.write(reg.ART_COMMIT, 1)


# ENVIRONMENT


class TopEnv(pyuvm.uvm_env):
    model_class = QueueTileModel
    scoreboard_class = CoreScoreboard
    memory_port = True  # the spm build has none
    memory_follows_tile = True  # every reset is a system reset, the memory and its port with the tile

    def build_phase(self):
        self.dut = cocotb.top
        self.seed = int(os.environ.get("SCN_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.model = self.model_class(TILE_ID, SETS, release_from_env())
        self.registers = Registers(self.model)
        self.model.registers = self.registers
        self.monitor = CoreMonitor("monitor", self)
        self.regs = RegisterAgent("regs", self)
        self.axi = None
        self.memory = None
        self.log = logging.getLogger("cocotb.tb")
        self.scoreboard = self.scoreboard_class("scoreboard", self, self.model, self.log)

    def connect_phase(self):
        self.monitor.scoreboard = self.scoreboard
        self.monitor.memory_port = self.memory_port
        self.regs.model = self.registers
        self.regs.monitor = self.monitor

    def start(self):
        """Clock, idle link, masters; call once at the start of the run phase."""
        dut = self.dut
        # reset is low before the first rising edge, which comes half a period in
        dut.rst_ni.value = 0
        if self.memory_port:
            dut.mem_rst_ni.value = 0
        self.memory_started = False
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        dut.tile_id_i.value = TILE_ID
        dut.noc_in_valid.value = 0
        dut.noc_in_class.value = 0
        dut.noc_in_head.value = 0
        dut.noc_in_tail.value = 0
        dut.noc_in_poison.value = 0
        dut.noc_in_data.value = 0
        dut.noc_out_credit.value = 0
        # The AXI models follow reset through drive_reset, not by watching rst_ni
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk_i)
        self.memory = self.make_memory() if self.memory_port else None
        self.regs.start()
        for name in ("s_axi", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.regs.master.log.setLevel(logging.WARNING)

    def make_memory(self):
        """The memory behind the memory port; it follows the tile's reset here."""
        return MemoryModel(AxiBus.from_prefix(self.dut, "m_axi"), self.dut.clk_i, None, 2**39)

    def backpressure(self, busy=0.3):
        """Random R and B ready."""
        self.axi.read_if.r_channel.set_pause_generator(pause_pattern(random.Random(self.seed * 7 + 1), busy))
        self.axi.write_if.b_channel.set_pause_generator(pause_pattern(random.Random(self.seed * 7 + 2), busy))

    def no_backpressure(self):
        for channel in (self.axi.read_if.r_channel, self.axi.write_if.b_channel):
            channel.clear_pause_generator()
            channel.pause = False

    def drive_reset(self, active):
        """rst_ni, and the AXI models' own reset with it. mem_rst_ni goes with it at power-on and, when the
        memory follows the tile, at every reset; otherwise the reset is one of the tile alone."""
        self.dut.rst_ni.value = int(not active)
        if self.memory_port and (self.memory_follows_tile or not self.memory_started):
            self.dut.mem_rst_ni.value = int(not active)
            self.memory_started |= not active
        ports = [self.axi.write_if, self.axi.read_if]
        if isinstance(self.memory, AxiRam):
            ports += [self.memory.write_if, self.memory.read_if]
        for port in ports:
            channels = [getattr(port, name) for name in ("aw_channel", "w_channel", "b_channel", "ar_channel",
                                                         "r_channel") if hasattr(port, name)]
            for unit in [port, *channels]:
                unit.assert_reset(active)

    def reset_models(self):
        self.model.reset()
        self.registers.reset()
        self.scoreboard.reset()

    async def reset(self, cycles=8, wait_open=True):
        """Synchronous reset; the models reset with it."""
        dut = self.dut
        self.drive_reset(True)
        await ClockCycles(dut.clk_i, cycles)
        self.reset_models()
        self.drive_reset(False)
        if wait_open:
            await self.wait_open()

    async def wait_open(self, limit=20000):
        """Until the core port opens after reset (the end of the initialisation walk)."""
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            if int(dut.s_axi_arready.value) and int(dut.s_axi_awready.value):
                return
        raise WatchdogExpired(f"core port still closed {limit} cycles after reset")

    async def wait_for(self, event, what, limit=20000):
        """An access's completion within a bound, with the open accesses named when it does not come."""
        for _ in range(limit):
            if event.is_set():
                return
            await RisingEdge(self.dut.clk_i)
        open_reads = {ident: [hex(item.ar.addr) for item in queue] for ident, queue in self.scoreboard.reads.items() if queue}
        open_writes = {ident: [hex(item.aw.addr) for item in queue] for ident, queue in self.scoreboard.writes.items() if queue}
        raise WatchdogExpired(
            f"{what}: no response in {limit} cycles; reads taken without response {open_reads}, "
            f"writes complete without B {open_writes}, AW waiting for data {len(self.scoreboard.aw_waiting)}"
        )

    async def settle(self, limit=20000):
        """Until every issued core access has its response."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.axi.idle() and self.scoreboard.idle():
                return
        raise WatchdogExpired(
            f"{self.scoreboard.outstanding()} core accesses still open after {limit} cycles"
        )

    # RAW BURSTS
    # Bursts the AXI master cannot form (narrow WRAP inside one row, chosen strobes, illegal bursts) are
    # driven on the pins while the master is idle, and handed to the master's response tracking.

    async def raw_write(self, addr, length, size, burst, beats, ident=0, user_value=0, lock=0):
        """beats: (32-byte lane data, strobes) per beat; returns BRESP."""
        dut = self.dut
        master = self.axi.write_if
        await self.axi.wait_write()
        event = Event()
        master.in_flight_operations += 1
        master._idle.clear()
        master.active_id[ident] += 1
        command = AxiWriteRespCmd(addr, 0, size, length + 1, AxiProt.NONSECURE, [length + 1], event)
        master.tag_context_manager.start_cmd(ident, command)
        await RisingEdge(dut.clk_i)
        dut.s_axi_awid.value = ident
        dut.s_axi_awaddr.value = addr
        dut.s_axi_awlen.value = length
        dut.s_axi_awsize.value = size
        dut.s_axi_awburst.value = burst
        dut.s_axi_awlock.value = lock
        dut.s_axi_awuser.value = user_value
        dut.s_axi_awvalid.value = 1
        await self._handshake(dut.s_axi_awready)
        dut.s_axi_awvalid.value = 0
        for index, (data, strobes) in enumerate(beats):
            dut.s_axi_wdata.value = int.from_bytes(data, "little")
            dut.s_axi_wstrb.value = strobes
            dut.s_axi_wlast.value = int(index == len(beats) - 1)
            dut.s_axi_wvalid.value = 1
            await self._handshake(dut.s_axi_wready)
        dut.s_axi_wvalid.value = 0
        await self.wait_for(event, f"raw write addr {addr:#x}")
        return event.data.resp

    async def raw_read(self, addr, length, size, burst, ident=0, user_value=0):
        """Returns the worst RRESP; the scoreboard checks the data."""
        dut = self.dut
        master = self.axi.read_if
        await self.axi.wait_read()
        event = Event()
        master.in_flight_operations += 1
        master._idle.clear()
        master.active_id[ident] += 1
        command = AxiReadRespCmd(addr, (length + 1) << min(size, 5), size if size <= 5 else 5, length + 1,
                                 AxiProt.NONSECURE, [length + 1], event)
        master.tag_context_manager.start_cmd(ident, command)
        await RisingEdge(dut.clk_i)
        dut.s_axi_arid.value = ident
        dut.s_axi_araddr.value = addr
        dut.s_axi_arlen.value = length
        dut.s_axi_arsize.value = size
        dut.s_axi_arburst.value = burst
        dut.s_axi_arlock.value = 0
        dut.s_axi_aruser.value = user_value
        dut.s_axi_arvalid.value = 1
        await self._handshake(dut.s_axi_arready)
        dut.s_axi_arvalid.value = 0
        await self.wait_for(event, f"raw read addr {addr:#x}")
        return event.data.resp

    async def _handshake(self, ready, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(ready.value):
                return
        raise WatchdogExpired(f"{ready._name} low for {limit} cycles")

    async def make_scratchpad(self, index, region):
        """Program an entry and lock its lines as the build allows; model follows the specification."""
        await self.regs.program(index, region)
        if self.model.release.reconfig:
            await self.regs.write(reg.RECONF_CONTROL, (index << 8) | 1)
            for _ in range(5000):
                value = await self.regs.read(reg.RECONF_STATUS, check=False)
                if not value & reg.COMMAND_BUSY:
                    break
            await self.regs.read(reg.RECONF_STATUS)
            await self.regs.read(reg.ART_ACTIVE_CTL)
        else:
            await self.regs.commit(index)

    def require_locked(self, region):
        """A test that needs scratchpad lines fails here when the build could not lock them."""
        state = self.model.state_of(region.base, region.way)
        if state != ST_SCRATCHPAD:
            raise AssertionError(
                "scratchpad lines cannot be made in this build: the cache build locks lines only through a "
                "reconfiguration command, and STATUS.RECONF_PRESENT reads 0 (direct commits over unlocked lines fault)"
            )


# TEST BASE


class TopTest(pyuvm.uvm_test):
    """Starts clock and reset, runs body() under a cycle watchdog, then checks the environment is quiet."""

    watchdog_cycles = 100000
    env_class = TopEnv

    def build_phase(self):
        self.env = self.env_class("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        env.start()
        dut = env.dut
        body = cocotb.start_soon(self.body())
        expired = ClockCycles(dut.clk_i, self.watchdog_cycles)
        done = await First(body.complete, expired)
        if done is expired:
            body.cancel()
            raise WatchdogExpired(f"test still running after {self.watchdog_cycles} cycles")
        body.result()
        if env.monitor.reset_violations:
            raise AssertionError(f"ports open during reset: {env.monitor.reset_violations[:5]}")
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

