"""Random four-tile system test: every tile at once runs the weighted traffic mix against the zone model."""

import os
import random

import pyuvm

from dv.top.memory import MemoryPortMonitor, MemorySide

from . import env as four_tile
from .env import MEMORY_LATENCY, NUM_TILES, FourTileTest
from .tb_four_tile import bring_up
from .traffic import SystemTraffic


class TilePins:
    """One tile's pins under the names of a single-tile top, for the memory side and its monitor."""

    def __init__(self, dut, tile):
        self._dut = dut
        self._prefix = f"t{tile}_"
        self._name = f"{dut._name}.t{tile}"
        self._log = dut._log
        self.clk_i = dut.clk_i

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        # the memory system's reset is one pin shared by the four tiles
        if name == "mem_rst_ni":
            return self._dut.mem_rst_ni
        return getattr(self._dut, self._prefix + name)

    def __dir__(self):
        # the bus classes find signals by listing the entity
        return [name[len(self._prefix) :] for name in dir(self._dut) if name.startswith(self._prefix)]


class RandomSystem(FourTileTest):
    """Network latency, reordering and credit stalls drawn from the seed; traffic, resets and commits run
    until every worker has done its operations; then quiescence, full compare and error counts."""

    mix = None  # kind -> weight; None takes the default mix of the traffic module
    operations = 30
    workers = 3
    resets = 1
    reset_gap = (3000, 9000)
    watchdog_cycles = 400000

    def build_phase(self):
        super().build_phase()
        rng = random.Random(int(os.environ.get("SCN_SEED", "1")) * 7919)
        self.latency = rng.choice([2, 4, 8, 16])
        self.jitter = rng.choice([0, 4, 12, 24])
        self.stall = rng.choice([0.0, 0.1, 0.3])
        self.memory_busy = rng.choice([0.0, 0.1, 0.3])
        # The environment's RAM on each memory port has neither backpressure nor reordering; the memory side
        # model takes the port instead, so that RAM is not built at all.
        four_tile.SlowRam = lambda *args, **kwargs: None

    async def body(self):
        env = self.env
        # diagnosis: SCN_SYSTEM_MIX=queue=1,local=2 runs only the kinds named
        if os.environ.get("SCN_SYSTEM_MIX"):
            self.mix = {kind: float(weight) for kind, weight in
                        (item.split("=") for item in os.environ["SCN_SYSTEM_MIX"].split(","))}
        self.resets = int(os.environ.get("SCN_SYSTEM_RESETS", self.resets))
        self.operations = int(os.environ.get("SCN_SYSTEM_OPERATIONS", self.operations))
        self.workers = int(os.environ.get("SCN_SYSTEM_WORKERS", self.workers))
        env.log.info("network latency %d, jitter %d, input stall %.1f, memory busy %.1f", self.latency,
                     self.jitter, self.stall, self.memory_busy)
        memories, monitors = {}, {}
        spm_tiles = sorted(getattr(four_tile, "SPM_TILES", ()))
        for tile in range(NUM_TILES):
            if tile in spm_tiles:
                continue
            pins = TilePins(env.dut, tile)
            memories[tile] = MemorySide(pins, latency=MEMORY_LATENCY, busy=self.memory_busy, seed=env.seed * 4 + tile,
                                        log=env.log)
            monitors[tile] = MemoryPortMonitor(pins, log=env.log)
            env.tiles[tile].monitor.memory_port_monitored = True
        await bring_up(env)
        traffic = SystemTraffic(env, env.seed, mix=self.mix, operations=self.operations, workers=self.workers,
                                resets=self.resets, reset_gap=self.reset_gap, memories=memories,
                                monitors=monitors, spm_tiles=spm_tiles)
        await traffic.run()
        await traffic.final_checks()


@pyuvm.test()
class RandomSystemShort(RandomSystem):
    operations = 8
    reset_gap = (800, 3000)
    watchdog_cycles = 120000


@pyuvm.test()
class RandomSystemLong(RandomSystem):
    operations = 80
    resets = 3
    watchdog_cycles = 2000000


@pyuvm.test()
class RandomQueueFar(RandomSystem):
    """Queues whose packet dequeues name the queue's own tile or a third tile for their delivery."""

    mix = {"queue_far": 3, "local": 1, "push": 1}
    operations = 4
    resets = 0
    watchdog_cycles = 120000


@pyuvm.test()
class RandomMemoryErrors(RandomSystem):
    """The memory error kinds beside local traffic on every tile, with one tile reset."""

    mix = {"refill_error": 2, "writeback_error": 2, "dram_error": 2, "uncached_error": 2, "local": 1}
    operations = 8
    reset_gap = (800, 3000)
    watchdog_cycles = 120000
