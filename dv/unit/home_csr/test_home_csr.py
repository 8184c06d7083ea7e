"""Memory tile register block unit test."""

from pathlib import Path

from dv.common.sim import RTL, check, rtl_files

HERE = Path(__file__).resolve().parent


def test_home_csr():
    sources = rtl_files() + [
        RTL / "home" / "scn_home_pkg.sv",
        RTL / "home" / "if" / "scn_home_err_if.sv",
        RTL / "home" / "scn_home_err_log.sv",
        RTL / "home" / "scn_home_csr.sv",
        RTL / "check" / "scn_home_csr_checker.sv",
        HERE / "home_csr_tb.sv",
    ]
    check("home_csr_tb", sources, "tb_home_csr", HERE, "home_csr", seed=1)
