from pathlib import Path

import pytest

from dv.common.sim import check

HERE = Path(__file__).resolve().parent


def cases(names, known_issues):
    """Test names, those with a known issue marked as expected failures with its reason."""
    return [
        pytest.param(name, marks=pytest.mark.xfail(reason=known_issues[name], strict=False))
        if name in known_issues
        else name
        for name in names
    ]


def run_top(toplevel, sources, module, build_name, sets, release, tests, seed):
    """One simulation of the named cocotb tests on a top, with the model told the size and the release."""
    check(
        toplevel,
        sources,
        module,
        HERE,
        build_name,
        seed=seed,
        testcase=tests,
        defines={"SCN_SETS": sets},
        extra_env={"SCN_SEED": str(seed), "SCN_SETS": str(sets), "SCN_RELEASE": release},
    )
