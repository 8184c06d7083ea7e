"""Reconfiguration unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_reconfig():
    sources = rtl_files("reconfig/*.sv", "check/scn_reconfig*.sv") + [HERE / "reconfig_tb.sv"]
    check("reconfig_tb", sources, "tb_reconfig", HERE, "reconfig", seed=1)


def test_reconfig_layout_size():
    sources = rtl_files("reconfig/*.sv", "check/scn_reconfig*.sv") + [HERE / "reconfig_tb.sv"]
    check(
        "reconfig_tb",
        sources,
        "tb_reconfig",
        HERE,
        "reconfig_layout",
        seed=2,
        defines={"SCN_SETS": 128},
    )
