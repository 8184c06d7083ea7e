"""Event unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_event():
    sources = rtl_files("event/*.sv", "check/scn_event_checker.sv", "check/scn_queue_follow_checker.sv") + [HERE / "event_tb.sv"]
    check("event_tb", sources, "tb_event", HERE, "event", seed=1)
