import random

from dv.model.home import HomeModel
from dv.model.home_messages import REQUEST

from .agents_cache import CachingAgent
from .agents_dma import DmaAgent
from .agents_memory import AxiMemory
from .agents_network import UnorderedNetwork
from .agents_scoreboard import Scoreboard

INPUT_PACKETS = 4  # request packets the home's input holds before it refuses more


class HomeSystem:
    """Caching and DMA agents, the unordered network and the AXI memory around one home, with the home model
    acting as the memory tile: each cycle it takes random actions from HomeModel.allowed(). A bench puts
    scn_mem_top in the home's place and reports what it sees to a HomeModel used as a checker instead.
    """

    def __init__(self, home_tile=64, caching=(1, 2, 3), dma=(5,), sets=4, entries=32, seed=1, memory_latency=20,
                 probe_timeout=4000, unblock_timeout=4000, remote_timeout=0, probe_delay=(0, 4), actions=2,
                 jitter=3, reorder=True, recovery=False):
        self.rng = random.Random(seed)
        self.cycle = 0
        self.home_tile = home_tile
        self.actions = actions
        self.scoreboard = Scoreboard()
        self.network = UnorderedNetwork(seed=seed + 1, reorder=reorder, jitter=jitter)
        self.memory = AxiMemory(latency=memory_latency, seed=seed + 2, jitter=memory_latency // 4)
        self.home = HomeModel(home_tile, sets=sets, entries=entries, acting=True, seed=seed + 3)
        self.caching = tuple(caching)
        self.probe_timeout = probe_timeout
        self.unblock_timeout = unblock_timeout
        self.pending_bringup = None
        self.home.configure(caching_tiles=caching, incarnation=7, probe_timeout=probe_timeout,
                            unblock_timeout=unblock_timeout, recovery=recovery)
        self.network.attach(home_tile, self._home_receive, self._home_accepts)
        self.caches = {}
        self.dmas = {}
        for index, tile in enumerate(caching):
            agent = CachingAgent(tile, self.network.send, self.home_of, self.scoreboard, incarnation=index + 1,
                                 remote_timeout=remote_timeout, probe_delay=probe_delay, seed=seed + 10 + index)
            self.caches[tile] = agent
            self.network.attach(tile, agent.receive)
        for index, tile in enumerate(dma):
            agent = DmaAgent(tile, self.network.send, self.home_of, self.scoreboard, incarnation=index + 1)
            self.dmas[tile] = agent
            self.network.attach(tile, agent.receive)
        self.read_beats = {}  # ID -> (data, responses)
        self.trace = []  # every event reported to the home model, for a replay through a checking model

    def _home(self, name, *args):
        self.trace.append((name, args))
        getattr(self.home, name)(*args)

    def replay(self, checker):
        """Reports the recorded events to another HomeModel (a checker, configured as this one was)."""
        for name, args in self.trace:
            getattr(checker, name)(*args)

    def home_of(self, line):
        return self.home_tile

    def _home_receive(self, message, cycle):
        self._home("packet_in", message, cycle)

    def _home_accepts(self, cls):
        return cls != REQUEST or len(self.home.input) < INPUT_PACKETS

    # ONE CYCLE

    def step(self):
        self.cycle += 1
        cycle = self.cycle
        if self.pending_bringup and cycle >= self.pending_bringup[0]:
            incarnation = self.pending_bringup[1]
            self.pending_bringup = None
            self._home("configure", self.caching, incarnation, self.probe_timeout, self.unblock_timeout,
                       None, 0, 0, True)
        self._memory(cycle)
        self.network.step(cycle)
        for agent in list(self.caches.values()) + list(self.dmas.values()):
            agent.step(cycle)
        self._home("advance", cycle)
        for _ in range(self.actions):
            actions = self.home.allowed(cycle)
            if not actions:
                break
            action = self.rng.choice(actions)
            if action.kind == "send":
                if not self.network.can_send(action.message):
                    continue
                self._home("packet_out", action.message, cycle)
                self.network.send(action.message, cycle)
            else:
                access = action.access
                if access.write:
                    self._home("dram_write", access.ident, access.addr, access.data, access.strobes, cycle)
                else:
                    self._home("dram_read", access.ident, access.addr, access.beats, cycle)
                if access.write:
                    self.memory.address_write(access.ident, access.addr, access.beats - 1, cycle)
                    for beat, (data, strobe) in enumerate(zip(access.data, access.strobes)):
                        self.memory.write_beat(data, strobe, int(beat == access.beats - 1), cycle)
                else:
                    self.memory.address_read(access.ident, access.addr, access.beats - 1, cycle)

    def _memory(self, cycle):
        beat = self.memory.read_beat(cycle)
        if beat is not None:
            ident, data, response, last = beat
            self.memory.pop_read_beat()
            beats = self.read_beats.setdefault(ident, ([], []))
            beats[0].append(data)
            beats[1].append(response)
            if last:
                del self.read_beats[ident]
                self._home("dram_read_data", ident, beats[0], beats[1], cycle)
        response = self.memory.write_response(cycle)
        if response is not None:
            self.memory.pop_write_response()
            access = self.home.outstanding.get((True, response[0])) or self.home.orphans.get((True, response[0]))
            if response[1] and access is not None:
                # DRAM keeps its older data, which the stores that a failed write carried may have overtaken
                for line in access.lines:
                    self.scoreboard.forget(line, 64)
            self._home("dram_write_response", response[0], response[1], cycle)

    def run(self, cycles):
        for _ in range(cycles):
            self.step()

    def quiet(self):
        return (self.network.idle() and self.memory.idle() and not self.home.busy()
                and all(agent.idle() for agent in list(self.caches.values()) + list(self.dmas.values())))

    def drain(self, limit=200000):
        """Runs until nothing is in flight, then checks that the home and the agents are finished."""
        for _ in range(limit):
            if self.quiet():
                break
            self.step()
        self._home("check_quiet", self.cycle)
        self.scoreboard.check_idle()
        if not self.quiet():
            raise AssertionError(f"not quiet after {limit} cycles: network {self.network.pending()[:4]}")

    def reset_tile(self, tile, incarnation, walk=50):
        """Reset of a caching tile alone: packets to it are discarded through its walk, and it comes back
        empty with a new incarnation."""
        self.network.reset_tile(tile, self.cycle + walk)
        self.caches[tile].reset(incarnation, self.cycle)

    def reset_home(self, incarnation, walk=50):
        """Reset of the memory tile alone, then bring-up in recovery mode: the directory and transactions
        are lost, packets to the home are discarded through its walk, and data that a live transaction
        carried may be lost with it (the scoreboard forgets those lines)."""
        lost = {line for request in self.home.requests for line in request.lines()}
        lost |= {line for request in self.home.requests for part in request.parts for line in part.lines()}
        lost |= {line for request in self.home.input for line in request.lines()}
        for line in lost:
            self.scoreboard.forget(line, 64)
        self._home("reset", self.cycle)
        for agent in self.dmas.values():
            agent.forgive()
        self.network.reset_tile(self.home_tile, self.cycle + walk)
        self.pending_bringup = (self.cycle + walk, incarnation)

    def end_recovery(self):
        """Software's end of recovery mode, once every caching tile has cleaned and invalidated its lines."""
        self._home("write_register", "HOME_CONTROL", 1)


class RandomTraffic:
    """Random loads, stores, evictions and DMA packets on a small pool of lines, so that requests meet.

    Coherent traffic uses lines from coherent_lines. Non-coherent packets use their own lines, because a
    non-coherent packet on a line that a tile caches is a software error whose outcome is free."""

    def __init__(self, system, coherent_lines, noncoherent_lines=(), seed=1, rate=0.3, dma_rate=0.1):
        self.system = system
        self.rng = random.Random(seed)
        self.coherent = list(coherent_lines)
        self.noncoherent = list(noncoherent_lines)
        self.rate = rate
        self.dma_rate = dma_rate
        self.completed = 0
        self.failed = 0

    def _done(self, ok, data):
        self.completed += 1
        self.failed += not ok

    def _range(self, lines):
        base = self.rng.choice(lines)
        block = base & ~0xFF
        start = base + self.rng.randrange(64)
        end = self.rng.randrange(start + 1, block + 0x101)
        return start, min(end - start, 256)

    def step(self):
        system = self.system
        cycle = system.cycle
        rng = self.rng
        if rng.random() < self.rate:
            agent = rng.choice(list(system.caches.values()))
            line = rng.choice(self.coherent)
            choice = rng.random()
            offset = rng.randrange(0, 64, 8)
            if choice < 0.4:
                agent.load(line + offset, 8, cycle, self._done)
            elif choice < 0.85:
                agent.store(line + offset, bytes(rng.randrange(256) for _ in range(8)), cycle, self._done)
            else:
                agent.evict(line, cycle)
        if system.dmas and rng.random() < self.dma_rate:
            agent = rng.choice(list(system.dmas.values()))
            noncoherent = bool(self.noncoherent) and rng.random() < 0.5
            start, nbytes = self._range(self.noncoherent if noncoherent else self.coherent)
            core = rng.random() < 0.3
            if rng.random() < 0.5:
                agent.read(start, nbytes, cycle, noncoherent=noncoherent, core=core, callback=self._done,
                           expect_failure=None)
            else:
                data = bytes(rng.randrange(256) for _ in range(nbytes))
                agent.write(start, data, cycle, noncoherent=noncoherent, core=core, ack=rng.random() < 0.9,
                            callback=self._done, expect_failure=None)

    def run(self, cycles):
        for _ in range(cycles):
            self.step()
            self.system.step()
