"""Data bank unit tests, cache and spm builds."""

from pathlib import Path

from dv.common.sim import check, rtl_files

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files(
    "ecc/*.sv",
    "ram/*.sv",
    "ram/model/*.sv",
    "bank/scn_row_decode.sv",
    "bank/scn_row_encode.sv",
    "bank/scn_bank_fifo.sv",
    "bank/scn_data_bank.sv",
    "check/scn_data_bank_checker.sv",
) + [HERE / "data_bank_tb.sv"]


def test_data_bank():
    check("data_bank_tb", SOURCES, "tb_data_bank", HERE, "data_bank", seed=1)


def test_data_bank_spm():
    # Every spm test waits out the zero walk of 1024 rows, so the spm build runs the tests that differ.
    check(
        "data_bank_tb",
        SOURCES,
        "tb_data_bank",
        HERE,
        "data_bank_spm",
        seed=1,
        defines={"TB_SPM": 1},
        testcase=["test_zero_walk", "test_first_cycle_after_reset"],
    )
