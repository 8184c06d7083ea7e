"""Link unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_noc_if():
    sources = rtl_files("noc/*.sv", "check/scn_noc_if_checker.sv") + [HERE / "noc_if_tb.sv"]
    check("noc_if_tb", sources, "tb_noc_if", HERE, "noc_if", seed=1)
