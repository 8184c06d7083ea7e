"""Crossbar unit tests: both builds, random and directed, and the bank throughput target."""

from pathlib import Path

import pytest

from dv.common.sim import check, rtl_files

TEST_DIR = Path(__file__).resolve().parent
SOURCES = rtl_files("xbar/*.sv", "bank/scn_scrubber.sv", "check/scn_bank_xbar_checker.sv", "check/scn_xbar_*_checker.sv") + [
    TEST_DIR / "xbar_tb.sv"
]
FUNCTIONAL = [
    "random_traffic",
    "hot_bank",
    "slot_rule_store_then_full_write",
    "nack_keeps_core_order",
    "starvation_by_writers",
    "starvation_worst_case",
    "reset_in_traffic",
    "scrub_yields",
]


def run_xbar(build_name, defines=None, testcase=FUNCTIONAL, cycles=None):
    check(
        "xbar_tb",
        SOURCES,
        "tb_xbar",
        TEST_DIR,
        build_name,
        seed=1,
        testcase=testcase,
        defines=defines or {},
        extra_env={"XBAR_THROUGHPUT_CYCLES": str(cycles)} if cycles else None,
    )


def test_xbar_cache():
    """Four requesters."""
    run_xbar("xbar")


def test_xbar_spm():
    """Three requesters, as in the spm build."""
    run_xbar("xbar_spm", defines={"XBAR_NUM_REQ": 3})


def test_xbar_scrub_passes():
    """Scrub passes under traffic that never empties a queue, at 16 sets so that a pass is 64 checks."""
    check(
        "xbar_tb",
        SOURCES,
        "tb_xbar",
        TEST_DIR,
        "xbar_16_sets",
        seed=1,
        testcase="scrub_passes_under_saturation",
        defines={"SCN_SETS": 16},
        extra_env={"SCN_SETS": "16"},
    )


def test_xbar_throughput_short():
    """Bank throughput over 10,000 cycles."""
    run_xbar("xbar", testcase="bank_throughput", cycles=10000)


@pytest.mark.slow
def test_xbar_throughput():
    """Bank throughput over the specification's 50,000 cycles."""
    run_xbar("xbar", testcase="bank_throughput", cycles=50000)
