"""Packet slots of the home: non-coherent READ and WRITE through the memory unit to a slow AXI memory."""

from pathlib import Path

import pytest

from dv.common.sim import check
from dv.unit.home_mem.test_home_mem import sources

HERE = Path(__file__).resolve().parent
TESTS = [
    "WriteThenRead",
    "RandomPackets",
    "ReadRate",
    "ReadRateInterleaved",
    "WriteRate",
    "BusyLineHold",
    "SilentWrites",
    "CutAndMalformedWrites",
    "ResetUnderTraffic",
    "EntryWriteFirst",
    "EntriesAndSlots",
    "BothWays",
]


@pytest.mark.parametrize("name", TESTS)
def test_home_nc(name):
    check("home_memory_tb", sources(), "tb_home_nc", HERE, "home_nc", seed=1, testcase=[name])
