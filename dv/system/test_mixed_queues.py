import pytest

from .test_four_tile import QUEUE_MODULE, QUEUE_TESTS, known, run

# Queues across the bench with tiles 2 and 3 of the spm build


@pytest.mark.parametrize("name", [known(name) for name in QUEUE_TESTS])
def test_four_tile_queue(name):
    run([name], module=QUEUE_MODULE, mixed=True)


@pytest.mark.slow
def test_four_tile_queue_wrap_large():
    run(["QueueWrapLargeAcrossTiles"], module=QUEUE_MODULE, mixed=True)
