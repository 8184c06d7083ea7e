"""Home input unit test."""

from pathlib import Path

from dv.common.sim import RTL, check, rtl_files

HERE = Path(__file__).resolve().parent
INTERFACES = ("req", "answer", "row_write", "err")
PARTS = ("err", "check", "decode", "request", "reply")


def test_home_in():
    sources = rtl_files() + [RTL / "home" / "scn_home_pkg.sv"]
    sources += [RTL / "home" / "if" / f"scn_home_{name}_if.sv" for name in INTERFACES]
    sources += [RTL / "home" / f"scn_home_in_{part}.sv" for part in PARTS] + [RTL / "home" / "scn_home_in.sv"]
    sources += [RTL / "check" / "scn_home_in_checker.sv", HERE / "home_in_tb.sv"]
    check("home_in_tb", sources, "tb_home_in", HERE, "home_in", seed=1)
