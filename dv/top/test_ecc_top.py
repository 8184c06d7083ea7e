"""ECC and patrol scrubber tests of the cache build's top, on the build of the other top-level tests."""

import pytest

from dv.top.test_cache_top import run

TESTS = [
    "EccDataRows",
    "EccTagEntries",
    "EccRdmaSource",
    "EccCounterUnderScrub",
]


@pytest.mark.parametrize("name", TESTS)
def test_ecc_top(name):
    run([name], seed=1, module="dv.top.tb_ecc_top")
