"""Memory tile link unit test."""

from pathlib import Path

from dv.common.sim import RTL, check, rtl_files

HERE = Path(__file__).resolve().parent


def test_home_link():
    sources = rtl_files("noc/scn_noc_fifo.sv", "noc/scn_noc_in_buffer.sv") + [
        RTL / "home" / "scn_home_pkg.sv",
        RTL / "home" / "scn_home_link.sv",
        RTL / "check" / "scn_home_link_checker.sv",
        HERE / "home_link_tb.sv",
    ]
    check("home_link_tb", sources, "tb_home_link", HERE, "home_link", seed=1)
