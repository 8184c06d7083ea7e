import pytest

from .runs import run_top
from .test_cache_top import sources

# The model applies the network rules of the specification whatever the release
RELEASE = "reconfig,network,queues"


def run(tests, seed):
    run_top("scn_cache_top", sources(), "dv.top.tb_tile_throughput", "cache_top", 128, RELEASE, tests, seed)


def test_bank_throughput_short():
    """Bank throughput through the cache top over 5,000 cycles."""
    run(["BankThroughputShort"], seed=1)


@pytest.mark.slow
def test_bank_throughput():
    """Bank throughput through the cache top over the specification's 50,000 cycles."""
    run(["BankThroughput"], seed=1)
