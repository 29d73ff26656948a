"""Wait helper of both top-level environments, counted against the clock."""

import pytest

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import build
from dl_env import CLOCK_PS, DlEnv
from ul_env import UlEnv

BUILD = "tb_cycles"
MODULE = __name__.rsplit(".", 1)[-1]

# the top each case is built on, for the scheduling in dv/conftest.py
CASE_TOPS = {
    "dl_cycles": "lmt_dl",
    "ul_cycles": "lmt_ul",
}

COUNTS = list(range(1, 13)) + [100]

# where in the clock period cycles() is called, after a rising edge
PHASES = {
    "at a rising edge": 0,
    "1 ps after a rising edge": 1,
    "a quarter period after a rising edge": CLOCK_PS // 4,
    "at a falling edge": None,
    "1 ps after a falling edge": CLOCK_PS // 2 + 1,
    "three quarters of a period after a rising edge": 3 * CLOCK_PS // 4,
    "1 ps before a rising edge": CLOCK_PS - 1,
}


async def record_edges(clock, times):
    while True:
        await RisingEdge(clock)
        times.append(int(get_sim_time("ps")))


async def check_cycles(env):
    """Calls env.cycles(count) at every phase and counts the rising edges it took."""
    edges = []
    cocotb.start_soon(record_edges(env.clock, edges))
    await env.reset()

    failures = []
    for phase, offset in PHASES.items():
        for count in COUNTS:
            await RisingEdge(env.clock)
            if offset is None:
                await FallingEdge(env.clock)
            elif offset:
                await Timer(offset, unit="ps")
            start = int(get_sim_time("ps"))
            await env.cycles(count)
            end = int(get_sim_time("ps"))

            # the recorder sees the last edge by the end of the time step
            await ReadOnly()
            taken = [time for time in edges if start < time <= end]
            if len(taken) != count or taken[-1] != end:
                at_edge = "at" if taken and taken[-1] == end else "not at"
                failures.append(f"cycles({count}) called {phase} (t = {start} ps) returned after {len(taken)} "
                                f"rising edges, {at_edge} an edge (t = {end} ps)")

    cocotb.log.info(f"cycles: {len(PHASES) * len(COUNTS) - len(failures)} of {len(PHASES) * len(COUNTS)} waits exact")
    assert not failures, f"{len(failures)} waits not exact:\n" + "\n".join(failures)


@cocotb.test()
async def dl_cycles(dut):
    await check_cycles(DlEnv(dut, trace=False))


@cocotb.test()
async def ul_cycles(dut):
    await check_cycles(UlEnv(dut, trace=False))


@pytest.mark.parametrize("case", CASE_TOPS)
def test_tb_cycles(case):
    top = CASE_TOPS[case]
    build.run(build.build(top, BUILD), top, BUILD, MODULE, case)
