"""Core port unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_core_port():
    sources = rtl_files(
        "core_port/*.sv", "art/scn_epoch_count.sv", "check/scn_core_port_checker.sv",
        "check/scn_core_rob_checker.sv", "check/scn_epoch_count_checker.sv"
    ) + [HERE / "core_port_tb.sv"]
    check("core_port_tb", sources, "tb_core_port", HERE, "core_port", seed=1)


def test_core_port_spm():
    sources = rtl_files(
        "core_port/*.sv", "art/scn_epoch_count.sv", "check/scn_core_port_checker.sv",
        "check/scn_core_rob_checker.sv", "check/scn_epoch_count_checker.sv"
    ) + [HERE / "core_port_tb.sv"]
    check("core_port_tb", sources, "tb_core_port_spm", HERE, "core_port_spm", seed=1, defines={"SCN_SPM_BUILD": 1})
