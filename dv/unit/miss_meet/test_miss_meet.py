"""Miss unit tests of ops meeting a miss in flight, on the miss unit bench."""

from pathlib import Path

import pytest

from dv.unit.miss.test_miss import run_case

HERE = Path(__file__).resolve().parent

TESTS = ["MergeAroundClose", "LoadAroundFill", "MaintenanceMeetsMiss", "LockWhileStoring", "UnlockAfterAbort",
         "RetryHoldsBank", "PoisonedWriteBack", "PoisonedWayUnderRefill"]


@pytest.mark.parametrize("name", TESTS)
def test_miss_meet(name):
    run_case("tb_miss_meet", HERE, name)
