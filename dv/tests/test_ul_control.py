"""lmt_ul top level: registers, descriptor checks, bus errors, halts, doorbells and resets."""

import numpy as np
import pytest

import cocotb
from cocotb.triggers import RisingEdge

from axi4_mem import DECERR, DESCRIPTOR_ID, EXOKAY, LLR_ID, SLVERR
from axil import DATA_FIRST, OKAY
from axil import SLVERR as AXIL_SLVERR
from regs import REGS
from top_cases import marked, run_case
from top_env import VERSION, expect_read
from ul_env import CAPS, POISON_WORD, MemoryTiming, UlEnv, make_job, short_jobs, start_env, wait_status

TOP = "lmt_ul"
BUILD = "tb_ul_control"
MODULE = __name__.rsplit(".", 1)[-1]

RESET_VALUES = {
    "LMT_ID": REGS.LMT_ID_UL,
    "LMT_VERSION": VERSION,
    "LMT_CAPS": CAPS,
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

CAUSE_DESCRIPTOR = 1
CAUSE_RESULT = 2
CAUSE_STATUS = 3


def job(generator, k_size, e_size, crc_length=11, **options):
    options.setdefault("ebn0_db", 4.0)
    return make_job(generator, k_size, e_size, crc_length=crc_length, **options)


async def check_halt(env, cause, index):
    """Waits for the halt and for jobs fetched after the failing one to drain, then checks every report of it."""
    await wait_status(env, lambda status: status["halted"], "halt")
    status = await wait_status(env, lambda status: not status["busy"], "drain after the halt")
    assert status["halted"] and status["enabled"], f"STATUS {status['raw']:#010x}"
    assert status["cause"] == cause, f"halt cause {status['cause']}, expected {cause}"
    assert status["index"] == index, f"halt index {status['index']}, expected {index}"
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT
    assert int(env.dut.irq.value) == 1, "irq low with IRQ_STATUS.HALT pending and enabled"
    assert (await env.irq_bits()) & REGS.LMT_UL_IRQ_HALT
    await env.cycles(2)
    consumer = await env.poll()
    assert consumer == index, f"CONS_IDX {consumer}, expected the halt index {index}"
    return status


# registers
@cocotb.test()
async def register_map(dut):
    env = UlEnv(dut, seed=30)
    env.axil.gap_percent = 40
    await env.reset()
    for name, value in RESET_VALUES.items():
        await expect_read(env, getattr(REGS, name), value, what=f"{name} after reset")

    # ring registers and their fields
    await env.write_ok(REGS.LMT_UL_RING_BASE, 0xFFFFFFFF)
    await expect_read(env, REGS.LMT_UL_RING_BASE, 0xFFFFFFE0, what="RING_BASE bits [4:0]")
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 0x0001_0010)
    await env.write_ok(REGS.LMT_UL_PROD_IDX, 3)
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 0x0001_0010)
    await expect_read(env, REGS.LMT_UL_RING_SIZE, 0x10, 0xFFFF, "RING_SIZE")
    await expect_read(env, REGS.LMT_UL_PROD_IDX, 0, 0xFFFF, "PROD_IDX after a RING_SIZE write")
    await env.write_ok(REGS.LMT_UL_PROD_IDX, 15)
    await expect_read(env, REGS.LMT_UL_PROD_IDX, 15, 0xFFFF, "PROD_IDX")
    await env.write_ok(REGS.LMT_UL_RING_BASE, 0x1000)
    await expect_read(env, REGS.LMT_UL_PROD_IDX, 0, 0xFFFF, "PROD_IDX after a RING_BASE write")
    assert await env.write(REGS.LMT_UL_PROD_IDX, 16) == AXIL_SLVERR, "PROD_IDX = S"
    await expect_read(env, REGS.LMT_UL_PROD_IDX, 0, 0xFFFF, "PROD_IDX after an out-of-range write")
    assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY
    assert await env.irq_bits() == 0, "ERR bits raise no uplink interrupt"

    # IRQ_ENABLE and byte strobes
    await env.write_ok(REGS.LMT_IRQ_ENABLE, 0xFFFFFFFF)
    await expect_read(env, REGS.LMT_IRQ_ENABLE, 0x3, 0x3, "IRQ_ENABLE")
    await env.write_ok(REGS.LMT_IRQ_ENABLE, 0)
    assert await env.write(REGS.LMT_UL_RING_BASE, 0xABCDEF00, strobe=0b0010) == OKAY
    await expect_read(env, REGS.LMT_UL_RING_BASE, 0x0000EF00, what="RING_BASE after a one-byte write")

    # ring registers are locked while enabled
    await env.write_ok(REGS.LMT_UL_RING_BASE, 0x2000)
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 8)
    await env.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE)
    await expect_read(env, REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE, what="CTRL")
    await expect_read(env, REGS.LMT_STATUS, REGS.LMT_UL_STATUS_ENABLED, what="STATUS enabled")
    assert await env.write(REGS.LMT_UL_RING_BASE, 0x3000) == AXIL_SLVERR
    assert await env.write(REGS.LMT_UL_RING_SIZE, 4, order=DATA_FIRST) == AXIL_SLVERR
    await expect_read(env, REGS.LMT_UL_RING_BASE, 0x2000, what="RING_BASE kept")
    await expect_read(env, REGS.LMT_UL_RING_SIZE, 8, 0xFFFF, "RING_SIZE kept")
    assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY

    # RESTART is a command and is ignored while not halted
    await env.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE | REGS.LMT_UL_CTRL_RESTART)
    await expect_read(env, REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE, what="CTRL.RESTART reads 0")
    await expect_read(env, REGS.LMT_STATUS, REGS.LMT_UL_STATUS_ENABLED, what="STATUS after RESTART")
    await env.write_ok(REGS.LMT_UL_CTRL, 0)

    # read-only registers
    for name in ("LMT_ID", "LMT_VERSION", "LMT_CAPS", "LMT_STATUS", "LMT_UL_CONS_IDX"):
        assert await env.write(getattr(REGS, name), 0x5A5A5A5A) == OKAY, f"write to {name}"
        await expect_read(env, getattr(REGS, name), RESET_VALUES[name], what=f"{name} after a write")

    # unmapped offsets
    for offset in (0x030, 0x03C, 0x040, 0x060, 0x080, 0x100, 0xFFC):
        data, response = await env.read(offset)
        assert response == AXIL_SLVERR and data == 0, f"read of unmapped {offset:#05x}: {data:#x}, {response}"
        assert await env.write(offset, 0xFFFFFFFF) == AXIL_SLVERR, f"write of unmapped {offset:#05x}"
    assert await env.error_bits() == REGS.LMT_UL_ERR_UNMAPPED
    await expect_read(env, REGS.LMT_ERR, 0, what="ERR after W1C")
    assert int(dut.irq.value) == 0
    env.check()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """Register accesses presented as rst_n rises complete once the block leaves reset."""
    env = UlEnv(dut, seed=31)
    await env.reset()
    await env.write_ok(REGS.LMT_UL_RING_SIZE, 4)
    for _ in range(2):
        dut.rst_n.value = 0
        await env.cycles(3)
        await RisingEdge(env.clock)
        dut.rst_n.value = 1
        read = cocotb.start_soon(env.axil.read(REGS.LMT_ID, delay=0))
        write = cocotb.start_soon(env.axil.write(REGS.LMT_UL_RING_SIZE, 7, delay=0))
        data, response = await read
        assert response == OKAY and data == REGS.LMT_ID_UL, f"ID read {data:#x} {response}"
        assert await write == OKAY
        await expect_read(env, REGS.LMT_UL_RING_SIZE, 7, 0xFFFF, "RING_SIZE written in the first cycle")
        await env.write_ok(REGS.LMT_UL_RING_SIZE, 4)

    # the manager port too: a ring started at once after reset
    generator = np.random.default_rng(31)
    await env.reset(settle=False)
    await env.setup_ring(4)
    await env.submit(short_jobs(generator, 3))
    await env.finish()


@cocotb.test()
async def descriptor_validation(dut):
    """Descriptor checks around the segmentation limits, CRC lengths, E and the LLR address."""
    env, generator = await start_env(dut, 32, ring_size=8)
    decoded = None
    cases = [
        (370, 1087, 11, decoded), (370, 1088, 11, decoded), (371, 1087, 11, decoded), (371, 1088, 11, 0x11),
        (371, 4000, 11, 0x11), (1023, 1087, 11, decoded), (1023, 1088, 11, 0x11), (1024, 1087, 11, 0x11),
        (1024, 1100, 11, 0x11), (1100, 1087, 11, 0x10), (2047, 8192, 11, 0x11), (17, 40, 6, 0x10),
        (18, 40, 6, decoded), (25, 40, 6, decoded), (26, 40, 6, 0x10), (30, 40, 11, 0x10), (31, 40, 11, decoded),
        (100, 99, 11, 0x10), (40, 8192, 11, decoded), (40, 8193, 11, 0x10), (40, 0, 11, 0x10), (40, 100, 7, 0x10),
        (40, 100, 0, 0x10), (40, 100, 12, 0x10), (371, 1088, 6, 0x10),
    ]
    jobs = []
    for k_size, e_size, crc_length, status in cases:
        work = make_job(generator, k_size, e_size, crc_length=crc_length, ebn0_db=5.0,
                        name=f"A {k_size - crc_length}")
        jobs.append((work, status))
    unaligned = make_job(generator, 60, 300, ebn0_db=5.0, name="LLR address + 4")
    await env.submit([work for work, _ in jobs])
    await env.submit([unaligned], llr_address=env._llr_address(300) + 4)
    await env.finish()
    statuses = [(work.label(), work.expectation().status, status) for work, status in jobs]
    disagree = [entry for entry in statuses if entry[1] != entry[2] and not (entry[2] is None and entry[1] < 0x10)]
    assert not disagree, f"model disagrees with the table: {disagree}"
    assert unaligned.expectation().status == 0x10
    # the LLRs of a job that is not decoded are never read
    rejected = [work for work, status in jobs if status is not None] + [unaligned]
    read = [work.label() for work in rejected if env.llr_reads(work)]
    assert not read, f"LLRs read for jobs that are not decoded: {read}"


@cocotb.test()
async def reserved_bits_ignored(dut):
    """Reserved descriptor bits set everywhere change nothing."""
    env, generator = await start_env(dut, 33)
    jobs = short_jobs(generator, 4) + [job(generator, 18, 60, crc_length=6)]
    await env.submit(jobs)
    reserved_word0 = (0x1F << 11) | (0x3 << 30) | (0x7 << 37) | (0x3 << 42)
    reserved = [reserved_word0] + [0xFFFF_FFFF << 32] * 3
    for work in jobs:
        address = work.window.descriptor_address
        words = env.memory.read_words(address, 4)
        env.memory.write_words(address, [word | extra for word, extra in zip(words, reserved)])
    await env.finish()


@cocotb.test()
async def llr_read_errors(dut):
    """SLVERR and DECERR on LLR reads, whole burst or one beat: status 0x20 and the ring goes on."""
    env, generator = await start_env(dut, 34, timing=MemoryTiming.random(latency=(1, 10), stall=20, gap=10),
                                     ring_size=8)
    jobs = short_jobs(generator, 7, e_range=(300, 2000))
    for work in jobs:
        env.place(work)
    first_beat = lambda work: work.window.llr_start
    last_beat = lambda work: work.window.llr_end - 8
    middle_beat = lambda work: work.window.llr_start + 8 * ((work.window.llr_end - work.window.llr_start) // 16)
    for index, response, beat in [(1, SLVERR, None), (3, DECERR, middle_beat), (4, SLVERR, last_beat),
                                  (5, DECERR, first_beat)]:
        work = jobs[index]
        if beat is None:
            env.memory.inject("read", response, start=work.window.llr_start, end=work.window.llr_end, ids=[LLR_ID])
        else:
            address = beat(work)
            env.memory.inject("read", response, start=address, end=address + 8, per_beat=True, ids=[LLR_ID])
        env.mark_read_error(work)
    await env.doorbell()
    await env.finish()
    status = await env.status()
    assert not status["halted"]
    assert await env.error_bits() == 0


@cocotb.test()
async def descriptor_read_error(dut):
    """An error on a descriptor read halts at its index with cause 1; RESTART fetches it again."""
    env, generator = await start_env(dut, 35, ring_size=8, irq=True)
    for response, index, per_beat in [(DECERR, 2, False), (SLVERR, 0, True)]:
        jobs = short_jobs(generator, 4)
        for work in jobs:
            env.place(work)
        target = jobs[index]
        address = target.window.descriptor_address + (8 if per_beat else 0)
        env.memory.inject("read", response, start=address, end=address + (8 if per_beat else 32),
                          per_beat=per_beat, ids=[DESCRIPTOR_ID], count=1)
        await env.doorbell()
        status = await check_halt(env, CAUSE_DESCRIPTOR, target.ring_index)
        assert int(dut.irq.value) == 0, "irq still high after IRQ_STATUS was cleared"
        assert all(work.checked for work in jobs[:index]), "jobs before the halt did not complete"
        assert not any(work.checked for work in jobs[index:])
        await env.restart()
        await env.finish()
        assert len(env.descriptor_reads(target)) >= 2
        assert (await env.irq_bits()) == REGS.LMT_UL_IRQ_DONE
    env.memory.clear_errors()


@cocotb.test()
async def result_write_error(dut):
    """An error on a result write halts with cause 2 and leaves that job's status word unwritten."""
    env, generator = await start_env(dut, 36, timing=MemoryTiming.random(latency=(1, 8), stall=15, gap=10), ring_size=8,
                                     irq=True)
    for response, index, second_burst in [(SLVERR, 1, False), (DECERR, 0, True), (SLVERR, 3, False)]:
        jobs = short_jobs(generator, 4)
        if second_burst:
            jobs[index] = job(generator, 1023, 1087, ebn0_db=5.0, name="17-word record")
        for work in jobs:
            env.place(work)
        target = jobs[index]
        start = target.window.result_start
        if second_burst:
            match = lambda burst, start=start: burst.address > start and burst.overlaps(start, start + 256)
            env.memory.inject("write", response, match=match, count=1)
        else:
            env.memory.inject("write", response, start=start, end=start + 8, count=1)
        await env.doorbell()
        await check_halt(env, CAUSE_RESULT, target.ring_index)
        assert env.memory.read_words(target.window.status_address, 1)[0] == POISON_WORD, "status word written"
        assert not env.status_writes(target), "status write issued after a failed result write"
        for later in jobs[index + 1:]:
            assert not env.status_writes(later), f"{later.label()}: status written after the halt"
        await env.restart()
        await env.finish()


@cocotb.test()
async def status_write_error(dut):
    """An error on a status write halts with cause 3 and CONS_IDX stays; RESTART replays the job."""
    env, generator = await start_env(dut, 37, timing=MemoryTiming.random(latency=(1, 8), stall=15, gap=10), ring_size=8,
                                     irq=True)
    for response, index in [(DECERR, 1), (SLVERR, 0), (SLVERR, 3)]:
        jobs = short_jobs(generator, 4)
        for work in jobs:
            env.place(work)
        target = jobs[index]
        env.memory.inject("write", response, start=target.window.status_address,
                          end=target.window.status_address + 8, count=1)
        await env.doorbell()
        await check_halt(env, CAUSE_STATUS, target.ring_index)
        await env.restart()
        await env.finish()
        assert len(env.status_writes(target)) == 2


@cocotb.test()
async def errors_under_random_memory(dut):
    """Read and write errors on random jobs with a slow, reordering memory, restarted after each halt."""
    env, generator = await start_env(dut, 38, timing=MemoryTiming.random(), watchdog_cycles=800_000, ring_size=5,
                                     irq=True)
    for _ in range(6):
        jobs = short_jobs(generator, 4, e_range=(60, 1500))
        for work in jobs:
            env.place(work)
        choice = int(generator.integers(0, 4))
        target = jobs[int(generator.integers(0, 4))]
        window = target.window
        halts = True
        if choice == 0:
            env.memory.inject("read", DECERR, start=window.llr_start, end=window.llr_end, ids=[LLR_ID], count=1)
            env.mark_read_error(target)
            halts = False
        elif choice == 1:
            env.memory.inject("read", SLVERR, start=window.descriptor_address,
                              end=window.descriptor_address + 32, ids=[DESCRIPTOR_ID], count=1)
        elif choice == 2:
            env.memory.inject("write", SLVERR, start=window.result_start, end=window.result_start + 8, count=1)
        else:
            env.memory.inject("write", DECERR, start=window.status_address, end=window.status_address + 8, count=1)
        await env.doorbell()
        if halts:
            await check_halt(env, choice, target.ring_index)
            await env.restart()
        await env.finish()
        env.memory.clear_errors()


@cocotb.test()
async def status_priority_and_exokay(dut):
    """The first of 0x10, 0x11 and 0x20 that applies wins; EXOKAY counts as OKAY on every phase."""
    env, generator = await start_env(dut, 42, ring_size=12)
    jobs = [
        make_job(generator, 120, 1600, ilv=True, name="ilv with LLR error"),
        make_job(generator, 30, 100, ilv=True, name="invalid with ilv"),
        make_job(generator, 400, 1100, ilv=True, name="segmented with ilv"),
        make_job(generator, 100, 99, name="invalid with LLR error"),
        make_job(generator, 90, 700, name="EXOKAY LLRs"),
        make_job(generator, 500, 1024, name="EXOKAY result"),
        make_job(generator, 60, 300, name="EXOKAY status"),
    ]
    for work in jobs:
        env.place(work)
    for work in (jobs[0], jobs[3]):
        env.memory.inject("read", SLVERR, start=work.window.llr_start, end=work.window.llr_end, ids=[LLR_ID])
        env.mark_read_error(work)
    env.memory.inject("read", EXOKAY, start=jobs[4].window.llr_start, end=jobs[4].window.llr_end)
    env.memory.inject("write", EXOKAY, start=jobs[5].window.result_start, end=jobs[5].window.result_start + 256)
    env.memory.inject("write", EXOKAY, start=jobs[6].window.status_address, end=jobs[6].window.status_address + 8)
    await env.doorbell()
    await env.finish()
    statuses = [work.expectation().status for work in jobs]
    assert statuses[:4] == [0x20, 0x10, 0x11, 0x10] and all(status < 0x10 for status in statuses[4:]), statuses
    assert not (await env.status())["halted"]


@cocotb.test()
async def restart_needs_byte0(dut):
    """RESTART acts only with byte 0 written, and clears the halt cause and index."""
    env, generator = await start_env(dut, 43, timing=MemoryTiming(read_latency=(2, 6)), ring_size=8, irq=True)
    jobs = short_jobs(generator, 3)
    for work in jobs:
        env.place(work)
    env.memory.inject("write", SLVERR, start=jobs[1].window.result_start, end=jobs[1].window.result_start + 8,
                      count=1)
    await env.doorbell()
    await check_halt(env, CAUSE_RESULT, jobs[1].ring_index)
    assert await env.write(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_RESTART << 8 | REGS.LMT_UL_CTRL_RESTART,
                           strobe=0b0010) == OKAY
    await env.cycles(300)
    status = await env.status()
    assert status["halted"] and status["cause"] == CAUSE_RESULT, f"STATUS {status['raw']:#010x}"
    await env.restart()
    status = await env.status()
    assert status["cause"] == 0 and status["index"] == 0 and not status["halted"], f"STATUS {status['raw']:#010x}"
    await env.finish()


def fail_status_write(env, work):
    env.memory.inject("write", DECERR, start=work.window.status_address, end=work.window.status_address + 8,
                      count=1)


async def wait_halt(env):
    return await wait_status(env, lambda status: status["halted"], "halt", timeout=20_000)


async def wait_replay(env, first):
    await wait_status(env, lambda status: len(env.descriptor_reads(first)) >= 2,
                      "the replay's descriptor read of ring index 0", timeout=10_000)


async def jobs_behind_status_error(dut, seed, slow_id):
    """Three short jobs on a ring of 8 whose first status write fails, with reads of slow_id answered after 800
    cycles. The test adds its own fault behind the halt."""
    timing = MemoryTiming(read_latency=(1, 3), id_latency={slow_id: (800, 800)})
    env, generator = await start_env(dut, seed, timing=timing, ring_size=8, irq=True)
    jobs = short_jobs(generator, 3, e_range=(200, 400))
    for work in jobs:
        env.place(work)
    fail_status_write(env, jobs[0])
    return env, jobs


async def restart_while_outstanding(env, bursts, what):
    """Rings the doorbell and waits for the halt, then writes RESTART while the last of bursts() is still out."""
    await env.doorbell()
    await wait_halt(env)
    outstanding = bursts()
    assert outstanding and outstanding[-1].done_cycle is None, f"{what} behind the halt was not outstanding"
    await env.restart()
    assert outstanding[-1].done_cycle is None, f"{what} behind the halt ended before RESTART"
    return outstanding


@cocotb.test()
async def restart_during_drain(dut):
    """RESTART written while jobs fetched behind the halt still drain acts when the drain ends."""
    env, generator = await start_env(dut, 44, timing=MemoryTiming(read_latency=(2, 6)), ring_size=8, irq=True)
    jobs = [job(generator, 60, 300), job(generator, 1000, 1024, name="long decode"), job(generator, 60, 300)]
    for work in jobs:
        env.place(work)
    fail_status_write(env, jobs[0])
    await env.doorbell()
    status = await wait_halt(env)
    if not status["busy"]:
        cocotb.log.warning("the halt had drained before RESTART could be written")
    await env.restart()
    await env.finish()
    assert (await env.error_bits()) == REGS.LMT_UL_ERR_HALT


@cocotb.test()
async def restart_before_discarded_descriptor_error(dut):
    """RESTART written while a descriptor read behind the halt is still out, which then fails: the read is
    discarded with its job, and the engine replays from CONS_IDX."""
    env, jobs = await jobs_behind_status_error(dut, 46, DESCRIPTOR_ID)
    env.memory.inject("read", SLVERR, start=jobs[1].window.descriptor_address,
                      end=jobs[1].window.descriptor_address + 32, ids=[DESCRIPTOR_ID], count=1)
    await restart_while_outstanding(env, lambda: env.descriptor_reads(jobs[1]), "the descriptor read")
    await wait_replay(env, jobs[0])
    await env.finish()
    assert (await env.error_bits()) == REGS.LMT_UL_ERR_HALT


@cocotb.test()
async def restart_before_discarded_llr_error(dut):
    """RESTART written while an LLR read of a job behind the halt is still out, which then fails: the error goes
    with the discarded job, and the replay decodes that job from clean LLRs."""
    env, jobs = await jobs_behind_status_error(dut, 47, LLR_ID)
    # the last beat fails, so every earlier burst of the job is already out and its buffer is whole
    last_beat = jobs[1].window.llr_end - 8
    env.memory.inject("read", SLVERR, start=last_beat, end=last_beat + 8, per_beat=True, ids=[LLR_ID], count=1)
    failing = await restart_while_outstanding(
        env, lambda: [burst for burst in env.llr_reads(jobs[1]) if burst.overlaps(last_beat, last_beat + 8)],
        "the failing LLR read")
    await wait_replay(env, jobs[0])
    await env.finish()
    assert failing[-1].responses[-1] == SLVERR
    assert (await env.error_bits()) == REGS.LMT_UL_ERR_HALT


@cocotb.test()
async def restart_before_discarded_write_error(dut):
    """RESTART written while the record of a job behind the halt waits for its write response, which then fails:
    the error goes with the discarded job, and the replay writes both jobs again."""
    env, generator = await start_env(dut, 48, timing=MemoryTiming(read_latency=(1, 3), write_latency=(1500, 1500)),
                                     ring_size=8, irq=True)
    jobs = [job(generator, 60, 300), job(generator, 120, 900), job(generator, 60, 300)]
    for work in jobs:
        env.place(work)
    env.memory.inject("write", SLVERR, start=jobs[0].window.result_start, end=jobs[0].window.result_start + 8,
                      count=1)
    env.memory.inject("write", DECERR, start=jobs[1].window.result_start, end=jobs[1].window.result_start + 8,
                      count=1)
    await env.doorbell()
    await wait_halt(env)
    records = env.result_writes(jobs[1])
    assert records and records[-1].done_cycle is None, "the record behind the halt was not waiting for its response"
    await env.restart()
    assert records[-1].done_cycle is None, "the record behind the halt was answered before RESTART"
    await env.finish()
    assert records[-1].response == DECERR
    assert len(env.result_writes(jobs[0])) >= 2 and len(env.result_writes(jobs[1])) >= 2
    assert (await env.error_bits()) == REGS.LMT_UL_ERR_HALT


@cocotb.test()
async def doorbell_during_fetch(dut):
    """PROD_IDX written while a descriptor and while LLRs are being fetched."""
    env, generator = await start_env(dut, 39, timing=MemoryTiming(read_latency=(40, 60)))
    first, second, third = short_jobs(generator, 3, e_range=(800, 1600))
    await env.submit([first])
    await env.wait_for(lambda: env.descriptor_reads(first) and env.descriptor_reads(first)[0].done_cycle is None,
                       what="descriptor fetch in flight", step=1)
    await env.submit([second])
    await env.wait_for(lambda: any(burst.done_cycle is None for burst in env.llr_reads(second)),
                       what="LLR fetch in flight", step=1)
    await env.submit([third])
    await env.finish()
    overlapped = [burst for burst in env.memory.read_log if burst.ident == DESCRIPTOR_ID and any(
        other.ident == LLR_ID and other.accept_cycle < burst.accept_cycle < other.done_cycle
        for other in env.memory.read_log)]
    cocotb.log.info(f"descriptor reads issued while LLR reads were outstanding: {len(overlapped)}")


@cocotb.test()
async def reordered_reads(dut):
    """Slow LLR reads and fast descriptor reads, each doorbell rung during the previous LLR fetch, then beats interleaved."""
    env, generator = await start_env(dut, 45)
    # with interleaving, LLR bursts start at once and stream slowly, so a descriptor read becomes ready mid-burst
    for interleave in (False, True):
        llr_latency, gap = ((1, 3), 60) if interleave else ((50, 90), 10)
        env.memory.timing = MemoryTiming(read_latency=(1, 3), id_latency={LLR_ID: llr_latency}, r_gap=gap,
                                         interleave=interleave)
        previous = None
        for work in short_jobs(generator, 6, e_range=(900, 1600)):
            if previous is not None:
                await env.wait_for(lambda: any(burst.done_cycle is None for burst in env.llr_reads(previous)),
                                   what="LLR fetch in flight", step=1)
            await env.submit([work])
            previous = work
        await env.finish()
    cocotb.log.info(f"bursts answered out of order {env.memory.reordered}, "
                    f"beats interleaved {env.memory.interleaved}")
    assert env.memory.reordered > 0, "no descriptor read overtook an LLR read"
    assert env.memory.interleaved > 0, "no descriptor beat went between LLR beats"


@cocotb.test()
async def enable_cleared(dut):
    """Clearing ENABLE stops new fetches, fetched jobs still write back, and ring registers stay locked while busy."""
    env, generator = await start_env(dut, 40, timing=MemoryTiming(read_latency=(20, 30)))
    jobs = [job(generator, 400, 1024, name="long")] + short_jobs(generator, 4)
    await env.submit(jobs)
    await env.wait_for(lambda: bool(env.llr_reads(jobs[0])), what="first LLR fetch", step=1)
    await env.enable(False)
    status = await env.status()
    assert status["busy"] and not status["enabled"], f"STATUS {status['raw']:#010x}"
    assert await env.write(REGS.LMT_UL_RING_BASE, 0x9000) == AXIL_SLVERR, "RING_BASE written while busy"
    assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY

    for _ in range(200):
        status = await env.status()
        if not status["busy"]:
            break
        await env.poll()
        await env.cycles(64)
    assert not status["busy"], "still busy long after ENABLE was cleared"
    fetched = [work for work in jobs if env.descriptor_reads(work)]
    await env.cycles(500)
    await env.poll()
    assert [work for work in jobs if env.descriptor_reads(work)] == fetched, "fetch after ENABLE was cleared"
    assert env.consumed == len(fetched), f"{env.consumed} done, {len(fetched)} fetched"
    assert len(fetched) < len(jobs), "every job was fetched before ENABLE was cleared"

    await env.enable()
    await env.finish()


async def reset_then_ring(env, generator, when, what):
    jobs = short_jobs(generator, 3, e_range=(900, 2500))
    await env.submit(jobs)
    await env.wait_for(lambda: when(jobs), what=what, step=1, timeout=40_000)
    await env.reset(settle=False)
    for name in ("LMT_STATUS", "LMT_ERR", "LMT_IRQ_STATUS", "LMT_UL_CTRL", "LMT_UL_RING_SIZE",
                 "LMT_UL_PROD_IDX", "LMT_UL_CONS_IDX"):
        await expect_read(env, getattr(REGS, name), RESET_VALUES[name], what=f"{name} after reset ({what})")
    await env.setup_ring(8)
    await env.submit(short_jobs(generator, 4))
    await env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during a descriptor fetch, an LLR fetch, a decode and a write-back, each followed by a clean ring."""
    env, generator = await start_env(dut, 41, timing=MemoryTiming.random(latency=(4, 30), stall=20, gap=10),
                                     watchdog_cycles=600_000)
    # the first reset has no falling edge when rst_n starts low from random state
    resets_before = env.memory.resets

    def descriptor_in_flight(jobs):
        return any(burst.done_cycle is None for burst in env.descriptor_reads(jobs[0]))

    def llr_in_flight(jobs):
        return any(burst.done_cycle is None for burst in env.llr_reads(jobs[0]))

    def decoding(jobs):
        reads = env.llr_reads(jobs[0])
        return bool(reads) and all(burst.done_cycle is not None for burst in reads) \
            and env.cycle - max(burst.done_cycle for burst in reads) > 40

    def writing(jobs):
        return any(burst.done_cycle is None for burst in env.result_writes(jobs[0]))

    def status_in_flight(jobs):
        return any(burst.done_cycle is None for burst in env.status_writes(jobs[0]))

    for when, what in [(descriptor_in_flight, "descriptor fetch"), (llr_in_flight, "LLR fetch"),
                       (decoding, "decode"), (writing, "result write"), (status_in_flight, "status write")]:
        await reset_then_ring(env, generator, when, what)
    assert env.memory.resets - resets_before >= 5


@cocotb.test()
async def reset_mid_ilv_list_size_8(dut):
    """Reset in an ilv = 1, L = 8 job's LLR fetch and in its write-back; a register read and a doorbell are
    presented in the first cycle after reset ends, then a new ring decodes."""
    env, generator = await start_env(dut, 42, timing=MemoryTiming.random(latency=(4, 30), stall=20, gap=10),
                                     watchdog_cycles=600_000)

    def ilv_jobs(count):
        return [job(generator, 120, 1600, ilv=True, list_size=8) for _ in range(count)]

    def llr_in_flight(jobs):
        return any(burst.done_cycle is None for burst in env.llr_reads(jobs[0]))

    def writing(jobs):
        return any(burst.done_cycle is None for burst in env.result_writes(jobs[0]))

    for when, what in [(llr_in_flight, "LLR fetch"), (writing, "result write")]:
        jobs = ilv_jobs(2)
        await env.submit(jobs)
        await env.wait_for(lambda: when(jobs), what=what, step=1, timeout=60_000)
        await env.reset(settle=False)
        read = cocotb.start_soon(env.axil.read(REGS.LMT_STATUS, delay=0))
        doorbell = cocotb.start_soon(env.axil.write(REGS.LMT_UL_PROD_IDX, 0, delay=0))
        data, response = await read
        assert (data, response) == (0, OKAY), f"STATUS in the first cycle after reset ({what}): {data:#x} {response}"
        # reset leaves RING_SIZE at 0, so the doorbell is out of range and must be refused
        assert await doorbell == AXIL_SLVERR, f"doorbell to an empty ring in the first cycle after reset ({what})"
        errors = await env.error_bits()
        assert errors == REGS.LMT_UL_ERR_REG_BUSY, f"ERR {errors:#x} after the first-cycle doorbell ({what})"
        await expect_read(env, REGS.LMT_UL_CONS_IDX, 0, what=f"CONS_IDX after reset ({what})")
        await env.setup_ring(8)
        await env.submit(ilv_jobs(3))
        await env.finish()


@cocotb.test()
async def reset_mid_wide_gather(dut):
    """Reset 100 cycles after the last LLR beat of an E = 8,192, ilv = 1 job at N = 1,024, while rate recovery
    gathers sixteen columns a cycle through both ports of the LLR buffer (about 260 cycles after that beat), then
    a new ring whose first job is the same size and refills the banks through port A."""
    env, generator = await start_env(dut, 44, timing=MemoryTiming(), watchdog_cycles=600_000)
    largest = job(generator, 361, 8192, ilv=True, list_size=8)
    beats = (8192 + 7) // 8

    def loaded(jobs):
        reads = env.llr_reads(jobs[0])
        return sum(burst.beats for burst in reads if burst.done_cycle is not None) >= beats

    # buffer releases, and cycles that read all eight banks, seen from the core
    released = []
    full_reads = []

    async def watch_core():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.u_core.core_fe_llr_done.value):
                released.append(env.cycle)
            if int(dut.u_core.core_buf_rd_en.value) == 0xFF:
                full_reads.append(env.cycle)

    watcher = cocotb.start_soon(watch_core())
    await env.submit([largest])
    await env.wait_for(lambda: loaded([largest]), what="last LLR beat", step=1, timeout=60_000)
    last_beat = env.cycle
    await env.cycles(100)
    watcher.cancel()
    assert not released, f"the LLR buffer was released at cycle {released[0]}, before the reset"
    assert any(cycle > last_beat + 90 for cycle in full_reads), "no gather read in the cycles before the reset"
    await env.reset(settle=False)
    await expect_read(env, REGS.LMT_UL_CONS_IDX, 0, what="CONS_IDX after a reset in the wide gather")
    await env.setup_ring(8)
    await env.submit([job(generator, 361, 8192, ilv=True, list_size=8), job(generator, 120, 1600, ilv=True)])
    await env.finish()


CASES = [
    "register_map",
    "access_in_first_cycle_after_reset",
    "descriptor_validation",
    "reserved_bits_ignored",
    "llr_read_errors",
    "descriptor_read_error",
    "result_write_error",
    "status_write_error",
    "errors_under_random_memory",
    "status_priority_and_exokay",
    "restart_needs_byte0",
    "restart_during_drain",
    "restart_before_discarded_descriptor_error",
    "restart_before_discarded_llr_error",
    "restart_before_discarded_write_error",
    "doorbell_during_fetch",
    "reordered_reads",
    "enable_cleared",
    "reset_mid_traffic",
    "reset_mid_ilv_list_size_8",
    "reset_mid_wide_gather",
]


XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_ul_control(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
