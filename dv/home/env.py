import logging
import os
import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge

from dv.model.home import HomeModel
from dv.model.home_messages import READ, Message

from . import apb as reg
from .agents import CachingAgent, DmaAgent, Scoreboard
from .link import HomeNetwork, LinkDriver
from .memory import OKAY, SAMPLED_PINS, AxiMemory, Dram, MemoryDriver, PortChecker

CLOCK_NS = 2
MEMORY_LATENCY = 150
SETS = int(os.environ.get("SCN_DIR_SETS", "1024"))

# System of the bench: four memory tiles from tile 64, this one the third
HOME_TILE = 66
FIRST_TILE = 64
COUNT_LOG2 = 2
HOME_INDEX = 2
CACHING = (1, 2, 3, 9)  # caching-tile table entries 0 to 3
DMA = (20, 21)
STRANGER = 30  # a cache-build tile that no table entry names

# Timeouts for the bench's bounded traffic: the agents answer a probe or install a DATA within a few
# hundred cycles over a network of at most 30 cycles, far below these.
PROBE_TIMEOUT = 60000
UNBLOCK_TIMEOUT = 60000
REMOTE_TIMEOUT = 400000


class WatchdogExpired(AssertionError):
    pass


# HOME_GEOMETRY of the run; a test may change it before bring-up
GEOMETRY = {"first_tile": FIRST_TILE, "count_log2": COUNT_LOG2, "index": HOME_INDEX}


def home_of(addr):
    count_log2 = GEOMETRY["count_log2"]
    return (GEOMETRY["first_tile"] + (addr >> 12 & ((1 << count_log2) - 1))) % 128


def homed(page, offset=0):
    """DRAM address in the page-th 4 KiB page homed at this memory tile."""
    return ((page << COUNT_LOG2 | HOME_INDEX) << 12) + offset


def line_in_set(set_index, tag):
    """Line address homed here whose directory set is set_index, with the given tag above the set bits."""
    line_number = tag * SETS + set_index  # line number with the interleave bits removed
    low = line_number & 0x3F
    high = line_number >> 6
    return ((high << COUNT_LOG2 | HOME_INDEX) << 12) | low << 6


class HomeEnv(pyuvm.uvm_env):
    """scn_mem_top with its link, memory port and registers, the agents around it and the home model."""

    def build_phase(self):
        self.dut = cocotb.top
        self.seed = int(os.environ.get("SCN_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.tile = HOME_TILE
        self.sets = SETS
        self.log = logging.getLogger("cocotb.tb")
        self.cycle = 0
        self.failures = []
        self.trace = os.environ.get("SCN_TRACE") == "1"  # diagnosis: every packet and burst in the log
        self.model = HomeModel(HOME_TILE, sets=SETS)
        self.network = HomeNetwork(seed=self.seed, latency=4, jitter=12, log=self.log)
        self.dram = Dram(seed=self.seed, pattern=False)
        self.memory = AxiMemory(self.dram, seed=self.seed, latency=MEMORY_LATENCY, log=self.log)
        self.checker = PortChecker(log=self.log)
        self.scoreboard = Scoreboard(initial=0)
        self.agents = {}
        self.unrouted = []
        self.counter_base = {}  # counter name -> model's (low, high) when the bench cleared it
        self.log_clears = []  # (cycle, ("status", mask) or ("count", class)) of the bench's log writes
        self.outputs = []  # (cycle, Message) of every packet the memory tile sent
        self.inputs = []  # (cycle, InPacket) of every packet whole in its input
        self.cut = []  # (cycle, Message) of packets the network closed with a poisoned tail
        self.lost = []  # (cycle, Message) of DMA requests lost to a reset of the memory tile
        self.unreported = set()  # id() of write bursts cut by a reset and not reported to the model
        self.incarnation = 1
        self.closed_violations = []
        self.apb_waits = []
        self.opened = None  # cycle the first credit came back after the last reset
        self.reset_cycle = None
        self.in_reset = False
        self.reset_edges = 0
        self.walk_pready = []
        self.watch = []  # callables run every edge after the model, for tests that watch pins
        self.network.listeners.append(self._route)
        self.memory.listeners.append(self._failed_write)
        self.network.dropped_listeners.append(self._dropped)
        self.arrived_tags = set()  # id() of the messages whole in the memory tile's input

    # AGENTS

    def send(self, message, cycle=None):
        self.network.send(message.flits(), tag=message)
        return True

    def caching(self, tiles=CACHING, remote_timeout=REMOTE_TIMEOUT, **options):
        for tile in tiles:
            self.agents[tile] = CachingAgent(tile, self.send, home_of, self.scoreboard,
                                             remote_timeout=remote_timeout, seed=self.seed * 100 + tile, **options)
        return [self.agents[tile] for tile in tiles]

    def dma(self, tiles=DMA):
        for tile in tiles:
            self.agents[tile] = DmaAgent(tile, self.send, home_of, self.scoreboard)
        return [self.agents[tile] for tile in tiles]

    def _route(self, packet):
        message = Message.from_flits(packet.flits)
        agent = self.agents.get(message.header.dest_tile)
        if packet.closed_by_reset and isinstance(agent, DmaAgent):
            # a reply cut by the reset credits nothing; its request was lost with the reset
            return
        if agent is None:
            self.unrouted.append((self.cycle, message))
        else:
            agent.receive(message, self.cycle)

    def _failed_write(self, burst):
        """A write the memory refused leaves DRAM with its older bytes, which a probe's copy may still hide."""
        if burst.write and burst.resps[0] != OKAY:
            for line in burst.lines:
                self.scoreboard.forget(line, 64)

    # DMA REQUESTS LOST TO A RESET OF THE MEMORY TILE

    def _lose(self, agent, key):
        """A DMA request that will never be answered: a READ checks nothing, a WRITE may or may not land."""
        pending = agent.pending.pop(key)
        if pending.kind == READ:
            self.scoreboard.reads.pop((agent.tile, key), None)
        else:
            self.scoreboard.dma_write_acked((agent.tile, key), False)
        self.lost.append((self.cycle, pending.message))

    def _dropped(self, packet):
        for agent in self.agents.values():
            if isinstance(agent, DmaAgent):
                for key, pending in list(agent.pending.items()):
                    if pending.message is packet.tag:
                        self._lose(agent, key)

    def _lost_in_reset(self):
        """Requests the memory tile had taken and not answered whole when its reset came."""
        coming = [Message.from_flits(packet.flits).header for packet in self.network.outbox
                  if not packet.closed_by_reset]
        for entry in self.network.filters:
            coming += [Message.from_flits(packet.flits).header for packet in entry.packets if not entry.drop]
        for agent in self.agents.values():
            if not isinstance(agent, DmaAgent):
                continue
            answered = {id(agent._match(header)) for header in coming}
            for key, pending in list(agent.pending.items()):
                if id(pending.message) in self.arrived_tags and id(pending) not in answered:
                    self._lose(agent, key)

    # CLOCKED LOOP

    def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.mem_rst_ni.value = 0
        dut.tile_id_i.value = HOME_TILE
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        self.link = LinkDriver(dut, self.network)
        self.link.pins.idle()
        self.memory_driver = MemoryDriver(dut, self.memory, self.checker)
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            getattr(dut, f"m_axi_{name}").value = 0
        self.regs = reg.RegisterAgent(self)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        link = self.link
        pins = self.memory_driver.pins
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            try:
                rst_n = int(dut.rst_ni.value)
                mem_rst_n = int(dut.mem_rst_ni.value)
                sample = link.pins.sample()
                sampled = {name: int(pins[name].value) for name in SAMPLED_PINS}
                driven = dict(self.memory.out)
                self.checker.step(cycle, sampled, driven, rst_n, mem_rst_n)
                link.pins.drive(self.network.step(cycle, sample))
                for name, value in self.memory.step(cycle, sampled, mem_rst_n).items():
                    pins[name].value = value
                if self.network.first_credit_cycle == cycle:
                    self.opened = cycle
                self._closed_ports(rst_n, mem_rst_n)
                self._report(cycle, rst_n)
                for agent in list(self.agents.values()):
                    agent.step(cycle)
                for watcher in list(self.watch):
                    watcher(cycle)
            except Exception as error:  # noqa: BLE001 - kept for the test to raise with its context
                self.log.exception("cycle %d", cycle)
                self.failures.append(error)

    def _report(self, cycle, rst_n):
        model = self.model
        # inputs before outputs within a cycle
        for packet in self.network.arrived:
            self.inputs.append((cycle, packet))
            self.arrived_tags.add(id(packet.tag))
            if self.trace:
                self.log.info("cycle %d in  %s", cycle, Message.from_flits(packet.flits))
            model.packet_in(packet.flits, cycle)
        for kind, burst in self.memory.events:
            if kind == "r":
                model.dram_read_data(burst.ident, [data.to_bytes(32, "little") for data, _ in burst.beats],
                                     [resp for _, resp in burst.beats], cycle)
            elif kind == "b" and id(burst) not in self.unreported:
                model.dram_write_response(burst.ident, burst.resps[0], cycle)
        model.advance(cycle)
        for packet in self.network.whole:
            if packet.closed_by_reset:
                # closed by the network after the memory tile's reset: not sent, as far as the home goes
                self.cut.append((cycle, Message.from_flits(packet.flits)))
                continue
            self.outputs.append((cycle, Message.from_flits(packet.flits)))
            if self.trace:
                self.log.info("cycle %d out %s", cycle, self.outputs[-1][1])
            model.packet_out(packet.flits, cycle)
        if self.trace:
            for kind, burst in self.memory.events:
                self.log.info("cycle %d %s %s", cycle, kind, burst)
        for kind, burst in self.memory.events:
            if kind == "ar":
                model.dram_read(burst.ident, burst.addr, burst.length + 1, cycle)
            elif kind == "write" and self.reset_cycle is not None and burst.cycle <= self.reset_cycle:
                # an address taken before the reset whose beats the isolator closed after it: the model knows
                # only bursts whose data is complete, so this one and its response are left out
                self.unreported.add(id(burst))
            elif kind == "write":
                model.dram_write(burst.ident, burst.addr, [data.to_bytes(32, "little") for data, _, _ in burst.beats],
                                 [strobes for _, strobes, _ in burst.beats], cycle)
        # what the edge that samples rst_ni low carries was driven before the reset, so it is reported first
        if not rst_n and not self.in_reset:
            model.reset(cycle)
            self.reset_cycle = cycle
            self._lost_in_reset()
        self.in_reset = not rst_n

    def _closed_ports(self, rst_n, mem_rst_n):
        """No port accepts a transfer in reset and in the walk; outputs answer the reset one edge late."""
        dut = self.dut
        self.reset_edges = 0 if rst_n else self.reset_edges + 1
        if self.reset_edges >= 2:
            for name in ("apb_pready", "noc_out_valid", "noc_in_credit", "irq_o"):
                if int(getattr(dut, name).value):
                    self.closed_violations.append((self.cycle, name))
        elif rst_n and self.network.in_reset:
            # the walk: APB opens with the first credits, give or take the few cycles between the two
            if int(dut.apb_pready.value) and int(dut.apb_psel.value):
                self.walk_pready.append(self.cycle)
            if int(dut.irq_o.value):
                self.closed_violations.append((self.cycle, "irq_o in the walk"))
        if rst_n and int(dut.apb_psel.value) and int(dut.apb_penable.value) and not int(dut.apb_pready.value):
            self.apb_waits.append(self.cycle)
        if self.opened == self.cycle:
            early = [cycle for cycle in self.walk_pready if cycle < self.opened - 4]
            self.closed_violations += [(cycle, "apb_pready in the walk") for cycle in early]
            self.walk_pready = []

    # RESET AND BRING-UP

    async def reset(self, cycles=10, memory=True):
        """Synchronous reset of the memory tile; with memory, of the memory port too (a system reset)."""
        dut = self.dut
        dut.rst_ni.value = 0
        if memory:
            dut.mem_rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        self.regs.file.reset()
        dut.rst_ni.value = 1
        dut.mem_rst_ni.value = 1

    async def wait_open(self, limit=20000):
        """Until the first credit returns after a reset (the end of the walk)."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if not self.network.in_reset:
                return
        raise WatchdogExpired(f"no credit returned {limit} cycles after reset")

    async def bring_up(self, recovery=False, tiles=CACHING, probe_timeout=PROBE_TIMEOUT,
                       unblock_timeout=UNBLOCK_TIMEOUT):
        """Software's bring-up (memory tile interface, Bring-up and recovery mode)."""
        regs = self.regs
        status = await regs.read(reg.STATUS, mask=reg.STATUS_INIT_DONE, expect=reg.STATUS_INIT_DONE)
        assert status & reg.STATUS_INIT_DONE
        await regs.write(reg.HOME_GEOMETRY, reg.geometry(**GEOMETRY))
        for index, tile in enumerate(tiles):
            await regs.write(reg.caching_tile(index), reg.TILE_VALID | tile)
        await regs.write(reg.PROBE_TIMEOUT, probe_timeout)
        await regs.write(reg.UNBLOCK_TIMEOUT, unblock_timeout)
        self.incarnation = (self.incarnation + 1) % 256 or 1
        await regs.write(reg.INCARNATION, self.incarnation)
        control = reg.CONTROL_ENABLE | (reg.CONTROL_RECOVERY if recovery else 0)
        assert await regs.write(reg.HOME_CONTROL, control)

    async def end_recovery(self):
        assert await self.regs.write(reg.HOME_CONTROL, reg.CONTROL_ENABLE)

    # WAITING

    def check_failures(self):
        if self.failures:
            raise self.failures[0]
        if self.network.violations:
            raise AssertionError(f"link rules broken: {self.network.violations[:4]}")
        if self.checker.violations:
            raise AssertionError(f"memory port rules broken: {self.checker.violations[:4]}")
        if self.closed_violations:
            raise AssertionError(f"ports open in reset or the walk: {self.closed_violations[:4]}")

    async def wait_until(self, condition, what, limit=100000):
        for _ in range(limit):
            if condition():
                return
            self.check_failures()
            await RisingEdge(self.dut.clk_i)
        raise WatchdogExpired(f"{what}: not within {limit} cycles; {self.describe_agents()}; "
                              f"{self.network.in_flight()} packets on the link, "
                              f"{len(self.memory.outstanding())} DRAM bursts open")

    def describe_agents(self):
        """What keeps the agents busy, as text."""
        parts = []
        for tile, agent in self.agents.items():
            if agent.idle():
                continue
            if isinstance(agent, DmaAgent):
                parts.append(f"tile {tile}: {len(agent.pending)} requests pending, first "
                             f"{next(iter(agent.pending.values())).message if agent.pending else None}")
            else:
                mshrs = [f"{mshr.kind} {mshr.line:#x} sent {mshr.sent}" for mshr in agent.mshrs if mshr is not None]
                backs = [f"{entry.line:#x}" for entry in agent.write_backs if entry is not None]
                parts.append(f"tile {tile}: MSHRs {mshrs[:3]} write-backs {backs[:3]} probes {len(agent.probes)}")
        return "; ".join(parts)

    def agents_idle(self):
        return all(agent.idle() for agent in self.agents.values())

    def quiet(self):
        return self.agents_idle() and self.network.idle() and self.memory.idle() and not self.model.busy()

    async def settle(self, limit=200000):
        """Until agents, link, memory and model are at rest, then the model's end checks."""
        await self.wait_until(self.quiet, "traffic drained", limit)
        await ClockCycles(self.dut.clk_i, 20)
        self.check_failures()
        self.model.check_quiet(self.cycle)
        problems = self.network.leftovers()
        assert not problems, problems

    def expected_log(self, window=64):
        """The log the model's reports make, with the bench's clears applied: ERR_STATUS, ERR_COUNT per class,
        the classes ERR_FIRST_CLASS may hold (empty when VALID must read 0) and per class the (addr, tile,
        domain) its first report may hold. The first of a run may be any report within window cycles of it."""
        reports = sorted(self.model.errors(), key=lambda report: report.cycle)
        events = sorted([(report.cycle, 0, report) for report in reports]
                        + [(cycle, 1, clear) for cycle, clear in self.log_clears], key=lambda event: event[:2])
        status = 0
        counts = [0] * reg.ERR_CLASSES
        first = {}
        first_class = set()
        for index, (cycle, kind, item) in enumerate(events):
            if kind == 1:
                what, value = item
                if what == "status":
                    status &= ~value
                    for cls in range(reg.ERR_CLASSES):
                        if value >> cls & 1:
                            first.pop(cls, None)
                    if not status:
                        first_class = set()
                else:
                    counts[value] = 0
                continue
            later = [event[2] for event in events[index:] if event[1] == 0 and event[0] <= cycle + window]
            if not status:
                first_class = {report.cls for report in later}
            if not status >> item.cls & 1:
                options = set()
                for report in later:
                    if report.cls == item.cls:
                        options.add((report.addr, report.tile, report.domain))
                        options.update((addr, tile, report.domain) for addr, tile in report.alternatives)
                first[item.cls] = options
            status |= 1 << item.cls
            counts[item.cls] = min(counts[item.cls] + 1, 0xFFFF)
        return status, counts, first_class, first

    async def check_log(self):
        """ERR_STATUS, the counts, the first class and each class's first report against the model."""
        regs = self.regs
        status, counts, first_class, first = self.expected_log()
        problems = []
        seen = await regs.read(reg.ERR_STATUS, expect=None)
        if seen != status:
            names = [str(report) for report in self.model.errors()[-6:]]
            problems.append(f"ERR_STATUS {seen:#x}, expected {status:#x} (last reports {names})")
        for cls in range(reg.ERR_CLASSES):
            count = await regs.read(reg.err_count(cls), expect=None)
            if count != counts[cls]:
                problems.append(f"ERR_COUNT({cls}) {count}, expected {counts[cls]}")
        word = await regs.read(reg.ERR_FIRST_CLASS, expect=None)
        if not first_class and word >> 31:
            problems.append(f"ERR_FIRST_CLASS {word:#x}, expected VALID clear")
        if first_class and (not word >> 31 or word & 0xF not in first_class):
            problems.append(f"ERR_FIRST_CLASS {word:#x}, expected VALID and one of {sorted(first_class)}")
        for cls, options in first.items():
            if not seen >> cls & 1:
                continue
            low = await regs.read(reg.err_addr_lo(cls), expect=None)
            high = await regs.read(reg.err_addr_hi(cls), expect=None)
            source = await regs.read(reg.err_source(cls), expect=None)
            value = (high << 32 | low, source >> 4 & 0x7F, source & 0xF)
            if value not in options:
                shown = [(hex(addr), tile, domain) for addr, tile, domain in sorted(options)][:4]
                problems.append(f"first of class {cls}: ({value[0]:#x}, {value[1]}, {value[2]}), expected one of {shown}")
        assert not problems, f"error log: {problems}"
        return seen

    async def clear_log(self):
        await self.regs.write(reg.ERR_STATUS, 0xFFF)
        for cls in range(reg.ERR_CLASSES):
            await self.regs.write(reg.err_count(cls), 0)

    async def check_counters(self):
        expected = self.model.counters()
        problems = []
        for offset, name in reg.COUNTERS.items():
            value = await self.regs.read(offset, expect=None)
            low, high = expected[name]
            base_low, base_high = self.counter_base.get(name, (0, 0))
            low, high = max(low - base_high, 0), high - base_low
            if not low <= value <= high:
                problems.append(f"{name} {value}, expected {low} to {high}")
        assert not problems, f"counters: {problems}"


# TEST BASE


class HomeTest(pyuvm.uvm_test):
    """Clock, power-on reset and bring-up, body() under a cycle watchdog, then the end checks."""

    watchdog_cycles = 400000
    bring_up = True
    recovery = False
    probe_timeout = PROBE_TIMEOUT
    unblock_timeout = UNBLOCK_TIMEOUT
    remote_timeout = REMOTE_TIMEOUT

    def build_phase(self):
        self.env = HomeEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        env.start()
        body = cocotb.start_soon(self._body())
        expired = ClockCycles(env.dut.clk_i, self.watchdog_cycles)
        done = await First(body.complete, expired)
        if done is expired:
            body.cancel()
            env.check_failures()
            raise WatchdogExpired(f"test still running after {self.watchdog_cycles} cycles: "
                                  f"{env.network.in_flight()} packets on the link, "
                                  f"{len(env.memory.outstanding())} DRAM bursts open")
        body.result()
        env.check_failures()
        self.drop_objection()

    async def _body(self):
        env = self.env
        await env.reset()
        if self.bring_up:
            await env.bring_up(recovery=self.recovery, probe_timeout=self.probe_timeout,
                               unblock_timeout=self.unblock_timeout)
        await self.body()

    async def body(self):
        raise NotImplementedError
