"""Shared return path of the core port in the cache build's top, on the build of the other top-level tests."""

import pytest

from .runs import cases, run_top
from .test_cache_top import sources

MODULE = "dv.top.tb_return_path"

# The model expects the miss unit, as the memory tests do
TESTS = {
    "MissAnswersUnderRemoteReads": "reconfig,network,miss",
    "RemoteStoreStrobes": "reconfig,network,miss",
    "RemoteStrobeHolesLogged": "reconfig,network,miss",
}

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_return_path(name):
    run_top("scn_cache_top", sources(), MODULE, "cache_top", 128, TESTS[name], [name], 1)
