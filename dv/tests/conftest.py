# =============================================================================
# conftest.py : xdist groups and the order in which items start
# =============================================================================

import pytest

# Cocotb tests that run for a minute or more on a coverage build, with
# their seconds at the largest build that runs them, measured with pytest
# --durations on two workers of a shared machine. They start before the
# unit benches so that the run does not end on one of them. The abort and
# release-table sweeps are scaled by the share of their cases that CI
# keeps, and the random mix, at half its length, runs for under a minute.
SLOW_TESTS = {
    "test_latency_extremes":       600,
    "test_budget_extremes":        100,
    "test_abort_every_state":      220,
    "test_stuck_grow":              95,
    "test_duplicated_share":        90,
    "test_stuck_grow_rare":         90,
    "test_stuck_peel":              85,
    "test_stuck_fuse":              85,
    "test_retire_sweep":            80,
    "test_release_table_full":      75,
    "test_retire_meets_deadline":   60,
}


# Unit bench files whose items each use one build with fixed options and
# write only files named after the item, so that they may run side by side
SPREAD_FILES = {"test_engine.py", "test_engine_circuit.py"}


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "shared_build(build, d_max, tests): top-level item that "
        "runs on a compiled model shared by every worker")


def shared(item):
    return item.get_closest_marker("shared_build")


def slowness(item):
    mark = shared(item)
    tests = mark.kwargs["tests"]
    return (max(SLOW_TESTS.get(t.split("/")[0], 0) for t in tests),
            mark.kwargs["d_max"])


# Tests of one file share their bench builds, so they stay on one worker,
# except those of SPREAD_FILES. Every compile takes a file lock in its
# build folder. Top-level items run in folders of their own, so each is
# free to go to any worker.
#
# Items start in this order (make runs xdist without its reordering): the
# slowest item of each top build, largest build first, so that the top
# builds compile side by side, then the other slow top-level items, the
# unit benches and the rest of the top-level items. A worker that takes an
# item of a build that another worker is still compiling waits on the lock.
@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(items):
    for item in items:
        if shared(item) is None and item.path.name not in SPREAD_FILES and \
                item.get_closest_marker("xdist_group") is None:
            item.add_marker(pytest.mark.xdist_group(item.path.name))

    tops = sorted((i for i in items if shared(i)), key=slowness, reverse=True)
    leaders = {}
    for item in tops:
        if item.get_closest_marker("skip") is None:
            leaders.setdefault(shared(item).kwargs["build"], item)
    first = sorted(leaders.values(), key=lambda i: shared(i).kwargs["d_max"],
                   reverse=True)
    units = [i for i in items if shared(i) is None]
    rest = [i for i in tops if i not in first]
    slow = [i for i in rest if slowness(i)[0]]
    items[:] = first + slow + units + [i for i in rest if i not in slow]
