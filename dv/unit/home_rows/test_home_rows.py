"""Row buffers of the home: byte masks, slot pools and port arbitration."""

from pathlib import Path

import pytest

from dv.common.sim import RTL, check

HERE = Path(__file__).resolve().parent
TESTS = ["MaskSemantics", "SlotRowsUnwritten", "Arbitration", "RandomPorts"]


def sources():
    home = RTL / "home"
    return [
        RTL / "pkg" / "scn_pkg.sv",
        home / "scn_home_pkg.sv",
        *[home / "if" / f"scn_home_{name}_if.sv" for name in ("req", "row_read", "row_write")],
        RTL / "ram" / "scn_ram_1r1w_mask.sv",
        RTL / "ram" / "model" / "fakeregfile_64x64.sv",
        RTL / "ram" / "model" / "fakeregfile_128x64.sv",
        home / "scn_home_rows.sv",
        RTL / "check" / "scn_home_rows_checker.sv",
        HERE / "home_rows_tb.sv",
    ]


@pytest.mark.parametrize("name", TESTS)
def test_home_rows(name):
    check("home_rows_tb", sources(), "tb_home_rows", HERE, "home_rows", seed=1, testcase=[name])
