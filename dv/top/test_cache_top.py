import os
from pathlib import Path

import pytest

from dv.common.sim import RTL, check, file_list, rtl_files

HERE = Path(__file__).resolve().parent
BUILD_NAME = "cache_top"
DEFINES = {"SCN_SETS": 128}
MODULE = "dv.top.tb_cache_top"

# Tests that need no locked scratchpad line
CI_TESTS = [
    "BringUp",
    "RegionTable",
    "FixedAndIllegalBursts",
    "ResetInTraffic",
    "PortsClosedThroughWalk",
]

# Tests on locked lines: the cache build makes them only through a reconfiguration command
SCRATCHPAD_TESTS = [
    "ProtectionFaults",
    "ScratchpadSizesAndBursts",
    "NarrowWrapAndStrobes",
    "ManyIdsInFlight",
    "SameLineOrder",
    "ControlAlias",
    "CommandArguments",
    "CounterRules",
    "CommitUnderTraffic",
    "HitLatency",
    "PartialThenFullRow",
    "CounterLeaveAfterCrossing",
    "RandomShort",
]

# Random initial state: quick tests again from other seeds
SEED_TESTS = ["BringUp", "ResetInTraffic"]
SCRATCHPAD_SEED_TESTS = ["ManyIdsInFlight", "RandomShort"]


def sources():
    if (RTL / "cache.f").exists():
        listed = file_list("cache")
        for extra in ("sim", "cache_check"):
            if (RTL / f"{extra}.f").exists():
                listed += [path for path in file_list(extra) if path not in listed]
        return listed
    return rtl_files("**/*.sv")


def run(tests, seed):
    check(
        "scn_cache_top",
        sources(),
        MODULE,
        HERE,
        BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=DEFINES,
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"]),
                   "SCN_RELEASE": os.environ.get("SCN_RELEASE", "")},
    )


def test_cache_top():
    run(CI_TESTS, seed=1)


def test_cache_top_scratchpad():
    run(SCRATCHPAD_TESTS, seed=1)


@pytest.mark.parametrize("seed", [2, 3])
def test_cache_top_seeds(seed):
    run(SEED_TESTS, seed=seed)


@pytest.mark.parametrize("seed", [2, 3])
def test_cache_top_scratchpad_seeds(seed):
    run(SCRATCHPAD_SEED_TESTS, seed=seed)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [11, 12, 13, 14])
def test_cache_top_random_long(seed):
    run(["RandomLong"], seed=seed)
