"""ECC and patrol scrubber tests of the spm build's top, on the build of its other top-level tests."""

import pytest

from .runs import cases, run_top
from .test_spm_top import sources

# the spm build carries queues, which the model applies once they are in the release
RELEASE = "network,queues"

TESTS = [
    "SpmEccLines",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_spm_ecc(name):
    run_top("scn_spm_top", sources(), "dv.top.tb_spm_ecc", "spm_top", 512, RELEASE, [name], 1)
