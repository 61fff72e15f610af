# =============================================================================
# conftest.py : xdist groups and the order in which items start
# =============================================================================

import pytest

# Cocotb tests that run for minutes on the coverage builds, started before
# the others so that the run does not end on one of them
SLOW_TESTS = {}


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


# Tests of one file share their bench builds, so they stay on one worker.
# Top-level items take a file lock for the compile of their build and run
# in folders of their own, so each is free to go to any worker.
#
# Items start in this order (make runs xdist without its reordering): the
# first item of each top build, largest build first, so that the top builds
# compile side by side, then the unit benches, then the other top-level
# items, slowest first. A worker that takes an item of a build that another
# worker is still compiling waits on the lock.
@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(items):
    for item in items:
        if shared(item) is None and \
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
    items[:] = first + units + rest
