"""Miss unit tests with the crossbar and bank pipelines."""

from pathlib import Path

import pytest

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent
SETS = 128

TESTS = ["StoreStream", "LoadBeforeStore", "SameBytesDuringRefill", "RandomEvictions", "NonCacheable", "Maintenance",
         "WalkWritesBack", "MemoryErrors", "ReadAndWriteErrorMeet", "DirtyRowWithBadWord",
         "BlockedWayAllocation", "StoresOverPoisonedRefill"]


def sources():
    return rtl_files(
        "ecc/*.sv",
        "ram/*.sv",
        "ram/model/*.sv",
        "xbar/*.sv",
        "event/scn_queue_rule.sv",
        "bank/*.sv",
        "miss/*.sv",
        "check/scn_miss_checker.sv",
        "check/scn_miss_slice_checker.sv",
        "check/scn_tag_pipe_checker.sv",
    ) + [HERE / "miss_tb.sv"]


def run_case(module, test_dir, name):
    """One cocotb test of the miss unit bench, which every miss unit test file shares."""
    check(
        "miss_tb",
        sources(),
        module,
        test_dir,
        "miss",
        seed=1,
        testcase=[name],
        defines={"SCN_SETS": SETS},
        extra_env={"SCN_SET_W": str(SETS.bit_length() - 1), "SCN_SEED": "1"},
    )


@pytest.mark.parametrize("name", TESTS)
def test_miss(name):
    run_case("tb_miss", HERE, name)
