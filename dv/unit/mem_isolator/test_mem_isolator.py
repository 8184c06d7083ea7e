"""Memory-port isolator tests: its slices' cost, and resets of the tile side under traffic."""

from pathlib import Path

import pytest

from dv.common.sim import RTL, check

HERE = Path(__file__).resolve().parent
TESTS = ["SliceCost", "RandomResets", "ResetWithAddressHeld"]


def sources():
    return [RTL / "pkg" / "scn_pkg.sv", RTL / "top" / "scn_mem_slice.sv", RTL / "top" / "scn_mem_isolator.sv",
            RTL / "check" / "scn_mem_isolator_checker.sv"]


@pytest.mark.parametrize("name", TESTS)
def test_mem_isolator(name):
    check("scn_mem_isolator", sources(), "tb_mem_isolator", HERE, "mem_isolator", seed=1, testcase=[name])
