import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
MODEL = str(DV / "model")
if MODEL not in sys.path:
    sys.path.insert(0, MODEL)

# Folders whose test modules build a simulator under a file lock, so that their
# cases can run on any pytest-xdist worker.
SHARED_BUILDS = [DV / "tests"]


def pytest_collection_modifyitems(config, items):
    """Groups and orders the tests for pytest-xdist's loadgroup scheduling.

    A unit testbench builds into a folder of its own without a lock, so all of
    its cases stay on one worker. Top-level and model cases are spread one by
    one. Simulations go out first and the short model tests fill in at the
    end, to shorten the tail of the run.
    """
    def shared(item):
        return any(folder in item.path.parents for folder in SHARED_BUILDS)

    def simulated(item):
        return "model" not in item.path.relative_to(DV).parts[:1]

    for item in items:
        if simulated(item) and not shared(item):
            item.add_marker(pytest.mark.xdist_group(item.path.relative_to(DV).as_posix()))
    items.sort(key=lambda item: not simulated(item))
