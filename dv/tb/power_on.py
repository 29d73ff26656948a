"""Clock, power-on reset and cycle waits of a top-level testbench."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge, Timer


async def _power_on(dut, period_ps, done):
    await Timer(1, unit="ps")
    dut.rst_n.value = 0
    # clk keeps its initial value until rst_n is low, so that a falling edge from a high
    # initial value is not taken by the monitors for a cycle out of reset
    await Timer(1, unit="ps")
    cocotb.start_soon(Clock(dut.clk, period_ps, unit="ps", period_high=period_ps // 2).start(start_high=False))
    done.set()


def start_clock_and_reset(dut, period_ps):
    """Drives rst_n high at time 0 and low from 1 ps, then starts clk low at 2 ps.

    Verilator runs an asynchronous reset only at an edge of the reset net, where a 4-state simulator
    also sees one as the net leaves X. rst_n therefore rises at time 0 and falls 1 ps later, as a
    power-on reset would be seen, and the first rising edge of clk comes half a period later. The
    returned event is set once the clock runs. The environment's reset() waits for it, because a
    write of rst_n at time 0 would take the place of the rising edge.
    """
    done = Event()
    dut.rst_n.value = 1
    if cocotb.SIM_NAME.lower().startswith("verilator"):
        # The reset synchronizer can start asserted in the random initial state, and then rst_n falling
        # gives the synchronized reset no edge, so every register would keep its random value up to the
        # first clock edge. We start its stages deasserted, which is also a legal power-on state.
        stages = dut.u_reset_sync.sync_q
        stages.value = (1 << len(stages)) - 1
    cocotb.start_soon(_power_on(dut, period_ps, done))
    return done


async def clock_cycles(clock, period_ps, count):
    """Waits count rising edges of clock, from any point in the period.

    A long wait takes one timer instead of a wake-up per edge. It starts at the first edge and ends half a
    period before the last one, so it never ends on an edge, where the order of the timer and the clock
    within the time step would decide the count.
    """
    if count <= 4:
        for _ in range(count):
            await RisingEdge(clock)
        return
    await RisingEdge(clock)
    await Timer((count - 1) * period_ps - period_ps // 2, unit="ps")
    await RisingEdge(clock)
