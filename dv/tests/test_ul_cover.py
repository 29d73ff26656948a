"""lmt_ul top level: cases aimed at the cover points and coverage holes that the other modules leave."""

import pytest

import cocotb
from cocotb.triggers import FallingEdge
from lmt_model import channel, construct, decoder, retry_cases

import build
from axi4_mem import SLVERR
from core_trace import getter, top_cores
from regs import REGS
from top_env import cores_busy_conditions, reset_in_busy_state
from ul_env import LEAVES, MemoryTiming, make_job, mode, mother_length, start_env

TOP = "lmt_ul"
BUILD = "tb_ul_cover"
MODULE = __name__.rsplit(".", 1)[-1]

CLASS_NAMES = {construct.R0: "R0", construct.BIT: "BIT", construct.REP: "REP", construct.SPC: "SPC",
               construct.R1: "R1"}


def crc_for(k_size):
    return 6 if k_size - 6 <= 19 else 11


def job(generator, k_size, e_size, **options):
    options.setdefault("crc_length", crc_for(k_size))
    return make_job(generator, k_size, e_size, **options)


def leaf_classes(k_size, e_size):
    code = construct.build("ul", k_size, e_size, crc_for(k_size))
    return {CLASS_NAMES[leaf[0]] for leaf in code.schedule("special")}


# every leaf class at every list size, E around N at N = 1024, and a rate-1 root
@cocotb.test()
async def codes_at_every_list_size(dut):
    """(25, 31) has all five leaf classes. Noise-free jobs force equal metrics among the children."""
    env, generator = await start_env(dut, 60, watchdog_cycles=800_000, ring_size=16)
    assert leaf_classes(25, 31) == set(CLASS_NAMES.values()), "stimulus: (25, 31) lost a leaf class"
    assert (mother_length(200, 1023), mode(200, 1023)) == (1024, "puncturing")
    assert (mother_length(32, 32), mode(32, 32)) == (32, "repetition")
    for list_size in (1, 2, 4, 8):
        jobs = [
            job(generator, 25, 31, list_size=list_size, ebn0_db=2.0, name="all leaf classes"),
            job(generator, 25, 31, list_size=list_size, kind="ideal", name="all leaf classes, +-31"),
            job(generator, 18, 19, list_size=list_size, kind="ideal", name="bit leaves, +-31"),
            job(generator, 200, 1023, list_size=list_size, ebn0_db=3.0, name="N 1024 punctured at E = N - 1"),
            job(generator, 32, 32, list_size=list_size, kind="ideal", name="rate-1 root"),
            job(generator, 120, 1600, list_size=list_size, kind="ideal", name="+-31 with repetition"),
        ]
        await env.submit(jobs)
        await env.finish()


# a reset in the busy state of every unit
def busy_conditions(dut):
    registers = ("registers", lambda: int(dut.u_csr.enable_q.value) == 1
                 and int(dut.u_csr.prod_idx_q.value) != int(dut.u_csr.cons_idx_q.value))
    fetch = ("fetch", lambda: int(dut.u_axi_mgr.fetch_busy.value) == 1)
    writeback = ("writeback", lambda: int(dut.u_axi_mgr.wb_busy.value) == 1
                 and int(dut.u_axi_mgr.fetch_busy.value) == 0)
    return [registers, fetch] + cores_busy_conditions(dut) + [writeback]


@cocotb.test()
async def reset_in_busy_states(dut):
    """Each unit is reset while busy, the registers read their reset values, and a new ring decodes."""
    env, generator = await start_env(dut, 61, timing=MemoryTiming.random(latency=(2, 20), stall=10, gap=5),
                                     watchdog_cycles=900_000, ring_size=8)
    for what, condition in busy_conditions(dut):
        jobs = [job(generator, 120, 1600, list_size=8, ebn0_db=1.0), job(generator, 40, 200, list_size=4),
                job(generator, 500, 1000, list_size=2, ebn0_db=4.0)]
        await env.submit(jobs)
        await reset_in_busy_state(env, condition, what)
        await env.setup_ring(8)
        await env.submit([job(generator, 60, 300, list_size=4), job(generator, 25, 31, list_size=8)])
        await env.finish()


# the queue from fetch to writeback full, and flushed entries that never reached the core
@cocotb.test()
async def writeback_queue_full(dut):
    """Rejected descriptors are queued faster than slow writes drain them."""
    timing = MemoryTiming(read_latency=(1, 2), write_latency=(60, 120), aw_stall=40, w_stall=20, b_gap=30)
    env, generator = await start_env(dut, 62, timing=timing, watchdog_cycles=600_000, ring_size=16)
    jobs = [job(generator, 60, 300, list_size=1)]
    jobs += [make_job(generator, 100, 99, crc_length=11, name="E below K") for _ in range(10)]
    jobs += [job(generator, 40, 200)]
    await env.submit(jobs)
    await env.finish()


async def check_halted(env, cause, index):
    start = env.cycle
    while True:
        status = await env.status()
        if status["halted"] and not status["busy"]:
            break
        assert env.cycle - start < 60_000, f"no halt and drain, STATUS {status['raw']:#010x}"
        await env.cycles(32)
    assert (status["cause"], status["index"]) == (cause, index), f"halt STATUS {status['raw']:#010x}"
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT


async def halt_on_result_write(env, jobs, target):
    """Places jobs with a failing result write for target, and waits for the halt at its index to drain."""
    for work in jobs:
        env.place(work)
    env.memory.inject("write", SLVERR, start=target.window.result_start, end=target.window.result_start + 8,
                      count=1)
    await env.doorbell()
    await check_halted(env, 2, target.ring_index)


@cocotb.test()
async def halt_flushes_rejected_jobs(dut):
    """A result write error halts the ring while the rejected jobs behind it wait in the writeback, which drops
    them without a record; RESTART replays them."""
    env, generator = await start_env(dut, 63, watchdog_cycles=900_000, ring_size=16, irq=True)
    for write_latency, aw_stall in [((30, 60), 30), ((1, 4), 0), ((60, 120), 60), ((10, 40), 80)]:
        env.memory.timing = MemoryTiming(read_latency=(1, 3), write_latency=write_latency, aw_stall=aw_stall,
                                         b_gap=20)
        jobs = [job(generator, 40, 100, list_size=1, name="failing result write")]
        jobs += [make_job(generator, 100, 99, crc_length=11, name="rejected") for _ in range(6)]
        jobs += [job(generator, 60, 300, list_size=2)]
        await halt_on_result_write(env, jobs, jobs[0])
        await env.restart()
        await env.finish()

    # With slow write responses the pending table holds a decoded job, the failing one and two rejected ones
    # when the first one's status is answered. That frees the entry the next rejected job waits for in the cycle
    # the failing job halts the engine, so the job enters the record side just as the flush starts.
    env.memory.timing = MemoryTiming(read_latency=(1, 3), write_latency=(1500, 1500))
    jobs = [job(generator, 40, 100, list_size=1, name="decoded"),
            job(generator, 40, 100, list_size=1, name="failing result write")]
    jobs += [make_job(generator, 100, 99, crc_length=11, name="rejected") for _ in range(4)]
    await halt_on_result_write(env, jobs, jobs[1])
    env.memory.timing = MemoryTiming()
    await env.restart()
    await env.finish()


# retries beside the next job's preparation and the previous job's traceback
class RetryNeighbours:
    """Cycles in which the core decodes a retry (attempt 1 or later, from its start to its end) while rate
    recovery writes the channel memory or the other schedule half is built, and while the result writer is busy."""

    def __init__(self, dut):
        self.prep = 0
        self.traceback = 0
        self.task = cocotb.start_soon(self._run(dut, top_cores(dut)[0]))

    async def _run(self, dut, core):
        seq = core.u_tree_seq
        start, end, attempt = getter(core.seq_dp_start), getter(core.seq_crc_end), getter(core.seq_dp_attempt)
        channel_write, writer_state = getter(core.rr_ch_wr_en), getter(core.u_result_writer.state_q)
        build_busy, build_half, run_half = getter(seq.build_busy), getter(seq.build_half_q), getter(seq.run_half_q)
        rst_n = getter(dut.rst_n)
        falling = FallingEdge(dut.clk)
        decoding = False
        while True:
            await falling
            if not rst_n():
                decoding = False
                continue
            if decoding and attempt():
                self.prep += channel_write() != 0 or (build_busy() and build_half() != run_half())
                self.traceback += writer_state() != 0
            if start():
                decoding = True
            elif end():
                decoding = False

    def stop(self):
        self.task.cancel()


def failing_input(k_size, e_size, list_size, ebn0_db, seed):
    """LLRs that fail every attempt at flips = 8, by the model's finder."""
    crc_length = crc_for(k_size)
    esn0 = channel.ebn0_to_esn0(ebn0_db, k_size - crc_length, e_size)
    case = retry_cases.find("ul", k_size, e_size, crc_length, list_size, False, 8, retry_cases.NEVER, esn0,
                            seed=seed, leaves=LEAVES)
    assert case.result.status != decoder.CRC_OK and case.result.attempt == 8, "stimulus: no failing input"
    return case.llr


def failing_job(generator, k_size, e_size, list_size, llrs, name):
    work = job(generator, k_size, e_size, list_size=list_size, flips=8, name=name)
    work.llrs = [int(value) for value in llrs]
    return work


@cocotb.test()
async def retry_beside_prep_and_traceback(dut):
    """A job that fails all eight retries runs alone, and the next job, with a long rate recovery, is rung once its
    first retry has started, so that job is prepared during the retries. Then a job of N = 32 that fails every
    attempt follows long jobs whose records slow writes hold back, so its retries start while the result writer
    is still busy with the job before."""
    env, generator = await start_env(dut, 64, watchdog_cycles=800_000, ring_size=16)
    probe = RetryNeighbours(dut)
    core = top_cores(dut)[0]
    start = getter(core.seq_dp_start)
    long_failing = failing_input(120, 400, 8, 0.0, 64)
    short_failing = failing_input(25, 120, 1, -1.0, 64)
    shortest_failing = failing_input(18, 32, 1, -1.0, 64)

    # next job prepared during a retry
    await env.submit([failing_job(generator, 120, 400, 8, long_failing, "fails every attempt")])
    starts = 0
    while starts < 2:
        await FallingEdge(dut.clk)
        starts += start()
    await env.submit([job(generator, 120, 1600, list_size=4, ilv=True, ebn0_db=3.0, name="long rate recovery"),
                      failing_job(generator, 25, 120, 1, short_failing, "fails every attempt")])
    await env.finish()
    assert probe.prep, "no retry decoded while the next job was prepared"

    # previous job traced back during a retry
    env.memory.timing = MemoryTiming(write_latency=(1500, 1500), aw_stall=80, w_stall=80)
    jobs = []
    for _ in range(2):
        jobs += [job(generator, 500, 1000, list_size=8, ebn0_db=4.0, name="long record") for _ in range(4)]
        jobs += [failing_job(generator, 18, 32, 1, shortest_failing, "fails every attempt")]
    await env.submit(jobs)
    await env.finish()
    probe.stop()
    assert probe.traceback, "no retry decoded while the result writer was busy"
    cocotb.log.info(f"retry cycles beside preparation {probe.prep}, beside the result writer {probe.traceback}")


CASES = [
    "codes_at_every_list_size",
    "reset_in_busy_states",
    "writeback_queue_full",
    "halt_flushes_rejected_jobs",
    "retry_beside_prep_and_traceback",
]


@pytest.mark.parametrize("case", CASES)
def test_ul_cover(top_runner, case):
    build.run(top_runner, TOP, BUILD, MODULE, case)
