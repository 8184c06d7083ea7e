from pathlib import Path

import pytest

from dv.common.sim import check

from .test_four_tile import BUILD_NAME, DEFINES, TOPLEVEL, sources

HERE = Path(__file__).resolve().parent
MODULE = "dv.system.tb_ecc_system"

TESTS = [
    "EccRdmaBetweenTiles",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


def known(name):
    reason = KNOWN_ISSUES.get(name)
    return pytest.param(name, marks=pytest.mark.xfail(reason=reason, strict=False)) if reason else name


def run(tests, seed=1):
    check(
        TOPLEVEL,
        sources(),
        MODULE,
        HERE,
        BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=DEFINES,
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"])},
        ports_only=True,
    )


@pytest.mark.parametrize("name", [known(name) for name in TESTS])
def test_ecc_system(name):
    run([name])
