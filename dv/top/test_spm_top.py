import pytest

from dv.common.sim import file_list

from .runs import cases, run_top

RELEASE = "network"

TESTS = [
    "SpmBringUp",
    "SpmAbsentUnits",
    "SpmStartsRefused",
    "SpmRandomShort",
    "SpmEventLines",
    "SpmAliasQueueCodeSeven",
    "SpmSlotsExhaustedAtBeat",
    "SpmCounterLineRecommitted",
    "SpmResetInTraffic",
    "SpmDramThroughMemoryTile",
    "SpmDramToScratchpad64KiB",
    "SpmHandoverMidNetworkWrite",
]

KNOWN_ISSUES = {}


def sources():
    listed = file_list("spm")
    for extra in ("sim", "spm_check"):
        listed += [path for path in file_list(extra) if path not in listed]
    return listed


def run(tests, seed):
    # full size, so that the bring-up test reads all 512 KiB
    run_top("scn_spm_top", sources(), "dv.top.tb_spm_top", "spm_top", 512, RELEASE, tests, seed)


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_spm_top(name):
    run([name], seed=1)


@pytest.mark.parametrize("seed", [2, 3])
def test_spm_top_seeds(seed):
    run(["SpmRandomShort"], seed=seed)


@pytest.mark.slow
@pytest.mark.parametrize("seed", [11, 12])
def test_spm_top_random_long(seed):
    run(["SpmRandomLong"], seed=seed)
