"""Rate recovery unit testbench: LLR buffer and channel memory models around lmt_rate_recovery."""

import os
import random
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
sys.path.insert(0, str(HERE))

import lmt_structs as fields  # noqa: E402
from lmt_model import encode  # noqa: E402
from rr_bench import BANK_DEPTH_UL, BUF_SIZE, N_MAX, WIDE_N_MIN, Bench, Job, mode_for, random_job  # noqa: E402

# a job may take this many cycles beyond ceil(max(E, N) / 8)
CYCLE_SLACK = 4

# Cycles from the last beat to the prepared job at N = 1,024, by (E, ilv, mode), as Lumut-SCL
# microarchitecture, Uplink intake and Uplink latency budget, gives them. The bench is
# deterministic, so we check them exactly, and a changed figure must be changed there too.
TAIL_CYCLES = {
    (1600, False, fields.RM_REPEAT): 4,
    (1060, False, fields.RM_REPEAT): 4,
    (1600, True, fields.RM_REPEAT): 121,
    (1060, True, fields.RM_REPEAT): 82,
    (8192, True, fields.RM_REPEAT): 550,
    (700, False, fields.RM_SHORTEN): 45,
    (700, False, fields.RM_PUNCTURE): 44,
}

# The same with GATHER_WIDE, as lmt_ul builds it: the interleaved jobs gather sixteen columns a
# cycle once they are loaded, and the others keep their figures.
TAIL_CYCLES_WIDE = dict(TAIL_CYCLES)
TAIL_CYCLES_WIDE.update({
    (1600, True, fields.RM_REPEAT): 67,
    (1060, True, fields.RM_REPEAT): 47,
    (8192, True, fields.RM_REPEAT): 284,
})


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    assert len(dut.ctor_rr_prep) == fields.width(fields.PREP), "lmt_prep_t layout changed"
    bench = Bench(dut, random.Random(seed), **kwargs)
    await bench.reset()
    cocotb.start_soon(bench.watch_writes())
    return bench


@cocotb.test()
async def random_jobs(dut):
    """Random codes of every size and mode, shared halves, backpressure and slow releases."""
    bench = await start(dut, 1, ready_rate=0.6, release_delay=(0, 40))
    previous = None
    for seq in range(140):
        job = random_job(bench, seq, previous)
        bench.queue(job)
        previous = job
    await bench.run(200_000)


@cocotb.test()
async def corner_jobs(dut):
    """E around N, long repetition into saturation, unaligned bases near both buffer ends."""
    bench = await start(dut, 2, ready_rate=0.8, release_delay=(0, 6))
    seq = 0
    for n_log in range(5, 11):
        n_size = 1 << n_log
        for e_size, mode in [
            (n_size - 1, fields.RM_PUNCTURE), (n_size - 1, fields.RM_SHORTEN),
            (n_size - 8, fields.RM_PUNCTURE), (n_size - 9, fields.RM_SHORTEN),
            (n_size, fields.RM_REPEAT), (n_size + 1, fields.RM_REPEAT),
            (n_size + 7, fields.RM_REPEAT), (3, fields.RM_PUNCTURE), (5, fields.RM_SHORTEN),
        ]:
            for base in (bench.rng.randint(0, 7), BUF_SIZE - e_size - bench.rng.randint(0, 7)):
                bench.queue(Job(seq, n_log, e_size, mode, base, bench.buffer))
                seq += 1
    # repetition to the full buffer, over saturated equal-magnitude stretches
    for n_log in (5, 6, 7, 9, 10):
        for base in (0, 1024, 2048 + 3, 2560):
            e_size = BUF_SIZE - base if n_log < 7 else min(BUF_SIZE - base, 4 * (1 << n_log) + 5)
            bench.queue(Job(seq, n_log, e_size, fields.RM_REPEAT, base, bench.buffer))
            seq += 1
    await bench.run(100_000)


@cocotb.test()
async def back_to_back(dut):
    """Throughput with a decoder that takes every job at once: ceil(max(E, N)/8) plus a constant."""
    bench = await start(dut, 3, ready_rate=1.0, release_delay=(0, 0))
    jobs = []
    for seq in range(48):
        n_log = 5 + seq % 6
        n_size = 1 << n_log
        e_size = [n_size - 5, n_size + 3, 3 * n_size, (n_size * 3) // 4][seq % 4]
        job = Job(seq, n_log, e_size, mode_for(n_size, e_size, bench.rng),
                  bench.rng.randint(0, BUF_SIZE - e_size), bench.buffer)
        jobs.append(job)
        bench.queue(job)
    await bench.run(100_000)
    first = bench.accept_cycle[jobs[0].seq]
    last = bench.prep_cycle[jobs[-1].seq]
    ideal = sum(job.ideal_cycles for job in jobs)
    per_job = (last - first - ideal) / len(jobs)
    dut._log.info(f"{len(jobs)} jobs in {last - first} cycles, ideal {ideal}, "
                  f"{per_job:.2f} extra cycles a job")
    latency = [bench.prep_cycle[j.seq] - bench.accept_cycle[j.seq] - j.ideal_cycles for j in jobs]
    dut._log.info(f"latency beyond ceil(max(E, N)/8): {min(latency)} to {max(latency)} cycles")
    assert per_job <= CYCLE_SLACK, f"{per_job:.2f} extra cycles a job, budget {CYCLE_SLACK}"


@cocotb.test()
async def reset_mid_job(dut):
    """A reset during a long repetition job leaves the unit idle; the next jobs decode normally."""
    bench = await start(dut, 4, ready_rate=1.0, release_delay=(2, 5))
    bench.queue(Job(0, 5, BUF_SIZE, fields.RM_REPEAT, 0, bench.buffer))
    for _ in range(40):
        await FallingEdge(dut.clk)
        bench.drive_buffer()
        bench.apply_writes()
        bench.drive_prep()
    assert not bench.pending and int(dut.rr_buf_rd_en.value), "job not running at the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.ctor_rr_prep_valid.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.rr_ch_wr_en.value) == 0 and int(dut.rr_seq_prep_valid.value) == 0
    assert int(dut.rr_buf_rd_en.value) == 0 and int(dut.rr_fe_llr_done.value) == 0
    assert int(dut.rr_buf_rd_a_en.value) == 0
    dut.rst_n.value = 1
    bench.sent.clear()
    bench.read_request = None
    # a job offered in the first cycle after reset
    previous = None
    for seq in range(1, 9):
        job = random_job(bench, seq, previous if seq > 1 else None)
        bench.queue(job)
        previous = job
    await bench.run(50_000)


def ilv_job(bench, seq, e_size, n_log=None):
    rng = bench.rng
    if n_log is None:
        n_log = rng.randint(5, 10)
    n_size = 1 << n_log
    mode = mode_for(n_size, e_size, rng)
    return Job(seq, n_log, e_size, mode, rng.randint(0, BUF_SIZE - e_size), bench.buffer, ilv=True)


@cocotb.test()
async def ilv_jobs(dut):
    """ilv = 1 at E = 8,192, 7,801, small and random E, LLRs arriving a beat at a time."""
    bench = await start(dut, 5, ready_rate=0.7, release_delay=(0, 20), load_rate=0.8)
    seq = 0
    for e_size, n_log in [(8192, 10), (8192, 5), (7801, 10), (7801, 9), (18, 5), (25, 5), (31, 5),
                          (32, 5), (33, 5), (91, 7), (100, 6), (1060, 10), (1600, 10), (1000, 10)]:
        bench.queue(ilv_job(bench, seq, e_size, n_log))
        seq += 1
    for _ in range(40):
        n_log = bench.rng.randint(5, 10)
        e_size = bench.rng.choice([bench.rng.randint(18, 1 << n_log), bench.rng.randint(18, BUF_SIZE)])
        bench.queue(ilv_job(bench, seq, e_size, n_log))
        seq += 1
    await bench.run(400_000)
    dut._log.info(f"highest bank address read {max(bench.max_address)}, banks hold {BANK_DEPTH_UL}")
    assert max(bench.max_address) < BANK_DEPTH_UL


@cocotb.test()
async def ilv_combining_order(dut):
    """Six copies of +31, +31, +31, +31, +31, -31 in e combine from the last copy: 124, not 96."""
    bench = await start(dut, 6, load_rate=0.5)
    n_size, e_size = 32, 192
    e_seq = np.where(np.arange(e_size) < 5 * n_size, 31, -31)
    received = e_seq[encode.coded_bit_interleaver(e_size)]
    bench.buffer[:e_size] = received
    job = Job(0, 5, e_size, fields.RM_REPEAT, 0, bench.buffer, ilv=True)
    assert set(job.expected.tolist()) == {124}
    bench.queue(job)
    # the same LLRs without the interleaver combine in ascending order
    bench.buffer[1024:1024 + e_size] = e_seq
    plain = Job(1, 5, e_size, fields.RM_REPEAT, 1024, bench.buffer)
    assert set(plain.expected.tolist()) == {96}
    bench.queue(plain)
    await bench.run(20_000)


@cocotb.test()
async def follow_loaded_count(dut):
    """Jobs without the interleaver read only what the fetch has loaded, in every mode."""
    bench = await start(dut, 7, ready_rate=0.8, release_delay=(0, 10), load_rate=0.4)
    previous = None
    for seq in range(40):
        job = random_job(bench, seq, previous)
        bench.queue(job)
        previous = job
    await bench.run(200_000)


@cocotb.test()
async def reset_mid_gather(dut):
    """A reset while an interleaved job gathers its rows; the next jobs decode normally."""
    bench = await start(dut, 8, load_rate=0.5)
    bench.queue(ilv_job(bench, 0, 8192, 10))
    for _ in range(300):
        await FallingEdge(dut.clk)
        bench.cycle += 1
        bench.drive_loaded()
        await Timer(1, unit="ns")
        bench.drive_buffer()
        bench.apply_writes()
        bench.watch_done()
        bench.drive_prep()
    assert int(dut.u_lmt_rate_recovery_chk.walk_gather.value), "not gathering at the reset"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.ctor_rr_prep_valid.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.rr_ch_wr_en.value) == 0 and int(dut.rr_buf_rd_en.value) == 0
    assert int(dut.rr_buf_rd_a_en.value) == 0
    dut.rst_n.value = 1
    bench.sent.clear()
    bench.reading.clear()
    bench.read_request = None
    for seq in range(1, 7):
        bench.queue(ilv_job(bench, seq, bench.rng.randint(18, 3000)))
    await bench.run(100_000)


@cocotb.test()
async def tail_after_last_beat(dut):
    """Cycles from the last loaded beat to the prepared job, at eight LLRs a cycle, for the uplink target codes."""
    bench = await start(dut, 9, load_rate=1.0)
    jobs = []
    for seq, (e_size, ilv, mode) in enumerate([
            (1600, False, fields.RM_REPEAT), (1060, False, fields.RM_REPEAT),
            (1600, True, fields.RM_REPEAT), (1060, True, fields.RM_REPEAT), (8192, True, fields.RM_REPEAT),
            (700, False, fields.RM_SHORTEN), (700, True, fields.RM_SHORTEN),
            (700, False, fields.RM_PUNCTURE), (700, True, fields.RM_PUNCTURE)]):
        n_log = 10
        job = Job(seq, n_log, e_size, mode, 0, bench.buffer, ilv=ilv)
        jobs.append(job)
        bench.queue(job)
    await bench.run(40_000)
    errors = []
    for job in jobs:
        tail = bench.prep_cycle[job.seq] - bench.loaded_cycle[job.seq]
        dut._log.info(f"E {job.e_size} N {job.n_size} mode {job.mode} ilv {int(job.ilv)}: "
                      f"prepared {tail} cycles after the last beat")
        documented = (TAIL_CYCLES_WIDE if bench.wide else TAIL_CYCLES).get((job.e_size, job.ilv, job.mode))
        if documented is not None and tail != documented:
            errors.append(f"E {job.e_size} mode {job.mode} ilv {int(job.ilv)}: prepared {tail} cycles after "
                          f"the last beat, the microarchitecture gives {documented}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def wide_gather(dut):
    """Interleaved jobs at N = 512 and 1,024 up to E = 8,192 switch to sixteen columns a cycle once loaded,
    also in mid-row and with the first copies ending inside a sixteen-column group. N = 256 and jobs
    without the interleaver keep eight lanes, and so does every job without GATHER_WIDE."""
    bench = await start(dut, 10, ready_rate=0.9, release_delay=(0, 8), load_rate=0.8)
    cases = [(1100, 10), (1500, 10), (2047, 10), (3000, 10), (5000, 10), (7801, 10), (8192, 10),
             (600, 9), (1000, 9), (2600, 9), (4100, 9), (8192, 9), (700, 10), (400, 9), (1000, 10),
             (8192, 8), (6000, 8), (3000, 8)]
    jobs = [ilv_job(bench, seq, e_size, n_log) for seq, (e_size, n_log) in enumerate(cases)]
    # the same LLRs without the interleaver, and a loaded job that gathers wide from its first row
    jobs.append(Job(len(jobs), 10, 8192, fields.RM_REPEAT, 0, bench.buffer))
    for job in jobs:
        bench.queue(job)
    await bench.run(300_000)
    bench.load_rate = None
    bench.loaded = (1 << 14) - 1
    dut.fe_rr_llr_loaded.value = bench.loaded
    bench.accepted.clear()
    loaded = ilv_job(bench, len(jobs), 4000, 10)
    bench.queue(loaded)
    await bench.run(50_000)
    jobs.append(loaded)

    covered = set()
    for job in jobs:
        dut._log.info(f"E {job.e_size} N {job.n_size} ilv {int(job.ilv)} mode {job.mode}: {job.wide_cycles} wide "
                      f"cycles, {job.port_a_reads} with port A reads, {sorted(job.covered)}")
        covered |= job.covered
        wide = bench.wide and job.ilv and job.n_size >= WIDE_N_MIN
        assert (job.port_a_reads > 0) == wide, f"E {job.e_size} N {job.n_size}: port A reads {job.port_a_reads}"
    assert loaded.wide_cycles == (loaded.gather_cycles if bench.wide else 0)
    if bench.wide:
        assert covered == {"mid_row", "cut"}, f"wide cases met: {sorted(covered)}"


@pytest.mark.parametrize("gather_wide", [0, 1])
def test_rate_recovery(gather_wide):
    import build

    sources = [
        ROOT / "rtl" / "lmt_pkg.sv",
        ROOT / "rtl" / "gen" / "lmt_tables_pkg.sv",
        ROOT / "rtl" / "lmt_fifo.sv",
        ROOT / "rtl" / "lmt_ilv_pkg.sv",
        ROOT / "rtl" / "lmt_ilv_geom.sv",
        ROOT / "rtl" / "lmt_rate_recovery.sv",
        ROOT / "rtl" / "chk" / "lmt_fifo_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_rate_recovery_chk.sv",
    ]
    build_dir = ROOT / "build" / f"unit_rate_recovery_{gather_wide}"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_rate_recovery",
        sources,
        parameters={"N_MAX": N_MAX, "GATHER_WIDE": gather_wide},
        build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
    )
    python_path = os.pathsep.join([str(HERE), str(ROOT / "dv" / "model"), os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        hdl_toplevel="lmt_rate_recovery",
        test_module="test_rate_recovery",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        plusargs=build.init_plusargs("rate_recovery"),
        extra_env={"PYTHONPATH": python_path},
        test_filter=os.environ.get("RR_TESTS"),
    )
    from cocotb_tools.runner import get_results

    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} rate recovery tests failed"
