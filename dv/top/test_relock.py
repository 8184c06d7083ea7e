import pytest

from .runs import cases, run_top
from .test_cache_top import sources

RELEASE = "reconfig,network,miss"

TESTS = [
    "RelockMidDramBurst",
    "RelockMidNetworkWrite",
    "RelockByCommitMidDramBurst",
    "RelockByCommitMidNetworkWrite",
    "RelockCommitInWaitMidNetworkWrite",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_relock(name):
    run_top("scn_cache_top", sources(), "dv.top.tb_relock", "cache_top", 128, RELEASE, [name], 1)
