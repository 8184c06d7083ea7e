"""Random four-tile system test: every tile at once runs the weighted traffic mix against the zone model."""

import os
import random

import pyuvm

from .env import FourTileTest
from .tb_four_tile import bring_up
from .traffic import SystemTraffic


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

    async def body(self):
        env = self.env
        env.log.info("network latency %d, jitter %d, input stall %.1f", self.latency, self.jitter, self.stall)
        await bring_up(env)
        traffic = SystemTraffic(env, env.seed, mix=self.mix, operations=self.operations, workers=self.workers,
                                resets=self.resets, reset_gap=self.reset_gap)
        await traffic.run()
        await traffic.final_checks()


@pyuvm.test()
class RandomSystemShort(RandomSystem):
    operations = 20
    reset_gap = (800, 3000)
    watchdog_cycles = 80000


@pyuvm.test()
class RandomSystemLong(RandomSystem):
    operations = 80
    resets = 3
    watchdog_cycles = 2000000
