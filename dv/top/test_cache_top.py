import os
from pathlib import Path

import pytest

from dv.common.sim import RTL, check, file_list, rtl_files

HERE = Path(__file__).resolve().parent
BUILD_NAME = "cache_top"
DEFINES = {"SCN_SETS": 128}
MODULE = "dv.top.tb_cache_top"
# Units of the cache build that the tests exercise
RELEASE = "reconfig,network,miss,queues"

TESTS = [
    "BringUp",
    "RegionTable",
    "FixedAndIllegalBursts",
    "ResetInTraffic",
    "PortsClosedThroughWalk",
    "ProtectionFaults",
    "ScratchpadSizesAndBursts",
    "NarrowWrapAndStrobes",
    "ManyIdsInFlight",
    "SameLineOrder",
    "ControlAlias",
    "AliasBurst",
    "AliasQueueCodeSeven",
    "SlotsExhaustedAtBeat",
    "CommandArguments",
    "CounterRules",
    "CommitUnderTraffic",
    "HitLatency",
    "PartialThenFullRow",
    "BackToBackPartialStores",
    "CounterLeaveAfterCrossing",
    "RegionRuleBreaks",
    "RandomShort",
]

# Random initial state: tests again from other seeds
SEED_TESTS = ["BringUp", "ResetInTraffic", "ManyIdsInFlight", "RandomShort"]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {}


def cases(names):
    return [
        pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        if name in KNOWN_ISSUES
        else name
        for name in names
    ]


def sources():
    if (RTL / "cache.f").exists():
        listed = file_list("cache")
        for extra in ("sim", "cache_check"):
            if (RTL / f"{extra}.f").exists():
                listed += [path for path in file_list(extra) if path not in listed]
        return listed
    return rtl_files("**/*.sv")


def run(tests, seed, module=MODULE):
    check(
        "scn_cache_top",
        sources(),
        module,
        HERE,
        BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=DEFINES,
        # diagnosis: SCN_ERROR_LIMIT lets a run go on past failing assertions to show their effect
        plusargs=[f"+verilator+error+limit+{os.environ['SCN_ERROR_LIMIT']}"] if "SCN_ERROR_LIMIT" in os.environ else [],
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"]),
                   "SCN_RELEASE": os.environ.get("SCN_RELEASE", RELEASE)},
    )


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", cases(TESTS))
def test_cache_top(name):
    run([name], seed=1)


@pytest.mark.parametrize("seed", [2, 3])
@pytest.mark.parametrize("name", cases(SEED_TESTS))
def test_cache_top_seeds(name, seed):
    run([name], seed=seed)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [11, 12, 13, 14])
def test_cache_top_random_long(seed):
    run(["RandomLong"], seed=seed)
