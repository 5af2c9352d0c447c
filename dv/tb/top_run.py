"""Build and run the top-level cocotb tests on the 8-port and 32-port builds.

Every top-level test runs from random initial state: the build uses --x-initial unique and the run
passes +verilator+rand+reset+2 with a fixed +verilator+seed."""

from pathlib import Path

import pytest

from tb.runner import run

FILELISTS = ["rtl/chx.f", "rtl/chx_checkers.f"]
BUILDS = (8, 32)
DEFAULT_VERILATOR_SEED = 1


def toplevel(nports):
    """Top module of a build."""
    return f"chx_top_{nports}p"


def cases(testcases, long_cases=(), known_issues=None):
    """pytest parameters (nports, testcase) for every build; pairs in `long_cases` carry the `long` mark,
    which keeps them out of the CI test target. `known_issues` maps a pair, or a testcase name for every
    build, to the reason it fails today: such a test still runs and reports, and does not fail CI."""
    known_issues = known_issues or {}

    def marks(nports, testcase):
        chosen = []
        if (nports, testcase) in long_cases:
            chosen.append(pytest.mark.long)
        reason = known_issues.get((nports, testcase), known_issues.get(testcase))
        if reason:
            chosen.append(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))
        return chosen

    return [
        pytest.param(nports, testcase, marks=marks(nports, testcase))
        for nports in BUILDS
        for testcase in testcases
    ]


def run_top(test_file, nports, testcase, seed=1, verilator_seed=DEFAULT_VERILATOR_SEED, extra_env=None):
    """Run cocotb test `testcase` of `test_file` on the `nports` build; the simulator is shared per build."""
    test_file = Path(test_file)
    name = f"top_{test_file.stem}_{nports}p_{testcase}_s{verilator_seed}"
    env = {"CHX_TEST_SEED": str(seed)}
    env.update(extra_env or {})
    return run(
        name=name,
        toplevel=toplevel(nports),
        filelists=FILELISTS,
        test_module=test_file.stem,
        module_dir=test_file.parent,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{verilator_seed}"],
        extra_env=env,
        seed=seed,
        build_name=f"top_{toplevel(nports)}",
    )
