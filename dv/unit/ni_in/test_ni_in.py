"""NI-in unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_ni_in():
    sources = rtl_files("ni/scn_ni_in*.sv", "check/scn_ni_in_checker.sv") + [HERE / "ni_in_tb.sv"]
    check("ni_in_tb", sources, "tb_ni_in", HERE, "ni_in", seed=1)
