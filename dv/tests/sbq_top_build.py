# =============================================================================
# sbq_top_build.py : top builds, test lists and known issues
# =============================================================================

import os
import re
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass
from pathlib import Path

import pytest

import sbq_runner
from sbq_env import base_seed

FORCE_VLT = sbq_runner.TB / "sbq_top_force.vlt"
LONG = bool(os.environ.get("SBQ_LONG"))

# make top-long leaves out the builds that only make top-sweep and make
# soak-top run (an empty ci list)
TOP_LONG = bool(os.environ.get("SBQ_TOP_LONG"))


def top_sources():
    """Sources of the top. The control file goes first, because the runner
    takes the language of the top level from the last source."""
    return [str(FORCE_VLT)] + sbq_runner.read_filelist("sbq.f")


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


def cocotb_outcomes(results):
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


# Verilator 5.052 applies $assertoff to the whole model whatever scope it
# names, so a test that holds a fault in one engine runs with a high error
# limit instead, and only the assertions of that engine may fail.
ERROR_LIMIT = "+verilator+error+limit+1000000"
ASSERT_FAILED = re.compile(r"Assertion failed in (\S+)")

# The simulator's C output is block-buffered into the log, where a flush can
# cut an assertion message that the test's own log lines then split. A
# faulted run therefore line-buffers it through coreutils' stdbuf library.
STDBUF_LIBS = ("/usr/libexec/coreutils/libstdbuf.so",
               "/usr/lib/coreutils/libstdbuf.so",
               "/usr/local/libexec/coreutils/libstdbuf.so")


def line_buffered_env():
    """Environment that line-buffers the simulator's C output."""
    for path in STDBUF_LIBS:
        if Path(path).exists():
            return {"LD_PRELOAD": path, "_STDBUF_O": "L", "_STDBUF_E": "L"}
    raise RuntimeError("coreutils' libstdbuf.so not found, so the log of a "
                       "faulted run cannot be parsed reliably")


def run_top(test_module, build, d_max, engines, tests, faulted=None):
    """Runs the cocotb tests of test_module named in tests on the top build
    of D_MAX d_max with engines engines. Returns the names of the tests
    that failed, and fails itself when any named test did not run.

    Every top-level file runs on the one compiled model of a configuration,
    each pytest item in a test folder of its own below the build folder,
    so items of one build can run side by side on several workers. With
    faulted, the index of an engine that holds a fault, assertion failures
    of that engine do not stop the run, and any other one fails it."""
    # pytest test that runs the build, for the rerun line of a failure
    node = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    item = re.sub(r"[^\w.=-]+", "_", node.split("::")[-1] or test_module)
    build_name = sbq_runner.top_build(d_max, engines)
    folder = sbq_runner.build_dir(build_name) / "runs" / item
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    if results.exists():
        results.unlink()

    log = folder / "sim.log"
    stop = None
    try:
        sbq_runner.run(
            "sbq_top", top_sources(), test_module, build_name,
            parameters={"DMax": d_max, "NumEngines": engines},
            testcase=tests, seed=base_seed(1), test_dir=folder,
            results_xml=str(results),
            plusargs=[ERROR_LIMIT] if faulted is not None else [],
            log_file=str(log) if faulted is not None else None,
            extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                       "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build,
                       "SBQ_RERUN": node,
                       **(line_buffered_env() if faulted is not None
                          else {})})
    except SystemExit as error:
        stop = error
    except RuntimeError as error:
        # the held engine's assertions leave an error count behind, and an
        # assertion of the design stops the simulation in the test that
        # hit it, which the results file then shows as failed
        stop = error

    # a name that matches no test runs nothing, which must not pass
    outcomes = cocotb_outcomes(results)
    missing = [t for t in tests if t not in outcomes]
    assert not missing, (f"tests {missing} did not run on build {build} "
                         f"(simulator stop: {stop}), see {results}")
    if faulted is not None:
        scopes = ASSERT_FAILED.findall(log.read_text(errors="replace"))
        others = [sc for sc in scopes if f"g_engine[{faulted}]" not in sc]
        assert not others, f"assertion outside engine {faulted}: {others[0]}"
    failed = [t for t in tests if not outcomes[t]]
    if stop is not None and faulted is None and not failed:
        raise RuntimeError(f"simulator stop with every test passed on build "
                           f"{build}: {stop}")
    return failed


@dataclass
class TopBuild:
    """One top build of a test file: its configuration, its cocotb tests,
    and the tests that run without SBQ_LONG (all of them when ci is None,
    none when it is empty, and then none in make top-long either). A tuple
    in tests names tests that must run in one simulation, because a later
    one reads what an earlier one saw."""
    d_max: int
    engines: int
    tests: list
    ci: list = None
    faulted: dict = None

    def __post_init__(self):
        self.together = {}
        names = []
        for entry in self.tests:
            if isinstance(entry, tuple):
                self.together.update((test, entry[0]) for test in entry)
                names += entry
            else:
                names.append(entry)
        self.tests = names


class TopBuilds:
    """The top builds of one test file with its known issues.

    Each build has one pytest function, named after the file and the build,
    with one item per cocotb test (the cases of a parametrized test
    together), so that the tests of a build run side by side on several
    workers. Each known issue runs alone in an item of its own as a strict
    expected failure: the item fails when the test passes, so a fixed issue
    is noticed and its entry removed. Tests named in long, and those of a
    build left out of its ci list, run only with SBQ_LONG set."""

    def __init__(self, module, builds, known=None, long=()):
        self.module = module
        self.builds = {name: TopBuild(*spec) for name, spec in builds.items()}
        self.known = dict(known or {})
        self.long = set(long)
        listed = {t for b in self.builds.values() for t in b.tests}
        unknown = set(self.known) - listed
        assert not unknown, f"{module}: known issues of no build: {unknown}"

    def in_run(self, build, test):
        """Whether test runs in this run (CI, or SBQ_LONG)."""
        if LONG and TOP_LONG:
            return build.ci != []
        if LONG:
            return True
        ci = build.tests if build.ci is None else build.ci
        return test in ci and test not in self.long

    def run(self, name, tests):
        build = self.builds[name]
        tests = [t for t in tests if self.in_run(build, t)]
        engines = {(build.faulted or {}).get(t) for t in tests}
        faulted = engines.pop() if len(engines) == 1 else None
        failed = run_top(self.module, name, build.d_max, build.engines,
                         selected(tests), faulted=faulted)
        known = [t for t in failed if t in self.known]
        assert len(known) == len(failed), f"failed on build {name}: {failed}"
        if known:
            raise KnownIssue("; ".join(f"{t}: {self.known[t]}"
                                       for t in known))

    def params(self, name):
        """One pytest parameter per cocotb test of a build, with the cases
        of a parametrized test together and every known issue alone."""
        build = self.builds[name]
        units = {}
        for test in build.tests:
            key = build.together.get(test) or (
                test if test in self.known else test.split("/")[0])
            units.setdefault(key, []).append(test)
        params = []
        for key, tests in units.items():
            marks = [pytest.mark.shared_build(
                build=sbq_runner.top_build(build.d_max, build.engines),
                d_max=build.d_max, tests=tests)]
            if not any(self.in_run(build, t) for t in tests):
                marks.append(pytest.mark.skip(
                    reason="long test outside CI (SBQ_LONG)"))
            if key in self.known:
                marks.append(pytest.mark.xfail(
                    strict=True, raises=KnownIssue, reason=self.known[key]))
            params.append(pytest.param(tests, id=key, marks=marks))
        return params

    def pytest_functions(self):
        """The pytest functions of the file, one per build."""
        functions = {}
        for name in self.builds:
            function = self._build_function(name)
            function.__name__ = f"{self.module}_{name}"
            functions[function.__name__] = pytest.mark.parametrize(
                "tests", self.params(name))(function)
        return functions

    def _build_function(self, name):
        def function(tests):
            self.run(name, tests)
        return function
