"""Clock, register access and register checks shared by the environments of both tops."""

import os
from pathlib import Path

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from axil import OKAY
from core_trace import top_cores
from power_on import clock_cycles
from regs import REGS

CLOCK_PS = 15625
VERSION = REGS.LMT_VERSION_VALUE


def run_dir():
    """Folder of the running test module's logs and reports, which is that of the module whose build it runs."""
    return Path(os.environ.get("LMT_RUN_DIR", "."))


def top_parameters():
    """Parameters of the build under test by name, as build.run passes them; empty for a default build."""
    text = os.environ.get("LMT_TOP_PARAMETERS", "")
    pairs = (item.partition("=") for item in text.split(",") if item)
    return {name: int(value) if value.lstrip("-").isdigit() else value for name, _, value in pairs}


class ScoreboardError(AssertionError):
    pass


class TopEnv:
    """Base of DlEnv and UlEnv, which set dut, clock and axil and score through _error."""

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    async def cycles(self, count):
        await clock_cycles(self.clock, CLOCK_PS, count)

    # registers
    async def write(self, offset, value, **options):
        return await self.axil.write(offset, value, **options)

    async def read(self, offset, **options):
        return await self.axil.read(offset, **options)

    async def read_value(self, offset):
        value, response = await self.axil.read(offset)
        if response != OKAY:
            raise ScoreboardError(f"read of {offset:#05x} answered {response}")
        return value

    async def write_ok(self, offset, value):
        response = await self.axil.write(offset, value)
        if response != OKAY:
            raise ScoreboardError(f"write of {value:#x} to {offset:#05x} answered {response}")

    async def error_bits(self, clear=True):
        value = await self.read_value(REGS.LMT_ERR)
        if clear and value:
            await self.write_ok(REGS.LMT_ERR, value)
        return value

    async def expect_error_bits(self, want, context=""):
        """Reads and clears ERR, which must equal want."""
        errors = await self.error_bits()
        if errors != want:
            raise ScoreboardError(f"ERR {errors:#x}, expected {want:#x}{context}")

    # register traffic beside running work
    async def read_constant(self, generator, constants):
        """Reads one register of constants (name: value), drawn by generator, and scores its value."""
        name = list(constants)[int(generator.integers(len(constants)))]
        data, response = await self.read(getattr(REGS, name))
        if (data, response) != (constants[name], OKAY):
            self._error(f"{name} read {data:#x} ({response}) during decoding")

    async def read_any(self, generator, offsets):
        """Reads one of offsets, drawn by generator, which must answer OKAY; returns the offset and the data."""
        offset = offsets[int(generator.integers(len(offsets)))]
        data, response = await self.read(offset)
        if response != OKAY:
            self._error(f"read of {offset:#05x} answered {response} during decoding")
        return offset, data


async def expect_read(env, offset, value, mask=0xFFFFFFFF, what=""):
    data, response = await env.read(offset)
    assert response == OKAY, f"read {offset:#05x} {what}: response {response}"
    assert (data ^ value) & mask == 0, f"read {offset:#05x} {what}: got {data:#010x}, expected {value:#010x}"
    return data


async def handshake_cycles(env, accepted):
    """Appends the cycle of every transfer on a register channel to accepted[channel] (aw, w or ar)."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        for name in accepted:
            if int(getattr(dut, f"s_axil_{name}valid").value) and int(getattr(dut, f"s_axil_{name}ready").value):
                accepted[name].append(env.cycle)


async def wait_edge_where(dut, condition, what, timeout=60_000):
    """Returns in the cycle after one whose updated state met condition, at its falling edge, so that a reset
    started there is seen at the next rising edge and the busy state at the one before."""
    for _ in range(timeout):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if condition():
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            return
    raise AssertionError(f"{what} not seen within {timeout} cycles")


async def reset_in_busy_state(env, condition, what):
    """Resets the block in the cycle after condition held, and reads STATUS in the first cycle after reset."""
    await wait_edge_where(env.dut, condition, what)
    await env.reset(settle=False)
    data, response = await env.read(REGS.LMT_STATUS, delay=0)
    assert (data, response) == (0, OKAY), f"STATUS after a reset in the busy {what}: {data:#x}, {response}"


def core_busy_conditions(core):
    """(unit, busy) for every unit of the decoder core, read after the clock edge."""
    return [
        ("code construction", lambda: int(core.u_code_ctor.state_q.value) != 0),
        ("rate recovery", lambda: int(core.rr_ch_wr_en.value) != 0),
        ("tree sequencer", lambda: int(core.u_tree_seq.run_state_q.value) != 0),
        ("datapath", lambda: int(core.seq_dp_step_valid_s1.value) == 1),
        ("PM unit", lambda: int(core.u_pm_unit.running_q.value) == 1),
        ("CRC unit", lambda: int(core.u_crc_unit.state_q.value) != 0),
        ("result writer", lambda: int(core.u_result_writer.state_q.value) != 0),
    ]


def cores_busy_conditions(dut):
    """core_busy_conditions of every core of the top, named by their core when there are two."""
    cores = top_cores(dut)
    if len(cores) == 1:
        return core_busy_conditions(cores[0])
    return [(f"core {index} {what}", condition) for index, core in enumerate(cores)
            for what, condition in core_busy_conditions(core)]
