# =============================================================================
# sbq_top_build.py : runs a test list on one top build
# =============================================================================

import os

import pytest
from cocotb_tools.runner import get_results

import sbq_runner
from sbq_env import base_seed

FORCE_VLT = sbq_runner.TB / "sbq_top_force.vlt"


def selected(tests):
    """The tests of a build named in SBQ_TESTCASE, by full name or, for a
    parametrized test, by its base name. The build is skipped when it runs
    none of them."""
    wanted = os.environ.get("SBQ_TESTCASE")
    if not wanted:
        return list(tests)
    names = wanted.split(",")
    tests = [t for t in tests if t in names or t.split("/")[0] in names]
    if not tests:
        pytest.skip(f"none of {wanted} runs on this build")
    return tests


def run_top(test_module, build, d_max, engines, tests, part=None):
    """Runs the cocotb tests of test_module named in tests on the top build
    of D_MAX d_max with engines engines, in the build folder of part."""
    tests = selected(tests)

    # pytest test that runs the build, for the rerun line of a failure
    node = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]

    # the control file goes first, because the runner takes the language
    # of the top level from the last source
    sources = [str(FORCE_VLT)] + sbq_runner.read_filelist("sbq.f")
    results = sbq_runner.run(
        "sbq_top", sources, test_module,
        sbq_runner.top_build(d_max, engines, part),
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=tests, seed=base_seed(1),
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                   "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build,
                   "SBQ_RERUN": node})

    # a name that matches no test runs nothing, which must not pass
    ran, _ = get_results(results)
    assert ran == len(tests), \
        f"{ran} of the {len(tests)} tests {tests} ran on build {build}"
