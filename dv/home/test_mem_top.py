import os
from pathlib import Path

import pytest

from dv.common.sim import RTL, check, file_list

HERE = Path(__file__).resolve().parent
BUILD_NAME = "mem_top"
SETS = 1024
MODULE = "dv.home.tb_mem_top"

TESTS = [
    "BringUp",
    "Registers",
    "RegisterRefusals",
    "ErrorLogAndInterrupt",
    "GetsDecisions",
    "GetmDecisions",
    "PutmDecisions",
    "ReadDecisions",
    "WriteDecisions",
    "GetsMeetGets",
    "GetMeetsPutm",
    "PutmCrossesProbe",
    "PacketsShareLines",
    "DirectoryEviction",
    "OneHome",
    "WaitForWay",
    "RequestToVictimLine",
    "Chains",
    "RecoveryMode",
    "RecoveryRefusals",
    "DramReadErrors",
    "DramWriteErrors",
    "StaleReplies",
    "MalformedPackets",
    "PoisonedFlits",
    "MalformedAndPoisoned",
    "UnknownTile",
    "NotHomed",
    "ManyRefusals",
    "ProbeTimeout",
    "UnblockTimeout",
    "ResetInTraffic",
    "ResetInStream",
    "BypassMixed",
    "BypassReadRate",
    "BypassWriteRate",
    "BypassBothWays",
    "CoherentStreams",
    "BypassHeldByEntry",
    "NoReplyWrites",
    "CutWriteAfterTwoFlits",
    "CutWriteAfterHead",
    "BypassWriteFlitShort",
    "BypassWriteFlitLong",
    "CutCoherentWrites",
    "BypassWriteFlitCounts",
    "CoherentWriteFlitCounts",
    "RefusedWriteFlitCounts",
    "WritePartOfBadWord",
    "EnableCleared",
    "RandomShort",
    "RandomBackpressure",
    "RandomErrors",
]

# Random initial state and traffic from other seeds
SEED_TESTS = ["BringUp", "ResetInTraffic", "ResetInStream", "RandomShort", "RandomBackpressure", "RandomErrors"]

# Known issues of the design or the reference model, one reason each
KNOWN_ISSUES = {}


def cases(names):
    return [
        pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        if name in KNOWN_ISSUES
        else name
        for name in names
    ]


def sources():
    listed = file_list("mem")
    for extra in ("mem_sim", "mem_check"):
        if (RTL / f"{extra}.f").exists():
            listed += [path for path in file_list(extra) if path not in listed]
    return listed


def run(tests, seed, sets=SETS):
    check(
        "scn_mem_top",
        sources(),
        MODULE,
        HERE,
        BUILD_NAME if sets == SETS else f"{BUILD_NAME}_full",
        seed=seed,
        testcase=tests,
        defines={"SCN_DIR_SETS": sets},
        plusargs=[f"+verilator+error+limit+{os.environ['SCN_ERROR_LIMIT']}"] if "SCN_ERROR_LIMIT" in os.environ else [],
        extra_env={"SCN_SEED": str(seed), "SCN_DIR_SETS": str(sets)},
    )


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", cases(TESTS))
def test_mem_top(name):
    run([name], seed=1)


@pytest.mark.parametrize("seed", [2, 3])
@pytest.mark.parametrize("name", cases(SEED_TESTS))
def test_mem_top_seeds(name, seed):
    run([name], seed=seed)


# The full-size directory, whose walk and set function differ
@pytest.mark.parametrize("name", cases(["BringUp", "DirectoryEviction", "RandomShort"]))
def test_mem_top_full_size(name):
    run([name], seed=1, sets=4096)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [11, 12, 13, 14])
def test_mem_top_random_long(seed):
    run(["RandomLong"], seed=seed)
