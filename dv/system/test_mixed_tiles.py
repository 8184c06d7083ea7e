import pytest

from .test_four_tile import (
    MIXED_MODULE,
    MIXED_RANDOM_SEEDS,
    MIXED_SLOW_SEEDS,
    MIXED_TESTS,
    RANDOM_MODULE,
    known,
    run,
)

# Tiles 2 and 3 of the spm build; their DRAM is the memory tile on the network


def test_four_tile_mixed_smoke():
    run(["Smoke", "ResetOneTileInTraffic"], mixed=True)


@pytest.mark.parametrize("name", [known(name) for name in MIXED_TESTS])
def test_four_tile_mixed(name):
    run([name], module=MIXED_MODULE, mixed=True)


@pytest.mark.parametrize("seed", MIXED_RANDOM_SEEDS)
def test_four_tile_random_mixed(seed):
    run(["RandomSystemShort"], seed=seed, module=RANDOM_MODULE, mixed=True)


@pytest.mark.slow
@pytest.mark.parametrize("seed", MIXED_SLOW_SEEDS)
def test_four_tile_random_mixed_long(seed):
    run(["RandomSystemLong"], seed=seed, module=RANDOM_MODULE, mixed=True)
