import pytest

from .runs import cases, run_top
from .test_cache_top import sources

# The model applies the queue rules of the specification whatever the release
RELEASE = "reconfig,network,queues"

TESTS = [
    "QueueAtRegionEnd",
    "QueueWordRules",
    "QueueLeave",
    "QueueLeaveWithRecordsPending",
    "QueueWrap",
    "QueueFull",
    "ReplyToQueueWord",
    "QueueOrderMixed",
    "QueueStampsUnderReplies",
]

KNOWN_ISSUES = {}


def run(tests, seed):
    run_top("scn_cache_top", sources(), "dv.top.tb_queue_top", "cache_top", 128, RELEASE, tests, seed)


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", cases(TESTS, KNOWN_ISSUES))
def test_queue_top(name):
    run([name], seed=1)


@pytest.mark.parametrize("seed", [2, 3])
@pytest.mark.parametrize("name", cases(["QueueOrderMixed"], KNOWN_ISSUES))
def test_queue_top_seeds(name, seed):
    run([name], seed=seed)
