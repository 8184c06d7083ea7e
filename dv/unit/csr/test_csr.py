"""Register block unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_csr():
    sources = rtl_files("ram/scn_ram_1r1w.sv", "ram/model/*.sv", "art/*.sv", "csr/*.sv", "check/scn_art_checker.sv", "check/scn_csr_checker.sv", "check/scn_err_log_checker.sv") + [
        HERE / "csr_tb.sv"
    ]
    check("csr_tb", sources, "tb_csr", HERE, "csr", seed=1)
