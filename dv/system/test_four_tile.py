import os
from pathlib import Path

import pytest

from dv.common.sim import RTL, check, file_list

HERE = Path(__file__).resolve().parent
BUILD_NAME = "four_tile"
DEFINES = {"SCN_SETS": 128}
# tiles 2 and 3 of the spm build
MIXED_BUILD_NAME = "four_tile_mixed"
MIXED_DEFINES = {**DEFINES, "SCN_SPM_UPPER_TILES": 1}
MIXED_SPM_TILES = "2,3"
MODULE = "dv.system.tb_four_tile"
NETWORK_MODULE = "dv.system.tb_network_paths"
RANDOM_MODULE = "dv.system.tb_random"
MIXED_MODULE = "dv.system.tb_mixed"
QUEUE_MODULE = "dv.system.tb_queue_system"
# other seeds for a diagnosis run: SCN_SYSTEM_SEEDS=4,5,6
RANDOM_SEEDS = [int(seed) for seed in os.environ.get("SCN_SYSTEM_SEEDS", "1,2,3").split(",")]
MIXED_RANDOM_SEEDS = [int(seed) for seed in os.environ.get("SCN_SYSTEM_MIXED_SEEDS", "1,2").split(",")]
SLOW_SEEDS = [int(seed) for seed in os.environ.get("SCN_SYSTEM_SLOW_SEEDS", "11,12,13,14").split(",")]
MIXED_SLOW_SEEDS = [int(seed) for seed in os.environ.get("SCN_SYSTEM_MIXED_SLOW_SEEDS", "11,12").split(",")]
TOPLEVEL = "four_tile_tb"

NETWORK_TESTS = [
    "RemoteFaultsAndTimeouts",
    "RemotePullAndLocalCopy",
    "AckAndStoreSameCycle",
    "ResetWhileOthersSend",
    "ThirdTileIncarnation",
    "CommandReverseAndRestore",
    "AckAfterLeavingCounter",
    "NotificationLostToReset",
    "StaleIncarnationEntry",
    "SenderResetMidPacket",
    "TransfersIntoClosedRegions",
    "RemoteSameLineOrder",
    "CounterLeaveWithFullTable",
    "MalformedAndPoisonedPackets",
    "LinkFramingErrors",
]

# on the bench with tiles 2 and 3 of the spm build
MIXED_TESTS = [
    "MixedTransfers",
    "SpmDramWithFourTiles",
    "DramSourceTransfers",
    "SpmTileResetInTraffic",
]
QUEUE_TESTS = [
    "QueueOrderOnSpmTile",
    "QueueOrderOnCacheTile",
    "QueueFullAcrossTiles",
    "QueueWrapSmallAcrossTiles",
    "QueueTransferDequeueToThirdTile",
    "QueueDequeuesAnsweringElsewhere",
    "QueueStampAtDequeue",
    "QueueRepliesMisdirected",
]

# Known issues of the RTL under test, one reason each
KNOWN_ISSUES = {
}


def known(name):
    """A test with a known issue runs as an expected failure that gives its reason."""
    reason = KNOWN_ISSUES.get(name)
    return pytest.param(name, marks=pytest.mark.xfail(reason=reason, strict=False)) if reason else name


def known_seed(name, seed):
    reason = KNOWN_ISSUES.get(name)
    return pytest.param(seed, marks=pytest.mark.xfail(reason=reason, strict=False)) if reason else seed


def sources(mixed=False):
    needed = ("cache.f", "models.f", "spm.f") if mixed else ("cache.f", "models.f")
    missing = [name for name in needed if not (RTL / name).exists()]
    if missing:
        pytest.fail(f"four-tile build needs rtl/{' and rtl/'.join(missing)}, which the repository does not have yet")
    listed = file_list("cache")
    for extra in ("spm", "models", "sim") if mixed else ("models", "sim"):
        if (RTL / f"{extra}.f").exists():
            listed += [path for path in file_list(extra) if path not in listed]
    # the RAM models' arrays are public so that the ECC tests can flip stored bits
    return listed + [HERE / "four_tile_cache_slot.sv", HERE / "four_tile_tb.sv", HERE / "ram_access.sv",
                     HERE / "hier_blocks.sv"]


def run(tests, seed=1, module=MODULE, mixed=False):
    check(
        TOPLEVEL,
        sources(mixed),
        module,
        HERE,
        MIXED_BUILD_NAME if mixed else BUILD_NAME,
        seed=seed,
        testcase=tests,
        defines=MIXED_DEFINES if mixed else DEFINES,
        # diagnosis: SCN_ERROR_LIMIT lets a run go on past failing assertions to show their effect
        plusargs=[f"+verilator+error+limit+{os.environ['SCN_ERROR_LIMIT']}"] if "SCN_ERROR_LIMIT" in os.environ else [],
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(DEFINES["SCN_SETS"]),
                   "SCN_SPM_TILES": MIXED_SPM_TILES if mixed else ""},
        ports_only=True,
    )


def test_four_tile():
    run(["Smoke", "ResetOneTileInTraffic"])


def test_four_tile_link():
    run(["LinkBringUpAndReset"])


def test_four_tile_remote_store_load():
    run(["RemoteStoreLoad"])


def test_four_tile_rdma_throughput():
    run(["Rdma64KiB"])


def test_four_tile_remote_write_latency():
    run(["RemoteWriteLatency"])


def test_four_tile_dequeue_lost_to_reset():
    run(["QueueDequeueLostToReset"], module=QUEUE_MODULE)
