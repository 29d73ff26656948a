"""Top-level test setup: import paths and one Verilator build per test module."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv" / "tb", ROOT / "dv" / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import build  # noqa: E402


@pytest.fixture(scope="module")
def top_runner(request):
    """Builds the module's TOP into build/<BUILD> once for all of its tests."""
    module = request.module
    return build.build(module.TOP, module.BUILD, parameters=getattr(module, "PARAMETERS", None))
