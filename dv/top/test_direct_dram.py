import pytest

from .runs import cases, run_top
from .test_cache_top import sources

# The model expects the miss unit and DRAM transfers, as the specification has them
RELEASE = "reconfig,network,miss"

TESTS = [
    "DirectResetMidTransfer",
    "DirectMemoryErrorInBurst",
    "DirectCoreStoreSameRows",
    "DirectNetworkWriteSameRows",
    "DirectAddsAndNetworkAcks",
    "DirectCounterConverted",
    "DirectQueueDescriptorRow",
    "DirectAckOnAnotherTile",
    "DirectRegionReassigned",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {
    "DirectMemoryErrorInBurst": "DRAM data for the own tile still loops back as WRITE packets, so a failed row "
    "fails the 256-byte packets that carry it: the counter ends at -256 where the failed burst leaves -512",
    "DirectCounterConverted": "the looped-back ACKs meet the SCRATCHPAD line and are logged as dropped replies, "
    "where the direct path's add changes nothing and logs nothing",
    "DirectQueueDescriptorRow": "the looped-back WRITE lands in row 1 of the QUEUE descriptor and is credited, "
    "where the direct path refuses every row of a descriptor",
    "DirectRegionReassigned": "review row R47: the transfer's bytes land in the region of another owner that was "
    "locked over the same lines while its DRAM reads were open",
}


def run(tests, seed):
    run_top("scn_cache_top", sources(), "dv.top.tb_direct_dram", "cache_top", 128, RELEASE, tests, seed)


@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_direct_dram(name):
    run([name], seed=1)
