"""Memory unit of the home with its row buffers: entry bursts against a slow AXI memory."""

from pathlib import Path

import pytest

from dv.common.sim import RTL, check

HERE = Path(__file__).resolve().parent
TESTS = ["EntryWriteRead", "LineConflict", "RandomEntryBursts", "EntryBurstRate", "ResetUnderBursts"]
INTERFACES = ["busy", "dram", "err", "reply", "req", "row_read", "row_write", "slot_dram"]


def sources():
    home = RTL / "home"
    return [
        RTL / "pkg" / "scn_pkg.sv",
        home / "scn_home_pkg.sv",
        *[home / "if" / f"scn_home_{name}_if.sv" for name in INTERFACES],
        RTL / "ram" / "scn_ram_1r1w.sv",
        RTL / "ram" / "scn_ram_1r1w_mask.sv",
        RTL / "ram" / "model" / "fakeregfile_64x64.sv",
        RTL / "ram" / "model" / "fakeregfile_128x64.sv",
        RTL / "top" / "scn_mem_slice.sv",
        RTL / "top" / "scn_mem_isolator.sv",
        home / "scn_home_mem_fifo.sv",
        home / "scn_home_rows.sv",
        home / "scn_home_mem_write.sv",
        home / "scn_home_mem.sv",
        home / "scn_home_nc.sv",
        RTL / "check" / "scn_home_mem_checker.sv",
        RTL / "check" / "scn_home_nc_checker.sv",
        RTL / "check" / "scn_home_rows_checker.sv",
        HERE / "home_memory_tb.sv",
    ]


@pytest.mark.parametrize("name", TESTS)
def test_home_mem(name):
    check("home_memory_tb", sources(), "tb_home_mem", HERE, "home_mem", seed=1, testcase=[name])
