"""Region table unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


def test_art():
    sources = rtl_files(
        "ram/scn_ram_1r1w.sv", "ram/model/fakeregfile_64x64.sv", "art/*.sv", "check/scn_art_checker.sv"
    ) + [HERE / "art_tb.sv"]
    check("art_tb", sources, "tb_art", HERE, "art", seed=1)
