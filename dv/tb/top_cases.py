"""Pytest side of a top-level test module: its cases as parameters and one run of a case."""

import pytest

import build
from core_trace import print_report


def marked(cases, xfail):
    """The cases as pytest parameters, each one named in xfail a strict expected failure with its reason."""
    return [pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=xfail[case])) if case in xfail else case
            for case in cases]


def run_case(runner, top, name, module, case):
    """Runs one cocotb case of module in build/<name>, and prints its trace report whether it passed or not."""
    try:
        build.run(runner, top, name, module, case)
    finally:
        print_report(name, case)
