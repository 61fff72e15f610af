# =============================================================================
# sbq_top_build.py : top builds, test lists and known issues
# =============================================================================

import os
import re
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass

import pytest

import sbq_runner
from sbq_env import base_seed

FORCE_VLT = sbq_runner.TB / "sbq_top_force.vlt"
LONG = bool(os.environ.get("SBQ_LONG"))


class KnownIssue(AssertionError):
    """A known-issue test failed as its entry says."""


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


def test_outcomes(results):
    """Outcome of every cocotb test in a results file, by test name: True
    for a pass, False for a failure. Skipped tests are left out."""
    outcomes = {}
    if not results.is_file():
        return outcomes
    for case in ElementTree.parse(results).iter("testcase"):
        if case.find("skipped") is not None:
            continue
        failed = case.find("failure") is not None or \
            case.find("error") is not None
        outcomes[case.get("name")] = not failed
    return outcomes


def run_top(test_module, build, d_max, engines, tests, part=None):
    """Runs the cocotb tests of test_module named in tests on the top build
    of D_MAX d_max with engines engines, in the build folder of part.
    Returns the names of the tests that failed, and fails itself when any
    named test did not run."""
    # pytest test that runs the build, for the rerun line of a failure
    node = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    item = re.sub(r"[^\w.=-]+", "_", node.split("::")[-1] or test_module)
    build_name = sbq_runner.top_build(d_max, engines, part)
    results = sbq_runner.build_dir(build_name) / f"{item}.result.xml"
    if results.exists():
        results.unlink()

    # the control file goes first, because the runner takes the language
    # of the top level from the last source
    sources = [str(FORCE_VLT)] + sbq_runner.read_filelist("sbq.f")
    stop = None
    try:
        sbq_runner.run(
            "sbq_top", sources, test_module, build_name,
            parameters={"DMax": d_max, "NumEngines": engines},
            testcase=tests, seed=base_seed(1), results_xml=str(results),
            extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                       "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build,
                       "SBQ_RERUN": node})
    except SystemExit as error:
        stop = error

    # a name that matches no test runs nothing, which must not pass
    outcomes = test_outcomes(results)
    missing = [t for t in tests if t not in outcomes]
    assert not missing, (f"tests {missing} did not run on build {build} "
                         f"(simulator stop: {stop}), see {results}")
    return [t for t in tests if not outcomes[t]]


@dataclass
class TopBuild:
    """One top build of a test file: its configuration, its cocotb tests,
    and the tests that run without SBQ_LONG (all of them when ci is None,
    none when it is empty)."""
    d_max: int
    engines: int
    tests: list
    ci: list = None


class TopBuilds:
    """The top builds of one test file with its known issues.

    Each build runs in one pytest function, named after the file and the
    build, with every test of the build that is not a known issue. Each
    known issue runs alone in an item of the file's _known function, as a
    strict expected failure: the item fails when the test passes, so a
    fixed issue is noticed and its entry removed. Tests named in long run
    only with SBQ_LONG set (make top-long and make top-sweep)."""

    def __init__(self, module, builds, known=None, long=(), part=None):
        self.module = module
        self.builds = {name: TopBuild(*spec) for name, spec in builds.items()}
        self.known = dict(known or {})
        self.long = set(long)
        self.part = part
        listed = {t for b in self.builds.values() for t in b.tests}
        unknown = set(self.known) - listed
        assert not unknown, f"{module}: known issues of no build: {unknown}"

    def tests(self, name, known):
        build = self.builds[name]
        tests = build.tests
        if not LONG:
            ci = build.tests if build.ci is None else build.ci
            tests = [t for t in tests if t in ci and t not in self.long]
        return [t for t in tests if (t in self.known) == known]

    def run(self, name):
        build = self.builds[name]
        tests = self.tests(name, known=False)
        if not tests:
            pytest.skip("no tests on this build outside SBQ_LONG"
                        if not LONG else "every test is a known issue")
        failed = run_top(self.module, name, build.d_max, build.engines,
                         selected(tests), self.part)
        assert not failed, f"failed on build {name}: {failed}"

    def run_known(self, name, test):
        build = self.builds[name]
        if test not in self.tests(name, known=True):
            pytest.skip("long test outside SBQ_LONG")
        failed = run_top(self.module, name, build.d_max, build.engines,
                         selected([test]), self.part)
        if failed:
            raise KnownIssue(f"{test}: {self.known[test]}")

    def group(self, name):
        build = self.builds[name]
        return pytest.mark.xdist_group(
            sbq_runner.top_build(build.d_max, build.engines, self.part))

    def pytest_functions(self):
        """The pytest functions of the file: one per build, and one
        parametrized over the known issues when there are any."""
        functions = {}
        for name, build in self.builds.items():
            function = self._build_function(name)
            function.__name__ = f"{self.module}_{name}"
            function = self.group(name)(function)
            if build.ci == [] and not LONG:
                function = pytest.mark.skip(
                    reason="long build outside CI (SBQ_LONG)")(function)
            functions[function.__name__] = function

        known = [pytest.param(
            name, test, id=f"{name}-{test}",
            marks=[self.group(name), pytest.mark.xfail(
                strict=True, raises=KnownIssue, reason=self.known[test])])
            for name, build in self.builds.items()
            for test in build.tests if test in self.known]
        if known:
            def known_function(build, test):
                self.run_known(build, test)
            known_function.__name__ = f"{self.module}_known"
            functions[known_function.__name__] = pytest.mark.parametrize(
                "build,test", known)(known_function)
        return functions

    def _build_function(self, name):
        def function():
            self.run(name)
        return function
