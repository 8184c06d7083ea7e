"""Tag pipe unit tests, cache and spm builds."""

from pathlib import Path

from dv.common.sim import check, rtl_files

TEST_DIR = Path(__file__).resolve().parent
SOURCES = rtl_files(
    "ecc/*.sv",
    "ram/*.sv",
    "ram/model/*.sv",
    "event/scn_queue_rule.sv",
    "miss/scn_miss_replace.sv",
    "bank/scn_tag_decode.sv",
    "bank/scn_scrubber.sv",
    "bank/scn_tag_pipe.sv",
    "check/scn_tag_pipe_checker.sv",
    "check/scn_queue_checker.sv",
    "check/scn_scrubber_checker.sv",
) + [TEST_DIR / "tag_pipe_tb.sv"]


def test_tag_pipe_cache():
    check("tag_pipe_tb", SOURCES, "tb_tag_pipe", TEST_DIR, "tag_pipe", seed=1)


def test_tag_pipe_spm():
    check(
        "tag_pipe_tb",
        SOURCES,
        "tb_tag_pipe",
        TEST_DIR,
        "tag_pipe_spm",
        seed=1,
        defines={"TAG_PIPE_SPM": 1},
        extra_env={"TAG_PIPE_SPM": "1"},
    )


# Walk ops at the layout size, where the tag's window bits sit two bits higher
LAYOUT_SETS = 128
LAYOUT_TESTS = ["walk_tag_error_at_line", "walk_tag_keeps_effects"]


def test_tag_pipe_layout_size():
    check(
        "tag_pipe_tb",
        SOURCES,
        "tb_tag_pipe",
        TEST_DIR,
        "tag_pipe_layout",
        seed=1,
        testcase=LAYOUT_TESTS,
        defines={"SCN_SETS": LAYOUT_SETS},
        extra_env={"SCN_SETS": str(LAYOUT_SETS)},
    )


def test_tag_pipe_spm_layout_size():
    check(
        "tag_pipe_tb",
        SOURCES,
        "tb_tag_pipe",
        TEST_DIR,
        "tag_pipe_spm_layout",
        seed=1,
        testcase=LAYOUT_TESTS,
        defines={"SCN_SETS": LAYOUT_SETS, "TAG_PIPE_SPM": 1},
        extra_env={"SCN_SETS": str(LAYOUT_SETS), "TAG_PIPE_SPM": "1"},
    )
