import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
MODEL = str(DV / "model")
if MODEL not in sys.path:
    sys.path.insert(0, MODEL)


def pytest_collection_modifyitems(config, items):
    """Runs the simulations first and the short model tests at the end, to shorten the tail of the run.

    Every test module stays on one pytest-xdist worker (--dist loadfile), because a
    unit testbench builds into a folder of its own without a lock. The xdist_group
    marks of --dist loadgroup would spread the top-level cases further, but
    pytest-xdist 3.8 under pytest 9.2 ignores them here.
    """
    def simulated(item):
        return "model" not in item.path.relative_to(DV).parts[:1]

    items.sort(key=lambda item: not simulated(item))
