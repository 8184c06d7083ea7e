"""pyuvm environment of four tiles joined by the network model, tiles 2 and 3 of either build."""

import logging
import os
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, Lock, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

from dv.model import registers as reg
from dv.net.link import LinkPins, NetworkDriver
from dv.net.memory_tile import MemoryTile
from dv.net.network import Network
from dv.net.packet import window

from .scoreboard import AckScoreboard, CounterScoreboard, LockedLineScoreboard, QueueScoreboard, SpmReference

CLOCK_NS = 2
NUM_TILES = 4
MEMORY_TILE = 8
MEMORY_LATENCY = 150
SETS = int(os.environ.get("SCN_SETS", "128"))
WAY_BYTES = SETS * 64
WAY_LOG2 = WAY_BYTES.bit_length() - 1
# tiles of the spm build, as the bench was built
SPM_TILES = {int(tile) for tile in os.environ.get("SCN_SPM_TILES", "").split(",") if tile}

# STATUS fields
STATUS_INIT_DONE = 1 << 0
STATUS_RECONF_BUSY = 1 << 1
STATUS_SPM_BUILD = 1 << 2
STATUS_RECONF_PRESENT = 1 << 3
STATUS_MAINT_PRESENT = 1 << 4

# ART_CONTROL kinds
KIND_CACHEABLE = 0
KIND_SCRATCHPAD = 1
KIND_NONCACHEABLE = 2

ALIAS = 1 << 31


class WatchdogExpired(AssertionError):
    pass


def user(domain, privileged=False):
    return (int(privileged) << 4) | domain


def control_word(kind, size_log2, way, owner, local=(1, 1), remote=(1, 1)):
    return (
        1
        | kind << 1
        | size_log2 << 3
        | way << 9
        | owner << 13
        | local[0] << 17
        | local[1] << 18
        | remote[0] << 19
        | remote[1] << 20
    )


def unpause(channel):
    """Stops a pause generator; the channel would stay paused if the generator was stopped while pausing."""
    channel.clear_pause_generator()
    channel.pause = False


class SlowRamRead(AxiRamRead):
    """Each burst's data starts the memory latency after the burst is taken up; bursts are served in order."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        receive = self.ar_channel.recv

        async def delayed():
            burst = await receive()
            await ClockCycles(self.clock, MEMORY_LATENCY)
            return burst

        self.ar_channel.recv = delayed


class SlowRamWrite(AxiRamWrite):
    """Each burst's write response leaves the memory latency after its last beat, in order."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        send = self.b_channel.send

        async def delayed(response):
            await ClockCycles(self.clock, MEMORY_LATENCY)
            await send(response)

        self.b_channel.send = delayed


class SlowRam(Memory):
    """cocotbext-axi RAM behind the memory latency. AxiRam itself is not used, because it would start a second
    pair of interfaces on the same bus and answer every burst twice."""

    def __init__(self, bus, clock, reset, size):
        super().__init__(size)
        self.read_if = SlowRamRead(bus.read, clock, reset, reset_active_level=False, mem=self.mem)
        self.write_if = SlowRamWrite(bus.write, clock, reset, reset_active_level=False, mem=self.mem)


# CORE MONITOR


class CoreMonitor:
    """Handshakes of one tile's core port with their cycles, and the closed-port rule during reset."""

    def __init__(self, dut, tile):
        self.dut = dut
        self.tile = tile
        self.prefix = f"t{tile}_"
        self.cycle = 0
        self.ar = []  # (cycle, id, addr)
        self.aw = []
        self.w = []  # (cycle, last)
        self.r = []  # (cycle, id, data, resp, last)
        self.b = []  # (cycle, id, resp)
        self.reset_violations = []
        self.closed_until_walk = True
        self.reset_cycles = 0
        # Where a memory port monitor watches the memory port, it checks that port's reset rules, under which
        # an address or a write beat owed at the reset stays offered in the reset and the walk.
        self.memory_port_monitored = False

    def pin(self, name):
        return getattr(self.dut, self.prefix + name)

    def sample(self, cycle):
        self.cycle = cycle
        rst_n = int(self.pin("rst_ni").value)
        if not rst_n:
            self.closed_until_walk = True
            self.reset_cycles += 1
        else:
            self.reset_cycles = 0
        if self.closed_until_walk:
            # outputs in the first cycle of reset still come from before it
            if self.reset_cycles != 1:
                self._check_closed(cycle, rst_n)
            if rst_n and int(self.pin("s_axi_arready").value):
                self.closed_until_walk = False
            return
        if int(self.pin("s_axi_arvalid").value) and int(self.pin("s_axi_arready").value):
            self.ar.append((cycle, int(self.pin("s_axi_arid").value), int(self.pin("s_axi_araddr").value)))
        if int(self.pin("s_axi_awvalid").value) and int(self.pin("s_axi_awready").value):
            self.aw.append((cycle, int(self.pin("s_axi_awid").value), int(self.pin("s_axi_awaddr").value)))
        if int(self.pin("s_axi_wvalid").value) and int(self.pin("s_axi_wready").value):
            self.w.append((cycle, int(self.pin("s_axi_wlast").value)))
        if int(self.pin("s_axi_rvalid").value) and int(self.pin("s_axi_rready").value):
            self.r.append((cycle, int(self.pin("s_axi_rid").value), int(self.pin("s_axi_rdata").value),
                           int(self.pin("s_axi_rresp").value), int(self.pin("s_axi_rlast").value)))
        if int(self.pin("s_axi_bvalid").value) and int(self.pin("s_axi_bready").value):
            self.b.append((cycle, int(self.pin("s_axi_bid").value), int(self.pin("s_axi_bresp").value)))

    def _check_closed(self, cycle, rst_n):
        names = ["s_axi_bvalid", "s_axi_rvalid", "noc_out_valid", "irq_o"]
        if not self.memory_port_monitored:
            names += ["m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid"]
        if not rst_n:
            names += ["s_axi_awready", "s_axi_wready", "apb_pready"]
        for name in names:
            if int(self.pin(name).value):
                self.reset_violations.append((cycle, name))
        if not rst_n and int(self.pin("noc_in_credit").value):
            self.reset_violations.append((cycle, "noc_in_credit"))


# TILE AGENT


class TileAgent(pyuvm.uvm_component):
    def build_phase(self):
        self.dut = cocotb.top
        self.tile = self.config_tile
        self.spm = self.tile in SPM_TILES
        self.axi = None
        self.apb = None
        self.ram = None
        self.monitor = CoreMonitor(self.dut, self.tile)
        self.reference = SpmReference(self.tile)
        self.log = logging.getLogger(f"cocotb.tile{self.tile}")
        # the APB master loses read data when two coroutines wait on it at once
        self.apb_lock = Lock()
        self.sequence_lock = Lock()  # for register sequences such as index, fields, commit

    def pin(self, name):
        return getattr(self.dut, f"t{self.tile}_{name}")

    def start(self, seed):
        dut = self.dut
        prefix = f"t{self.tile}_"
        rst = self.pin("rst_ni")
        for name in ("s_axi", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}{name}").setLevel(logging.WARNING)
        logging.getLogger(f"cocotb.apb_host.{prefix}apb").setLevel(logging.WARNING)
        self.axi = AxiMaster(AxiBus.from_prefix(dut, prefix + "s_axi"), dut.clk_i, rst, reset_active_level=False)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "apb"), dut.clk_i, timeout_max=20000,
                             seednum=seed)
        if not self.spm:
            self.ram = SlowRam(AxiBus.from_prefix(dut, prefix + "m_axi"), dut.clk_i, dut.mem_rst_ni, 2**39)
        self.apb.log.setLevel(logging.WARNING)

    # REGISTERS

    async def read_reg(self, offset, error=False):
        async with self.apb_lock:
            value = await self.apb.read(offset, error_expected=error)
        return int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)

    async def write_reg(self, offset, value, error=False):
        async with self.apb_lock:
            await self.apb.write(offset, value, error_expected=error)

    async def program(self, index, base, control):
        await self.write_reg(reg.ART_INDEX, index)
        await self.write_reg(reg.ART_BASE_LO, base & 0xFFFFFC00)
        await self.write_reg(reg.ART_BASE_HI, (base >> 32) & 0xFF)
        await self.write_reg(reg.ART_CONTROL, control)

    async def commit(self, index):
        await self.write_reg(reg.ART_INDEX, index)
        await self.write_reg(reg.ART_COMMIT, 1)

    async def scratchpad(self, index, offset, size_log2, way, owner, remote=(1, 1)):
        """A scratchpad region locked by a cache-to-scratchpad reconfiguration, or in the spm build committed
        over lines that are scratchpad from reset; its lines read zero."""
        base = window(self.tile) + offset
        await self.program(index, base, control_word(KIND_SCRATCHPAD, size_log2, way, owner, remote=remote))
        status = await self.read_reg(reg.STATUS)
        if self.spm:
            if not status & STATUS_SPM_BUILD:
                raise AssertionError(f"tile {self.tile}: STATUS {status:#x} has no SPM_BUILD in a mixed build")
            await self.commit(index)
            self.reference.lock(base, 1 << size_log2)
            return base
        if not status & STATUS_RECONF_PRESENT:
            raise AssertionError(
                f"tile {self.tile}: STATUS {status:#x} has no RECONF_PRESENT, and the cache build locks "
                "scratchpad lines only through a reconfiguration command"
            )
        await self.write_reg(reg.RECONF_CONTROL, (index << 8) | 1)
        for _ in range(20000):
            value = await self.read_reg(reg.RECONF_STATUS)
            if not value & 1:
                break
        assert value & 2 and not value & 4, f"tile {self.tile}: reconfiguration of entry {index} ended {value:#x}"
        self.reference.lock(base, 1 << size_log2)
        return base

    async def noncacheable(self, index, base, size_log2, owner):
        await self.program(index, base, control_word(KIND_NONCACHEABLE, size_log2, 0, owner))
        await self.commit(index)

    # CORE ACCESSES

    async def write(self, addr, data, ident=0, domain=3, size=5):
        answer = await self.axi.write(addr, data, awid=ident, size=size, user=user(domain))
        return answer.resp

    async def read(self, addr, length, ident=0, domain=3, size=5):
        answer = await self.axi.read(addr, length, arid=ident, size=size, user=user(domain))
        return answer.data, answer.resp

    async def store_word(self, addr, value, ident=0, domain=3):
        return await self.write(addr, (value & (2**64 - 1)).to_bytes(8, "little"), ident, domain, size=3)

    async def load_word(self, addr, ident=0, domain=3):
        data, resp = await self.read(addr, 8, ident, domain, size=3)
        return int.from_bytes(data, "little"), resp


# ENVIRONMENT


class FourTileEnv(pyuvm.uvm_env):
    network_latency = 4
    network_jitter = 0

    def build_phase(self):
        self.dut = cocotb.top
        self.seed = int(os.environ.get("SCN_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("cocotb.tb")
        self.tiles = []
        for tile in range(NUM_TILES):
            agent = TileAgent(f"tile{tile}", self)
            agent.config_tile = tile
            self.tiles.append(agent)
        self.network = None
        self.driver = None
        self.memory_tile = None
        self.cycle = 0
        self.acks = AckScoreboard(self.log)
        self.counters = CounterScoreboard(self.log)
        self.queues = QueueScoreboard(self.log)
        self.locked = LockedLineScoreboard(self.log)

    def start(self, latency=None, jitter=None, stall=0.0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.mem_rst_ni.value = 0
        for agent in self.tiles:
            agent.pin("rst_ni").value = 0
            agent.start(self.seed * 10 + agent.tile)
        self.network = Network(range(NUM_TILES), latency=latency or self.network_latency,
                               jitter=self.network_jitter if jitter is None else jitter, seed=self.seed, stall=stall)
        self.memory_tile = MemoryTile(latency=MEMORY_LATENCY)
        self.network.attach_model(MEMORY_TILE, self.memory_tile)
        for scoreboard in (self.acks, self.counters, self.queues):
            self.network.on_delivered.append(scoreboard.delivered)
        pins = {agent.tile: LinkPins(dut, f"t{agent.tile}_") for agent in self.tiles}
        self.driver = NetworkDriver(dut.clk_i, pins, self.network)
        self.driver.start()
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        edge = RisingEdge(self.dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            for agent in self.tiles:
                agent.monitor.sample(self.cycle)

    # RESET

    async def reset(self, tiles=None, cycles=8, wait=True):
        tiles = range(NUM_TILES) if tiles is None else tiles
        for tile in tiles:
            self.tiles[tile].pin("rst_ni").value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        # the memory system is reset once, with the first reset of the tiles
        self.dut.mem_rst_ni.value = 1
        for tile in tiles:
            self.tiles[tile].pin("rst_ni").value = 1
            self.tiles[tile].reference.reset()
        if wait:
            await self.wait_open(tiles)

    async def wait_open(self, tiles=None, limit=20000):
        tiles = range(NUM_TILES) if tiles is None else tiles
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if all(int(self.tiles[tile].pin("s_axi_arready").value) for tile in tiles):
                return
        raise WatchdogExpired(f"core ports of tiles {list(tiles)} still closed {limit} cycles after reset")

    async def quiet(self, limit=20000):
        """Until no packet is in the network."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.network.idle():
                return
        raise WatchdogExpired(f"{len(self.network.in_flight())} packets still in the network after {limit} cycles")

    # END OF TEST

    def check(self):
        problems = []
        for agent in self.tiles:
            if agent.monitor.reset_violations:
                problems.append(f"tile {agent.tile} ports open in reset: {agent.monitor.reset_violations[:4]}")
        if self.network.violations:
            problems.append(f"link protocol: {self.network.violations[:4]}")
        if self.network.format_violations:
            problems.append("packet format: " + "; ".join(
                f"{packet}: {errors}" for packet, errors in self.network.format_violations[:4]))
        problems += self.acks.problems() + self.counters.problems() + self.queues.problems() + self.locked.problems()
        self.log.info("network:\n%s", self.network.summary())
        assert not problems, "\n".join(problems)


class FourTileTest(pyuvm.uvm_test):
    """Clock, network and masters; the body runs under a cycle watchdog; the scoreboards check at the end."""

    watchdog_cycles = 100000
    latency = 4
    jitter = 0
    stall = 0.0  # chance per cycle that the network's input from a tile does not drain

    def build_phase(self):
        self.env = FourTileEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        env.start(latency=self.latency, jitter=self.jitter, stall=self.stall)
        body = cocotb.start_soon(self.body())
        expired = ClockCycles(env.dut.clk_i, self.watchdog_cycles)
        done = await First(body, expired)
        if done is expired:
            body.cancel()
            raise WatchdogExpired(f"test still running after {self.watchdog_cycles} cycles")
        body.result()
        env.check()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError
