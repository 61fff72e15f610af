# =============================================================================
# conftest.py : one xdist group per test file unless a build is shared
# =============================================================================

import pytest


# Tests of one file share their bench builds, so they stay on one worker.
# Top-level tests carry the name of their top build as their group instead,
# which keeps every file that uses one build on one worker.
@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(items):
    for item in items:
        if item.get_closest_marker("xdist_group") is None:
            item.add_marker(pytest.mark.xdist_group(item.path.name))
