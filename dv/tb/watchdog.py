"""Cycle watchdog: a test that runs past its cycle budget fails."""

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time


class WatchdogExpired(AssertionError):
    pass


class Watchdog:
    """Counts clock periods with one timer, because a Python wake-up every cycle would halve the speed."""

    def __init__(self, period_ps, cycles, name="watchdog"):
        self.period_ps = period_ps
        self.limit = cycles
        self.name = name
        self.deadline = get_sim_time("ps") + cycles * period_ps
        self._task = cocotb.start_soon(self._run())

    def extend(self, cycles):
        self._task.cancel()
        self.limit += cycles
        self.deadline += cycles * self.period_ps
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        await Timer(max(self.deadline - get_sim_time("ps"), 1), unit="ps")
        raise WatchdogExpired(f"{self.name}: test still running after {self.limit} cycles")
