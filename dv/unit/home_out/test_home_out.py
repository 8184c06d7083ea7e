"""Reply output unit test."""

from pathlib import Path

import pytest

from dv.common.sim import RTL, check

HERE = Path(__file__).resolve().parent
TESTS = ["each_kind", "random_backpressure", "reset_under_traffic", "full_rate"]


def sources():
    home = RTL / "home"
    return [
        RTL / "pkg" / "scn_pkg.sv",
        RTL / "if" / "scn_flit_if.sv",
        home / "scn_home_pkg.sv",
        home / "if" / "scn_home_reply_if.sv",
        home / "if" / "scn_home_row_read_if.sv",
        home / "scn_home_out.sv",
        RTL / "check" / "scn_home_out_checker.sv",
        HERE / "home_out_tb.sv",
    ]


@pytest.mark.parametrize("name", TESTS)
def test_home_out(name):
    check("home_out_tb", sources(), "tb_home_out", HERE, "home_out", seed=1, testcase=[name])
