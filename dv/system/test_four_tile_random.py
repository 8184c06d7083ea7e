import pytest

from .test_four_tile import RANDOM_MODULE, RANDOM_SEEDS, SLOW_SEEDS, known_seed, run


@pytest.mark.parametrize("seed", RANDOM_SEEDS)
def test_four_tile_random(seed):
    run(["RandomSystemShort"], seed=seed, module=RANDOM_MODULE)


@pytest.mark.parametrize("seed", [known_seed("RandomQueueFar", seed) for seed in (1, 2)])
def test_four_tile_random_queue_far(seed):
    run(["RandomQueueFar"], seed=seed, module=RANDOM_MODULE)


@pytest.mark.parametrize("seed", [known_seed(f"RandomMemoryErrors seed {seed}", seed) for seed in (8, 15)])
def test_four_tile_random_memory_errors(seed):
    run(["RandomMemoryErrors"], seed=seed, module=RANDOM_MODULE)


@pytest.mark.slow
@pytest.mark.parametrize("seed", SLOW_SEEDS)
def test_four_tile_random_long(seed):
    run(["RandomSystemLong"], seed=seed, module=RANDOM_MODULE)
