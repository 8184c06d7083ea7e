"""Network output unit test."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent


SOURCES = ["ram/scn_ram_1r1w.sv", "ram/model/*.sv", "art/scn_epoch_count.sv", "ni/scn_ni_out*.sv",
           "check/scn_ni_out_checker.sv", "check/scn_ni_out_dma_checker.sv", "check/scn_epoch_count_checker.sv"]


def test_ni_out():
    sources = rtl_files(*SOURCES)
    check("ni_out_tb", sources + [HERE / "ni_out_tb.sv"], "tb_ni_out", HERE, "ni_out", seed=1)


def test_ni_out_dma():
    sources = rtl_files(*SOURCES)
    check("ni_out_tb", sources + [HERE / "ni_out_tb.sv"], "tb_ni_out_dma", HERE, "ni_out", seed=1)


def test_ni_out_spm():
    sources = rtl_files(*SOURCES)
    check("ni_out_tb", sources + [HERE / "ni_out_tb.sv"], "tb_ni_out_spm", HERE, "ni_out_spm", seed=1,
          defines={"SCN_SPM_BUILD": 1})
