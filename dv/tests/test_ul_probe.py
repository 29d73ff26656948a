"""lmt_ul top level: short probes of interface promises that the other modules leave unchecked."""

from collections import namedtuple

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from lmt_model import uplink

import ul_env
from axi4_mem import DECERR, DESCRIPTOR_ID, LLR_ID, SLVERR
from axil import OKAY, AxilManager
from axil import SLVERR as AXIL_SLVERR
from regs import REGS
from top_cases import marked, run_case
from top_env import expect_read
from ul_env import MemoryTiming, UlEnv, make_job, wait_status

TOP = "lmt_ul"
BUILD = "tb_ul_probe"
MODULE = __name__.rsplit(".", 1)[-1]

CAUSE_DESCRIPTOR = 1
CAUSE_RESULT = 2
CAUSE_STATUS = 3
RING_SIZE_MAX = 0xFFFF
HOLD_CYCLES = 600
DRAIN_JOBS_MAX = 9

RESET_VALUES = {
    "LMT_STATUS": 0,
    "LMT_ERR": 0,
    "LMT_IRQ_STATUS": 0,
    "LMT_IRQ_ENABLE": 0,
    "LMT_UL_CTRL": 0,
    "LMT_UL_RING_BASE": 0,
    "LMT_UL_RING_SIZE": 0,
    "LMT_UL_PROD_IDX": 0,
    "LMT_UL_CONS_IDX": 0,
}


class ProtManager(AxilManager):
    """AXI4-Lite manager that drives awprot and arprot with a value of its own."""

    prot = 0b111

    async def _handshake(self, valid, ready, fields, delay):
        fields = {name: self.prot if name in ("awprot", "arprot") else value for name, value in fields.items()}
        return await super()._handshake(valid, ready, fields, delay)


def short_jobs(generator, count, e_range=(150, 600)):
    return ul_env.short_jobs(generator, count, e_range)


async def wait_halt_drained(env, cause, index):
    status = await wait_status(env, lambda status: status["halted"] and not status["busy"], "drained halt")
    assert (status["cause"], status["index"]) == (cause, index), f"STATUS {status['raw']:#010x}"
    return status


async def first_handshakes(dut, edges):
    """Edge after rst_n rose, counted from 1, at which each register channel first took a transfer."""
    taken = {}
    for edge in range(1, edges + 1):
        await RisingEdge(dut.clk)
        for name in ("aw", "w", "ar"):
            if name not in taken and int(getattr(dut, f"s_axil_{name}valid").value) \
                    and int(getattr(dut, f"s_axil_{name}ready").value):
                taken[name] = edge
    return taken


class StallMeter:
    """Cycles in which the block had a transfer waiting on one manager channel while the memory held it off."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def waiting(self, channel):
        dut, memory = self.dut, self.env.memory
        if channel in ("ar", "aw", "w"):
            valid, ready = getattr(dut, f"m_axi_{channel}valid"), getattr(dut, f"m_axi_{channel}ready")
            return int(valid.value) and not int(ready.value)
        if channel == "r":
            return bool(memory.reads) and not int(dut.m_axi_rvalid.value)
        return bool(memory.write_responses) and not int(dut.m_axi_bvalid.value)

    async def hold(self, channel, cycles, lead=1500):
        """Waits up to lead cycles for a transfer to wait on channel, then counts its waiting cycles."""
        for _ in range(lead):
            await RisingEdge(self.dut.clk)
            if self.waiting(channel):
                break
        count = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            count += bool(self.waiting(channel))
        return count


# register port
@cocotb.test()
async def register_port_after_reset(dut):
    """A read and a write presented as rst_n rises are taken on the fourth rising edge at the earliest and
    complete; the two low address bits and awprot and arprot change nothing."""
    env = UlEnv(dut, seed=70, watchdog_cycles=40_000, trace=False)
    await env.reset()
    env.axil = ProtManager(dut, env.clock, seed=70)
    for round_index in range(2):
        await env.write_ok(REGS.LMT_UL_RING_SIZE, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await env.cycles(2 + round_index)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        watcher = cocotb.start_soon(first_handshakes(dut, 16))
        read = cocotb.start_soon(env.axil.read(REGS.LMT_UL_RING_SIZE, delay=0))
        write = cocotb.start_soon(env.axil.write(REGS.LMT_UL_RING_BASE, 0x4000, delay=0))
        taken = await watcher
        assert set(taken) == {"aw", "w", "ar"}, f"round {round_index}: transfers taken {taken}"
        for name, edge in taken.items():
            assert edge >= 4, f"round {round_index}: {name} taken at edge {edge} after rst_n rose"
        data, response = await read
        assert (data, response) == (0, OKAY), f"round {round_index}: RING_SIZE read {data:#x} {response} after reset"
        assert await write == OKAY
        await expect_read(env, REGS.LMT_UL_RING_BASE, 0x4000, what="written in the first cycle")

    await expect_read(env, REGS.LMT_ID | 1, REGS.LMT_ID_UL, what="ID at offset + 1")
    assert await env.write(REGS.LMT_UL_RING_SIZE | 2, 0x0123) == OKAY
    await expect_read(env, REGS.LMT_UL_RING_SIZE | 3, 0x0123, 0xFFFF, "RING_SIZE at offsets + 2 and + 3")
    assert await env.write(REGS.LMT_UL_PROD_IDX | 1, 0x0123) == AXIL_SLVERR
    data, response = await env.read(0x030 | 3)
    assert (data, response) == (0, AXIL_SLVERR), f"read of unmapped 0x033: {data:#x} {response}"
    await expect_read(env, REGS.LMT_ERR | 2, REGS.LMT_UL_ERR_UNMAPPED | REGS.LMT_UL_ERR_REG_BUSY, what="ERR")
    assert await env.write(REGS.LMT_ERR | 3, REGS.LMT_UL_ERR_UNMAPPED | REGS.LMT_UL_ERR_REG_BUSY) == OKAY
    await expect_read(env, REGS.LMT_ERR, 0, what="ERR after W1C at offset + 3")
    env.check()


# ring registers
@cocotb.test()
async def ring_base_low_bits_ignored(dut):
    """RING_BASE written with bits [4:0] set reads them as 0, and descriptors are fetched from the aligned base."""
    env = UlEnv(dut, seed=71, watchdog_cycles=100_000)
    await env.reset()
    base = 0x0005_0000
    await env.write_ok(REGS.LMT_UL_RING_BASE, base | 0x1F)
    await expect_read(env, REGS.LMT_UL_RING_BASE, base, what="after a write with bits [4:0] set")
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 4)
    await expect_read(env, REGS.LMT_UL_RING_BASE, base, what="after the RING_SIZE write")
    env.ring_base, env.ring_size = base, 4
    await env.enable()
    generator = np.random.default_rng(71)
    await env.submit(short_jobs(generator, 4))
    await env.finish()
    addresses = sorted({burst.address for burst in env.memory.read_log if burst.ident == DESCRIPTOR_ID})
    assert addresses and all(base <= address < base + 4 * 32 for address in addresses), \
        f"descriptor reads at {[hex(address) for address in addresses]}"


@cocotb.test()
async def ring_writes_reset_indices(dut):
    """A refused RING_SIZE write leaves both indices, and an accepted write of RING_BASE alone, or of RING_SIZE
    alone, sets PROD_IDX and CONS_IDX to 0, so the next ring starts at descriptor 0."""
    env = UlEnv(dut, seed=72, watchdog_cycles=150_000)
    await env.start(ring_size=8)
    generator = np.random.default_rng(72)
    for step, (offset, value) in enumerate(((REGS.LMT_UL_RING_BASE, 0x0006_0000), (REGS.LMT_UL_RING_SIZE, 5))):
        await env.submit(short_jobs(generator, 2))
        await env.finish()
        consumer = await env.read_value(REGS.LMT_UL_CONS_IDX)
        assert consumer == env.consumer != 0
        assert await env.write(REGS.LMT_UL_RING_SIZE, 6) == AXIL_SLVERR, "RING_SIZE written while enabled"
        await expect_read(env, REGS.LMT_UL_CONS_IDX, consumer, what="after a refused RING_SIZE write")
        await expect_read(env, REGS.LMT_UL_PROD_IDX, consumer, 0xFFFF, "after a refused RING_SIZE write")
        assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY

        await env.enable(False)
        await wait_status(env, lambda status: not status["busy"], "idle")
        await env.write_ok(offset, value)
        await expect_read(env, REGS.LMT_UL_CONS_IDX, 0, what=f"after write {step}")
        await expect_read(env, REGS.LMT_UL_PROD_IDX, 0, what=f"after write {step}")
        if offset == REGS.LMT_UL_RING_BASE:
            env.ring_base = value
        else:
            env.ring_size = value
        env.producer = env.consumer = 0
        await env.enable()
    await env.submit(short_jobs(generator, 2))
    await env.finish()


@cocotb.test()
async def ring_size_limits(dut):
    """A ring of one descriptor can never hold a pending one, and the largest ring takes PROD_IDX up to 65,534
    and decodes with ring indices from 0."""
    env = UlEnv(dut, seed=73, watchdog_cycles=100_000)
    await env.reset()
    await env.write_ok(REGS.LMT_UL_RING_BASE, env.ring_base)
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 1)
    await env.write_ok(REGS.LMT_UL_PROD_IDX, 0)
    assert await env.write(REGS.LMT_UL_PROD_IDX, 1) == AXIL_SLVERR
    await env.enable()
    await env.cycles(400)
    assert not env.memory.read_log, "a ring of one descriptor fetched"
    await expect_read(env, REGS.LMT_STATUS, REGS.LMT_UL_STATUS_ENABLED, what="ring of one")
    await env.enable(False)

    await env.write_ok(REGS.LMT_UL_RING_SIZE, RING_SIZE_MAX)
    await env.write_ok(REGS.LMT_UL_PROD_IDX, RING_SIZE_MAX - 1)
    await expect_read(env, REGS.LMT_UL_PROD_IDX, RING_SIZE_MAX - 1, what="largest producer index")
    assert await env.write(REGS.LMT_UL_PROD_IDX, RING_SIZE_MAX) == AXIL_SLVERR
    await expect_read(env, REGS.LMT_UL_PROD_IDX, RING_SIZE_MAX - 1, what="after PROD_IDX = S")
    assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY
    assert not env.memory.read_log, "fetch while ENABLE was clear"
    await env.write_ok(REGS.LMT_UL_RING_SIZE, RING_SIZE_MAX)
    await expect_read(env, REGS.LMT_UL_PROD_IDX, 0, what="after the RING_SIZE write")
    env.ring_size = RING_SIZE_MAX
    env.producer = env.consumer = 0
    await env.enable()
    generator = np.random.default_rng(73)
    await env.submit(short_jobs(generator, 3))
    await env.finish()


# interrupts
@cocotb.test()
async def interrupt_mask_and_clear(dut):
    """DONE is kept while masked, irq follows IRQ_STATUS & IRQ_ENABLE both ways, W1C needs the byte of the bit,
    and clearing one pending enabled bit leaves irq high for the other."""
    env = UlEnv(dut, seed=74, watchdog_cycles=100_000)
    await env.start(ring_size=8)
    generator = np.random.default_rng(74)
    await env.submit(short_jobs(generator, 1))
    await env.wait_consumed()
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE, what="with IRQ_ENABLE clear")
    assert int(dut.irq.value) == 0, "irq high with IRQ_ENABLE clear"
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_DONE)
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "irq low with DONE pending and enabled"
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE, strobe=0b1110) == OKAY
    await env.cycles(2)
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE, what="after W1C without byte 0")
    assert int(dut.irq.value) == 1, "irq dropped after a W1C that enabled no byte of DONE"
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_HALT)
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq high with DONE masked"

    # a halt while DONE is pending
    jobs = short_jobs(generator, 2)
    for work in jobs:
        env.place(work)
    address = jobs[1].window.descriptor_address
    env.memory.inject("read", DECERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
    await env.doorbell()
    await wait_halt_drained(env, CAUSE_DESCRIPTOR, jobs[1].ring_index)
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE | REGS.LMT_UL_IRQ_HALT, what="after the halt")
    assert int(dut.irq.value) == 1, "irq low with HALT pending and enabled"
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_DONE | REGS.LMT_UL_IRQ_HALT)
    await env.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE)
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "irq dropped with HALT still pending"
    await env.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_HALT)
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq high with nothing pending"
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    await env.restart()
    await env.finish()
    assert await env.irq_bits() == REGS.LMT_UL_IRQ_DONE


# manager port
@cocotb.test()
async def long_backpressure_each_channel(dut):
    """Each manager channel in turn (AR, R, AW, W and B) is held off by the memory for 600 cycles from the first
    transfer that waits on it: the transfer keeps waiting, CONS_IDX does not move while write responses are
    held, and the ring finishes."""
    env = UlEnv(dut, seed=75, watchdog_cycles=200_000)
    await env.start(ring_size=8, enable=False)
    generator = np.random.default_rng(75)
    for work in short_jobs(generator, 5):
        env.place(work)
    await env.doorbell()
    meter = StallMeter(env)
    phases = [("ar", {"ar_stall": 100}), ("r", {"r_gap": 100}), ("aw", {"aw_stall": 100}),
              ("w", {"w_stall": 100}), ("b", {"b_gap": 100})]
    held = {}
    for channel, stall in phases:
        env.memory.timing = MemoryTiming(**stall)
        if channel == "ar":
            await env.enable()
        if channel == "b":
            # a status response taken just before the stall may still move CONS_IDX in its first cycles
            held[channel] = await meter.hold(channel, 100)
            before = await env.poll()
            held[channel] += await meter.hold(channel, HOLD_CYCLES - 100, lead=0)
            after = await env.poll()
            assert before == after, f"CONS_IDX moved from {before} to {after} while write responses were held"
        else:
            held[channel] = await meter.hold(channel, HOLD_CYCLES)
        env.memory.timing = MemoryTiming()
        await env.poll()
    cocotb.log.info(f"cycles with a transfer held off, of {HOLD_CYCLES}: {held}")
    short = {channel: cycles for channel, cycles in held.items() if cycles < HOLD_CYCLES - 8}
    assert not short, f"a held-off transfer stopped waiting: {short}"
    await env.finish()


# descriptor fields at their limits
@cocotb.test()
async def record_length_at_word_boundaries(dut):
    """A at the smallest CRC-11 payload, around one and two 64-bit words, the largest A that is not segmented,
    and A = 359 at the largest E: each record has 1 + ceil(A / 64) words with the payload sent and the bits
    past A at 0, and nothing is written past it."""
    env = UlEnv(dut, seed=79, watchdog_cycles=200_000)
    await env.start(ring_size=8)
    generator = np.random.default_rng(79)
    codes = [(20, 40), (63, 200), (64, 200), (65, 200), (128, 300), (129, 300), (1012, 1087), (359, 8192)]
    jobs = [make_job(generator, a_size + 11, e_size, crc_length=11, kind="ideal", name=f"A {a_size}")
            for a_size, e_size in codes]
    await env.submit(jobs)
    await env.finish()
    for work in jobs:
        a_size = work.descriptor.a_size
        words = env.memory.read_words(work.window.result_start, 1 + -(-a_size // 64))
        assert words[0] & 0xFF == 0x00, f"{work.label()}: status {words[0] & 0xFF:#x}"
        assert (words[0] >> 48) & 0x3FF == a_size, f"{work.label()}: A field {(words[0] >> 48) & 0x3FF}"
        payload = 0
        for index, word in enumerate(words[1:]):
            payload |= word << (64 * index)
        sent = sum(int(bit) << index for index, bit in enumerate(work.payload))
        assert payload == sent, f"{work.label()}: payload differs from the one sent"


# halts
@cocotb.test()
async def halt_shows_after_earlier_jobs(dut):
    """With slow write responses, a descriptor read error and a result write error on a job whose predecessors
    still write back: whenever irq (HALT alone enabled) or STATUS first shows the halt, CONS_IDX is already the
    halt index."""
    env = UlEnv(dut, seed=80, timing=MemoryTiming(write_latency=(150, 250)), watchdog_cycles=200_000)
    await env.start(ring_size=8)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_HALT)
    generator = np.random.default_rng(80)
    for cause in (CAUSE_DESCRIPTOR, CAUSE_RESULT):
        jobs = short_jobs(generator, 4)
        for work in jobs:
            env.place(work)
        target = jobs[2]
        if cause == CAUSE_DESCRIPTOR:
            address = target.window.descriptor_address
            env.memory.inject("read", SLVERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
        else:
            address = target.window.result_start
            env.memory.inject("write", SLVERR, start=address, end=address + 8, count=1)
        await env.doorbell()
        start = env.cycle
        while True:
            irq = int(dut.irq.value)
            status = await env.status()
            if irq or status["halted"]:
                consumer = await env.read_value(REGS.LMT_UL_CONS_IDX)
                assert status["halted"] or (await env.status())["halted"], "irq rose before STATUS showed the halt"
                assert consumer == target.ring_index, \
                    f"cause {cause}: halt shown with CONS_IDX {consumer}, halt index {target.ring_index}"
                break
            assert env.cycle - start < 40_000, "no halt"
        await wait_halt_drained(env, cause, target.ring_index)
        if cause == CAUSE_DESCRIPTOR:
            failed = env.descriptor_reads(target)[0].done_cycle
        else:
            failed = min(burst.done_cycle for burst in env.result_writes(target))
        pending = [work.ring_index for work in jobs[:2] if work.window.status_ok_cycle > failed]
        cocotb.log.info(f"cause {cause}: error answered at cycle {failed}, ring indices {pending} not yet done")
        assert pending, "testbench: the jobs before the halt had finished before the error, so nothing raced"
        assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
        assert await env.irq_bits() == REGS.LMT_UL_IRQ_DONE | REGS.LMT_UL_IRQ_HALT
        env.memory.clear_errors()
        await env.restart()
        await env.finish()


@cocotb.test()
async def reset_while_halted(dut):
    """Reset with the engine halted after a status write error: every register reads its reset value, irq is
    low, and a new ring decodes without a restart."""
    env = UlEnv(dut, seed=76, watchdog_cycles=100_000)
    await env.start(ring_size=8, irq=True)
    generator = np.random.default_rng(76)
    jobs = short_jobs(generator, 3)
    for work in jobs:
        env.place(work)
    address = jobs[1].window.status_address
    env.memory.inject("write", SLVERR, start=address, end=address + 8, count=1)
    await env.doorbell()
    await wait_halt_drained(env, CAUSE_STATUS, jobs[1].ring_index)
    assert int(dut.irq.value) == 1
    env.memory.clear_errors()
    await env.reset()
    for name, value in RESET_VALUES.items():
        await expect_read(env, getattr(REGS, name), value, what="after a reset while halted")
    assert int(dut.irq.value) == 0, "irq high after reset"
    await env.setup_ring(8)
    await env.submit(short_jobs(generator, 3))
    await env.finish()


@cocotb.test()
async def restart_with_enable_clear(dut):
    """A doorbell while halted fetches nothing. RESTART written with ENABLE clear leaves the halt and clears its
    cause and index, but nothing is fetched until ENABLE is set again, and then the ring resumes at CONS_IDX."""
    env = UlEnv(dut, seed=78, watchdog_cycles=100_000)
    await env.start(ring_size=8, irq=True)
    generator = np.random.default_rng(78)
    jobs = short_jobs(generator, 3)
    for work in jobs:
        env.place(work)
    address = jobs[1].window.descriptor_address
    env.memory.inject("read", DECERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
    await env.doorbell()
    await wait_halt_drained(env, CAUSE_DESCRIPTOR, jobs[1].ring_index)
    reads = len(env.memory.read_log)
    for work in short_jobs(generator, 2):
        env.place(work)
    await env.doorbell()
    await env.cycles(500)
    assert len(env.memory.read_log) == reads, "fetch after a doorbell while halted"
    await env.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_RESTART)
    await expect_read(env, REGS.LMT_STATUS, 0, what="after RESTART with ENABLE clear")
    await env.cycles(500)
    assert len(env.memory.read_log) == reads, "fetch after RESTART with ENABLE clear"
    await expect_read(env, REGS.LMT_UL_CONS_IDX, jobs[1].ring_index, what="after RESTART with ENABLE clear")
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    await env.restart()
    await env.finish()
    assert len(env.descriptor_reads(jobs[1])) == 2


@cocotb.test()
async def halt_at_last_index_wraps(dut):
    """A descriptor read error at ring index S - 1 halts there, and RESTART fetches it again and wraps to 0."""
    env = UlEnv(dut, seed=77, watchdog_cycles=100_000)
    await env.start(ring_size=3, irq=True)
    generator = np.random.default_rng(77)
    await env.submit(short_jobs(generator, 2))
    await env.finish()
    jobs = short_jobs(generator, 2)
    for work in jobs:
        env.place(work)
    assert jobs[0].ring_index == 2
    address = jobs[0].window.descriptor_address
    env.memory.inject("read", SLVERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
    await env.doorbell()
    await wait_halt_drained(env, CAUSE_DESCRIPTOR, 2)
    assert await env.poll() == 2
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    await env.restart()
    await env.finish()
    assert await env.read_value(REGS.LMT_UL_CONS_IDX) == 1
    await env.submit(short_jobs(generator, 2))
    await env.finish()


# jobs behind a halt
def inject_halt(env, cause, target):
    window = target.window
    if cause == CAUSE_DESCRIPTOR:
        address = window.descriptor_address
        env.memory.inject("read", SLVERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
    elif cause == CAUSE_RESULT:
        env.memory.inject("write", DECERR, start=window.result_start, end=window.result_start + 8, count=1)
    else:
        env.memory.inject("write", SLVERR, start=window.status_address, end=window.status_address + 8, count=1)


async def wait_halt_shown(env, index, timeout=40_000):
    """Polls STATUS until it shows the halt and returns the cycle after that read; CONS_IDX must be index then."""
    start = env.cycle
    while True:
        status = await env.status()
        if status["halted"]:
            shown = env.cycle
            consumer = await env.poll()
            assert consumer == index, f"halt shown with CONS_IDX {consumer}, halt index {index}"
            return status, shown
        await env.poll()
        assert env.cycle - start < timeout, f"no halt after {timeout} cycles, STATUS {status['raw']:#010x}"
        await env.cycles(16)


async def wait_drained(env, index, timeout=40_000):
    """Waits for busy to clear while halted, with CONS_IDX held at the halt index throughout."""
    start = env.cycle
    while True:
        status = await env.status()
        consumer = await env.poll()
        assert consumer == index, f"CONS_IDX moved to {consumer} during the drain, halt index {index}"
        assert status["halted"], f"halt left without RESTART, STATUS {status['raw']:#010x}"
        if not status["busy"]:
            return status
        assert env.cycle - start < timeout, f"drain not ended after {timeout} cycles"
        await env.cycles(32)


def answered_okay(burst):
    return burst.done_cycle is not None and not {SLVERR, DECERR} & {burst.response, *burst.responses}


def bursts_after(log, cycle, ident=None):
    return [burst for burst in log if burst.accept_cycle > cycle and (ident is None or burst.ident == ident)]


Presented = namedtuple("Presented", "cycle ident address")


class PortWatch:
    """First cycle of every read address on the manager port, and the halt cycle, the first one with irq high
    while IRQ_ENABLE holds HALT alone."""

    def __init__(self, env):
        self.env = env
        self.start = env.cycle
        self.halt_cycle = None
        self.reads = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        waiting = False
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            if self.halt_cycle is None and int(dut.irq.value):
                self.halt_cycle = cycle
            if not int(dut.m_axi_arvalid.value):
                waiting = False
                continue
            if not waiting:
                self.reads.append(Presented(cycle, int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value)))
            waiting = not int(dut.m_axi_arready.value)

    def descriptor_reads(self):
        return [read for read in self.reads if read.ident == DESCRIPTOR_ID]

    def stop(self):
        self._task.cancel()


def check_fetch_stopped(env, watch, target, behind):
    """Nothing behind a failed descriptor read is read before RESTART: no later descriptor, and no LLRs of the
    failing job or of any job after it."""
    reads = watch.descriptor_reads()
    failed = [read for read in reads if read.address == target.window.descriptor_address]
    assert len(failed) == 1, f"descriptor of ring index {target.ring_index} read {len(failed)} times"
    later = [read for read in reads if read.cycle > failed[0].cycle]
    assert not later, f"descriptor at {later[0].address:#x} read at cycle {later[0].cycle}, behind the one " \
                      f"that failed at cycle {failed[0].cycle}"
    for work in [target] + behind:
        assert not env.llr_reads(work), f"{work.label()}: LLRs read behind a failed descriptor read"


def uncovered_llrs(work, bursts):
    """First LLR byte address of work's span that bursts leave unread, or None."""
    position = work.window.llr_start
    for burst in sorted(bursts, key=lambda burst: burst.address):
        if burst.address > position:
            break
        position = max(position, burst.end)
    return None if position >= work.window.llr_end else position


def check_drain(env, watch, target, behind, drained):
    """The drain behind a halt on a write error, up to the STATUS read that found it ended (cycle drained)."""
    halt = watch.halt_cycle
    assert halt is not None, "irq never showed the halt"
    reads = watch.descriptor_reads()
    late = [read for read in reads if read.cycle > halt]
    assert not late, f"descriptor read at {late[0].address:#x} started at cycle {late[0].cycle}, " \
                     f"after the halt cycle {halt}"

    # the jobs right behind the halt index whose descriptor read had started
    started = {read.address for read in reads}
    drain = [work for work in behind if work.window.descriptor_address in started]
    assert drain == behind[:len(drain)], "the jobs of the drain do not follow the halt index in ring order"
    assert len(drain) <= DRAIN_JOBS_MAX, f"{len(drain)} jobs in the drain"
    for work in behind[len(drain):]:
        assert not env.llr_reads(work), f"{work.label()}: LLRs read without a descriptor read"
        assert not env.result_writes(work), f"{work.label()}: record written without a descriptor read"

    # a job whose descriptor was answered OKAY is fetched in full, unless it is rejected
    for work in drain:
        descriptor = [burst for burst in env.descriptor_reads(work) if burst.accept_cycle >= watch.start]
        llrs = env.llr_reads(work)
        if uplink.check(work.seen_descriptor) is not None:
            assert not llrs, f"{work.label()}: LLRs of a rejected job read"
        elif all(answered_okay(burst) for burst in descriptor + llrs):
            gap = uncovered_llrs(work, llrs)
            assert gap is None, f"{work.label()}: LLRs from {gap:#x} not read in the drain"
        open_reads = [burst for burst in descriptor + llrs if burst.done_cycle is None or burst.done_cycle >= drained]
        assert not open_reads, f"{work.label()}: {open_reads[0]} not answered when the drain ended"

    # records started by the halt cycle run to their end, and no status word follows the halt
    for work in behind:
        records = env.result_writes(work)
        first = [burst for burst in records if burst.address == work.window.result_start]
        assert len(first) == (1 if records else 0), f"{work.label()}: record bursts {list(map(str, records))}"
        assert all(burst.valid_cycle <= halt for burst in first), \
            f"{work.label()}: record started at cycle {first[0].valid_cycle}, after the halt cycle {halt}"
        open_writes = [burst for burst in records if burst.done_cycle is None or burst.done_cycle >= drained]
        assert not open_writes, f"{work.label()}: {open_writes[0]} not answered when the drain ended"
        assert not env.status_writes(work), f"{work.label()}: status word written behind the halt"
    late = [burst for burst in env.status_writes(target) if burst.valid_cycle > halt]
    assert not late, f"status word of the failing job presented at cycle {late[0].valid_cycle}, after the halt"
    taken = sum(burst.accept_cycle > halt for work in drain for burst in env.llr_reads(work))
    cocotb.log.info(f"halt cycle {halt}: {len(drain)} job(s) in the drain, {taken} of their LLR bursts taken "
                    f"after it, drain ended by cycle {drained}")
    return drain


def check_status_serial(env):
    """Status words go out one at a time: each address after the response to the status word before it."""
    addresses = {work.window.status_address for work in env.jobs}
    words = sorted((burst for burst in env.memory.write_log if burst.address in addresses),
                   key=lambda burst: burst.valid_cycle)
    for before, after in zip(words, words[1:]):
        assert before.done_cycle is not None and before.done_cycle < after.valid_cycle, \
            f"{after} presented at cycle {after.valid_cycle}, before {before} was answered"


async def halt_round(env, generator, cause, position, count):
    """count jobs pending with an error of cause on the one at position, checked up to the end of the drain and
    again after RESTART."""
    jobs = short_jobs(generator, count)
    for work in jobs:
        env.place(work)
    target, later = jobs[position], jobs[position + 1:]
    index = target.ring_index
    inject_halt(env, cause, target)
    rung = env.cycle
    assert not int(env.dut.irq.value), "irq high before the doorbell"
    watch = PortWatch(env)
    await env.doorbell()

    status, shown = await wait_halt_shown(env, index)
    assert (status["cause"], status["index"]) == (cause, index), f"STATUS {status['raw']:#010x}"
    await wait_drained(env, index)
    drained = env.cycle
    watch.stop()
    assert all(work.checked for work in jobs[:position]), "a job before the halt was not written back"
    assert not any(work.checked for work in jobs[position:]), "CONS_IDX passed the halt index"
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    irq = await env.irq_bits()
    assert irq & REGS.LMT_UL_IRQ_HALT, f"IRQ_STATUS {irq:#x} without HALT"

    # nothing new after the halt
    late_fetches = bursts_after(env.memory.read_log, shown, DESCRIPTOR_ID)
    assert not late_fetches, f"descriptor read after the halt showed: {late_fetches[0]}"
    late_records = [burst for work in later for burst in env.result_writes(work) if burst.accept_cycle > shown]
    assert not late_records, f"record of a discarded job written after the halt showed: {late_records[0]}"
    reads, writes = len(env.memory.read_log), len(env.memory.write_log)
    await env.cycles(400)
    assert (len(env.memory.read_log), len(env.memory.write_log)) == (reads, writes), \
        "manager port active while halted and not busy"

    # write-back of the failing job and the ones behind it
    if cause == CAUSE_DESCRIPTOR:
        for work in [target] + later:
            assert not env.result_writes(work), f"{work.label()}: record written behind a failed descriptor read"
            assert not env.status_writes(work), f"{work.label()}: status word written behind a failed descriptor read"
    elif cause == CAUSE_RESULT:
        assert not env.status_writes(target), "status word written after its record failed"
        for work in later:
            assert not env.status_writes(work), f"{work.label()}: status word written behind a failed record"
    else:
        assert [burst.response for burst in env.status_writes(target)] == [SLVERR]
    if cause == CAUSE_DESCRIPTOR:
        check_fetch_stopped(env, watch, target, later)
    else:
        check_drain(env, watch, target, later, drained)

    # prefetch behind the failing job
    later_descriptors = [burst for work in later for burst in env.descriptor_reads(work) if burst.accept_cycle > rung]
    later_llrs = [burst for work in [target] + later for burst in env.llr_reads(work)
                  if work is not target or cause == CAUSE_DESCRIPTOR]
    if cause == CAUSE_DESCRIPTOR:
        failing = [burst for burst in env.descriptor_reads(target) if burst.accept_cycle > rung]
    else:
        failing = env.result_writes(target) if cause == CAUSE_RESULT else env.status_writes(target)
    answered = min(burst.done_cycle for burst in failing if not answered_okay(burst))
    ahead = sum(work.window.status_ok_cycle > answered for work in jobs[:position])
    cocotb.log.info(f"cause {cause} at ring index {index}, job {position} of {count}: error answered at cycle "
                    f"{answered} with {ahead} job(s) ahead not yet done, halt at cycle {watch.halt_cycle}, "
                    f"shown at {shown}, "
                    f"drained by {drained}; behind it {len(later_descriptors)} descriptor read(s), "
                    f"{len(later_llrs)} LLR burst(s) ({len(bursts_after(later_llrs, shown))} after the halt showed), "
                    f"{sum(len(env.result_writes(work)) for work in later)} record burst(s)")

    # restart from the halt index
    env.memory.clear_errors()
    restarted = env.cycle
    await env.restart()
    await env.wait_for(lambda: bursts_after(env.memory.read_log, restarted, DESCRIPTOR_ID),
                       what="first descriptor read after RESTART")
    first = bursts_after(env.memory.read_log, restarted, DESCRIPTOR_ID)[0]
    assert first.address == target.window.descriptor_address, \
        f"RESTART fetched {first.address:#x} first, halt index {index} is at {target.window.descriptor_address:#x}"
    await env.finish()
    assert await env.read_value(REGS.LMT_UL_CONS_IDX) == (index + count - position) % env.ring_size
    for work in [target] + later:
        answered = [burst for burst in env.status_writes(work) if answered_okay(burst)]
        assert len(answered) == 1, f"{work.label()}: {len(answered)} status words answered OKAY"
        if cause == CAUSE_DESCRIPTOR:
            early = [burst for burst in env.result_writes(work) if burst.accept_cycle < restarted]
            assert not early, f"{work.label()}: record written before RESTART"
    assert await env.error_bits() == 0
    assert await env.irq_bits() == REGS.LMT_UL_IRQ_DONE


async def halt_positions(dut, cause, seed):
    """Five jobs pending, the error on the middle one, then on the first (at ring index S - 1), then on the last;
    the ring wraps in the second and third rounds."""
    env = UlEnv(dut, seed=seed, timing=MemoryTiming(read_latency=(1, 12), write_latency=(100, 400)),
                watchdog_cycles=400_000)
    await env.start(ring_size=6)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_HALT)
    generator = np.random.default_rng(seed)
    for position in (2, 0, 4):
        await halt_round(env, generator, cause, position, 5)
    check_status_serial(env)


@cocotb.test()
async def descriptor_error_positions(dut):
    """A descriptor read error on the middle, first and last of five pending jobs: CONS_IDX stays at the halt
    index, no record or status word is written for the failing job or any after it, no later descriptor and none
    of their LLRs are read, the drain ends and the port falls quiet, and RESTART fetches the halt index first."""
    await halt_positions(dut, CAUSE_DESCRIPTOR, 81)


@cocotb.test()
async def result_error_positions(dut):
    """A result write error on the middle, first and last of five pending jobs: the failing job and those after
    it get no status word, no descriptor read or record starts after the halt cycle, the jobs already fetched
    have their LLRs read in full before the drain ends, and RESTART replays from the halt index."""
    await halt_positions(dut, CAUSE_RESULT, 82)


@cocotb.test()
async def status_error_positions(dut):
    """A status write error on the middle, first and last of five pending jobs: CONS_IDX does not advance, no
    descriptor read or record starts after the halt cycle, status words go out one at a time, and after RESTART
    every job from the halt index has exactly one status word answered OKAY."""
    await halt_positions(dut, CAUSE_STATUS, 83)


async def discarded_error_phase(env, generator, timing, cause, discarded):
    """Halts on the first of three jobs, clears ERR and IRQ_STATUS while the error that discarded injects on the
    second is still out, and checks that the halt cause and index and both registers are unchanged once that
    error has been answered and the drain has ended."""
    env.memory.timing = timing
    jobs = short_jobs(generator, 3, e_range=(200, 400))
    for work in jobs:
        env.place(work)
    target, behind = jobs[0], jobs[1]
    index = target.ring_index
    inject_halt(env, cause, target)
    failed = discarded(env, behind)
    watch = PortWatch(env)
    await env.doorbell()
    await wait_halt_shown(env, index, timeout=20_000)
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    assert (await env.irq_bits()) & REGS.LMT_UL_IRQ_HALT
    assert not any(burst.done_cycle is not None for burst in failed()), \
        "testbench: the error behind the halt was answered before ERR and IRQ_STATUS were cleared"
    await env.wait_for(lambda: any(burst.done_cycle is not None for burst in failed()), timeout=20_000,
                       what="the error behind the halt")
    status = await wait_drained(env, index)
    drained = env.cycle
    watch.stop()
    assert (status["cause"], status["index"]) == (cause, index), f"STATUS {status['raw']:#010x}"
    check_drain(env, watch, target, jobs[1:], drained)
    assert await env.error_bits() == 0, "an error of a discarded job set ERR"
    assert await env.irq_bits() == 0, "an error of a discarded job raised an interrupt"
    assert int(env.dut.irq.value) == 0
    assert not any(answered_okay(burst) for work in jobs[1:] for burst in env.status_writes(work))
    env.memory.clear_errors()
    await env.restart()
    await env.finish()
    assert await env.error_bits() == 0


@cocotb.test()
async def discarded_errors_leave_halt(dut):
    """Errors on a descriptor read, an LLR read and a record write of a job behind a halt, answered after the halt
    shows and after ERR and IRQ_STATUS were cleared: the halt keeps its cause and index, neither register nor irq
    is set again, and the drain keeps its rules."""
    env = UlEnv(dut, seed=84, watchdog_cycles=400_000)
    await env.start(ring_size=8)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_HALT)
    generator = np.random.default_rng(84)

    # each injects its error and returns the bursts that carry it
    def descriptor(env, work):
        address = work.window.descriptor_address
        env.memory.inject("read", SLVERR, start=address, end=address + 32, ids=[DESCRIPTOR_ID], count=1)
        return lambda: [burst for burst in env.descriptor_reads(work) if SLVERR in burst.responses]

    def last_llr_beat(env, work):
        address = work.window.llr_end - 8
        env.memory.inject("read", DECERR, start=address, end=address + 8, per_beat=True, ids=[LLR_ID], count=1)
        return lambda: [burst for burst in env.llr_reads(work) if DECERR in burst.responses]

    def record(env, work):
        address = work.window.result_start
        env.memory.inject("write", SLVERR, start=address, end=address + 8, count=1)
        return lambda: [burst for burst in env.result_writes(work) if burst.response == SLVERR]

    phases = [
        (MemoryTiming(read_latency=(1, 3), id_latency={DESCRIPTOR_ID: (800, 800)}), CAUSE_STATUS, descriptor),
        (MemoryTiming(read_latency=(1, 3), id_latency={LLR_ID: (800, 800)}), CAUSE_STATUS, last_llr_beat),
        (MemoryTiming(read_latency=(1, 3), write_latency=(1500, 1500)), CAUSE_RESULT, record),
    ]
    for timing, cause, discarded in phases:
        await discarded_error_phase(env, generator, timing, cause, discarded)
    check_status_serial(env)


@cocotb.test()
async def llr_errors_at_batch_ends(dut):
    """LLR read errors on the first, middle and last of five pending jobs give records of status 0x20 and the ring
    goes on without a halt. Then an LLR error just ahead of a descriptor read error: the 0x20 job is written back
    and counted, the halt is at the next index, and nothing behind the failed descriptor is read."""
    env = UlEnv(dut, seed=85, timing=MemoryTiming(read_latency=(1, 12), write_latency=(10, 80)),
                watchdog_cycles=300_000)
    await env.start(ring_size=8, irq=True)
    generator = np.random.default_rng(85)
    jobs = short_jobs(generator, 5)
    for work in jobs:
        env.place(work)
    for position, response, per_beat in [(0, SLVERR, False), (2, DECERR, True), (4, SLVERR, True)]:
        window = jobs[position].window
        start = window.llr_end - 8 if per_beat else window.llr_start
        env.memory.inject("read", response, start=start, end=window.llr_end, per_beat=per_beat, ids=[LLR_ID])
        env.mark_read_error(jobs[position])
    await env.doorbell()
    await env.finish()
    assert [work.expectation().status for work in jobs[::2]] == [0x20] * 3
    assert await env.error_bits() == 0
    env.memory.clear_errors()

    jobs = short_jobs(generator, 4)
    for work in jobs:
        env.place(work)
    env.memory.inject("read", SLVERR, start=jobs[0].window.llr_start, end=jobs[0].window.llr_end, ids=[LLR_ID])
    env.mark_read_error(jobs[0])
    inject_halt(env, CAUSE_DESCRIPTOR, jobs[1])
    watch = PortWatch(env)
    await env.doorbell()
    status, _ = await wait_halt_shown(env, jobs[1].ring_index)
    assert (status["cause"], status["index"]) == (CAUSE_DESCRIPTOR, jobs[1].ring_index)
    await wait_drained(env, jobs[1].ring_index)
    watch.stop()
    check_fetch_stopped(env, watch, jobs[1], jobs[2:])
    assert jobs[0].checked and not any(work.checked for work in jobs[1:])
    for work in jobs[1:]:
        assert not env.result_writes(work) and not env.status_writes(work), f"{work.label()} written behind the halt"
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    env.memory.clear_errors()
    await env.restart()
    await env.finish()
    check_status_serial(env)


@cocotb.test()
async def drain_at_its_bound(dut):
    """A result write error on a decoded job followed by eleven rejected descriptors, with 1,500-cycle write
    responses, so that every stage behind the failing job is full when it halts: the drain holds nine jobs and
    keeps every promise of a drain, and RESTART replays all twelve."""
    env = UlEnv(dut, seed=86, timing=MemoryTiming(read_latency=(1, 3), write_latency=(1500, 1500)),
                watchdog_cycles=200_000)
    await env.start(ring_size=16)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_HALT)
    generator = np.random.default_rng(86)
    jobs = short_jobs(generator, 1) + [make_job(generator, 100, 99, name=f"rejected {n}") for n in range(11)]
    for work in jobs:
        env.place(work)
    target, behind = jobs[0], jobs[1:]
    inject_halt(env, CAUSE_RESULT, target)
    watch = PortWatch(env)
    await env.doorbell()
    await wait_halt_shown(env, target.ring_index)
    await wait_drained(env, target.ring_index)
    drained = env.cycle
    watch.stop()
    drain = check_drain(env, watch, target, behind, drained)
    assert len(drain) == DRAIN_JOBS_MAX, f"testbench: {len(drain)} jobs in the drain, short of its bound"
    env.memory.clear_errors()
    await env.restart()
    await env.finish()
    check_status_serial(env)


CASES = [
    "register_port_after_reset",
    "ring_base_low_bits_ignored",
    "ring_writes_reset_indices",
    "ring_size_limits",
    "interrupt_mask_and_clear",
    "long_backpressure_each_channel",
    "record_length_at_word_boundaries",
    "halt_shows_after_earlier_jobs",
    "reset_while_halted",
    "restart_with_enable_clear",
    "halt_at_last_index_wraps",
    "descriptor_error_positions",
    "result_error_positions",
    "status_error_positions",
    "discarded_errors_leave_halt",
    "llr_errors_at_batch_ends",
    "drain_at_its_bound",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_ul_probe(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
