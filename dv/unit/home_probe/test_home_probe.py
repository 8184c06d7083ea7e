"""Probe sender unit test."""

from pathlib import Path

import pytest

from dv.common.sim import RTL, check

HERE = Path(__file__).resolve().parent
TESTS = ["masks", "random_backpressure", "reset_under_traffic"]


def sources():
    home = RTL / "home"
    return [
        RTL / "pkg" / "scn_pkg.sv",
        RTL / "if" / "scn_flit_if.sv",
        home / "scn_home_pkg.sv",
        home / "if" / "scn_home_probe_if.sv",
        home / "scn_home_probe.sv",
        RTL / "check" / "scn_home_probe_checker.sv",
        HERE / "home_probe_tb.sv",
    ]


@pytest.mark.parametrize("name", TESTS)
def test_home_probe(name):
    check("home_probe_tb", sources(), "tb_home_probe", HERE, "home_probe", seed=1, testcase=[name])
