"""lmt_ul top level: random rings over the whole parameter range, memory stalls, register traffic and resets."""

import os

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge

from axi4_mem import LLR_ID, SLVERR
from axil import OKAY
from axil import SLVERR as AXIL_SLVERR
from regs import REGS
from top_cases import marked, run_case
from top_env import VERSION
from ul_env import CAPS, MemoryTiming, make_job, mode, mother_length, start_env, wait_status

TOP = "lmt_ul"
BUILD = "tb_ul_stress"
MODULE = __name__.rsplit(".", 1)[-1]

LIST_SIZES = (1, 2, 4, 8)
N_VALUES = (32, 64, 128, 256, 512, 1024)
E_MAX = 8192

CONSTANT_REGISTERS = {
    "LMT_ID": REGS.LMT_ID_UL,
    "LMT_VERSION": VERSION,
    "LMT_CAPS": CAPS,
}


# stimulus
def boundary_lengths(k_size, a_size, e_limit=2200):
    """E on both sides of every N, of the puncture and shorten boundary, of K and of the segmentation limit."""
    lengths = [k_size, k_size + 1]
    for n_size in N_VALUES:
        lengths += [n_size - 1, n_size, n_size + 1]
    edge = -(-16 * k_size // 7)
    lengths += [edge - 1, edge, edge + 1]
    if a_size >= 360:
        lengths += [1087, 1088]
    return sorted({length for length in lengths if k_size <= length <= e_limit})


def pick_code(generator):
    """(K, CRC length) with the edges of each CRC's payload range drawn often."""
    if generator.random() < 0.25:
        a_size = int(generator.choice([12, 19, int(generator.integers(12, 20))]))
        return a_size + 6, 6
    draw = generator.random()
    if draw < 0.25:
        a_size = int(generator.choice([20, 21, 359, 360, 1011, 1012]))
    elif draw < 0.8:
        a_size = int(generator.integers(20, 360))
    else:
        a_size = int(generator.integers(360, 1013))
    return a_size + 11, 11


def random_job(generator, invalid_percent=4, segmented_percent=3, e_limit=2200, long_percent=5):
    k_size, crc_length = pick_code(generator)
    a_size = k_size - crc_length
    draw = generator.random() * 100
    if draw < invalid_percent:
        fault = int(generator.integers(5))
        if fault == 0:
            return make_job(generator, k_size, k_size - 1, crc_length=crc_length, kind="noise", name="E below K")
        if fault == 1:
            return make_job(generator, k_size, 400, crc_length=int(generator.choice([0, 5, 7, 15])), kind="noise",
                            name="CRC length")
        if fault == 2:
            return make_job(generator, k_size, int(generator.choice([E_MAX + 1, 16383])), crc_length=crc_length,
                            kind="noise", name="E past 8,192")
        if fault == 3:
            work = make_job(generator, k_size, max(k_size, 300), crc_length=crc_length, kind="noise",
                            name="LLR address not 8-byte aligned")
            work.llr_misalign = int(generator.integers(1, 8))
            return work
        return make_job(generator, 6 + int(generator.choice([11, 20])), 300, crc_length=6, kind="noise",
                        name="A outside CRC-6")
    if draw < invalid_percent + segmented_percent:
        if generator.random() < 0.5:
            return make_job(generator, 371 + int(generator.integers(0, 200)), int(generator.integers(1088, 4000)),
                            kind="noise", name="segmented")
        return make_job(generator, 1024 + 11 + int(generator.integers(0, 8)), 1100, kind="noise", name="segmented")
    if a_size >= 360:
        # larger E would segment
        lengths = boundary_lengths(k_size, a_size, e_limit=1087)
        e_size = int(generator.choice(lengths)) if generator.random() < 0.6 else int(generator.integers(k_size, 1088))
    elif generator.random() * 100 < long_percent:
        e_size = int(generator.choice([E_MAX, E_MAX - 1, int(generator.integers(2200, E_MAX))]))
    elif generator.random() < 0.6:
        e_size = int(generator.choice(boundary_lengths(k_size, a_size, e_limit)))
    else:
        e_size = int(generator.integers(k_size, e_limit))
    kind = str(generator.choice(["awgn", "awgn", "awgn", "ideal", "noise", "zero"], p=[0.3, 0.3, 0.2, 0.1, 0.07, 0.03]))
    return make_job(generator, k_size, e_size, crc_length=crc_length, ilv=bool(generator.integers(2)),
                    list_size=int(generator.choice(LIST_SIZES)), kind=kind,
                    ebn0_db=float(generator.uniform(-2.0, 6.0)), raw_scale=60.0 if generator.random() < 0.05 else None)


async def submit(env, jobs, doorbell_each=False):
    """env.submit with a misaligned LLR address for the jobs that ask for one."""
    for work in jobs:
        while env.pending() >= env.ring_size - 1:
            await env.doorbell()
            await env.poll()
            await env.cycles(48)
        misalign = getattr(work, "llr_misalign", 0)
        if misalign:
            env.place(work, llr_address=env._llr_address(work.descriptor.e_size) + misalign)
        else:
            env.place(work)
        if doorbell_each:
            await env.doorbell()
    await env.doorbell()
    return jobs


def random_timing(generator):
    """Random latencies, and stalls or gaps on every channel of the manager port."""
    high = int(generator.choice([1, 8, 40, 120]))
    return MemoryTiming(read_latency=(1, high), write_latency=(1, high),
                        ar_stall=int(generator.integers(0, 70)), aw_stall=int(generator.integers(0, 70)),
                        w_stall=int(generator.integers(0, 70)), r_gap=int(generator.integers(0, 60)),
                        b_gap=int(generator.integers(0, 60)), reorder=True, interleave=bool(generator.integers(2)))


def log_jobs(jobs):
    """Call it after the jobs are placed: a job's first expectation() decides whether it keeps the model trace."""
    touched = set()
    statuses = {}
    for work in jobs:
        d = work.descriptor
        result = work.expectation()
        statuses[result.status] = statuses.get(result.status, 0) + 1
        if result.decoded:
            touched.add((mother_length(d.k_size, d.e_size), mode(d.k_size, d.e_size), d.list_size, int(d.ilv),
                         d.crc_length))
    cocotb.log.info(f"{len(jobs)} jobs, statuses {statuses}, {len(touched)} (N, mode, L, ilv, CRC) combinations")
    cocotb.log.info(f"combinations: {sorted(touched)}")


# cases
BOUNDARY_SETS = [[(18, 6), (25, 6), (371, 11)], [(31, 11), (100, 11), (1023, 11)]]


async def boundary_codes(dut, part):
    """Every N at E = N - 1, N and N + 1, the puncture and shorten boundary, E = K and E at the segmentation
    limit, for CRC-6 and CRC-11 at the edges of A, at every list size with ilv 0 and 1, K changing every job.
    The codes are split over two cases, and the second also has the largest E."""
    seed = 301 + part
    env, generator = await start_env(dut, seed, watchdog_cycles=2_000_000, ring_size=8)
    jobs = []
    index = 0
    for k_size, crc_length in BOUNDARY_SETS[part]:
        for e_size in boundary_lengths(k_size, k_size - crc_length, e_limit=1100):
            list_size = LIST_SIZES[index % 4]
            ilv = (index // 4) % 2 == 1
            snr = float(generator.choice([1.0, 4.0, 8.0]))
            jobs.append(make_job(generator, k_size, e_size, crc_length=crc_length, ilv=ilv, list_size=list_size,
                                 ebn0_db=snr))
            index += 1
    if part == 1:
        # the largest E with and without the interleaver
        for ilv in (False, True):
            jobs.append(make_job(generator, 31, E_MAX, crc_length=11, ilv=ilv, list_size=8, ebn0_db=-8.0))
    await submit(env, jobs)
    log_jobs(jobs)
    await env.finish()


@cocotb.test()
async def boundary_codes_set_1(dut):
    await boundary_codes(dut, 0)


@cocotb.test()
async def boundary_codes_set_2(dut):
    await boundary_codes(dut, 1)


@cocotb.test()
async def random_ring_with_stalls(dut):
    """Random jobs, invalid and segmented descriptors among them, on a small ring with random doorbells, with
    the memory timing changed every few jobs and stalls on every channel."""
    env, generator = await start_env(dut, 302, timing=MemoryTiming.random(), axil_gaps=30, watchdog_cycles=2_000_000,
                                     ring_size=5)
    jobs = []
    for group in range(6):
        env.memory.timing = random_timing(generator)
        batch = [random_job(generator) for _ in range(int(generator.integers(1, 6)))]
        jobs += batch
        await submit(env, batch, doorbell_each=bool(generator.integers(2)))
        if generator.random() < 0.5:
            await env.wait_consumed(timeout=400_000)
    log_jobs(jobs)
    await env.finish()


async def register_traffic(env, generator, stop, counts):
    """Reads of every register, and writes that the engine must refuse or that change nothing it runs on."""
    readable = [REGS.LMT_STATUS, REGS.LMT_ERR, REGS.LMT_IRQ_STATUS, REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_CTRL,
                REGS.LMT_UL_RING_BASE, REGS.LMT_UL_RING_SIZE, REGS.LMT_UL_PROD_IDX, REGS.LMT_UL_CONS_IDX]
    while not stop():
        draw = generator.random()
        if draw < 0.4:
            await env.read_constant(generator, CONSTANT_REGISTERS)
        elif draw < 0.6:
            offset, data = await env.read_any(generator, readable)
            if offset == REGS.LMT_UL_RING_SIZE and data & 0xFFFF != env.ring_size:
                env._error(f"RING_SIZE read {data:#x} during decoding, ring of {env.ring_size}")
        elif draw < 0.7:
            # ring registers are locked while enabled
            offset = int(generator.choice([REGS.LMT_UL_RING_BASE, REGS.LMT_UL_RING_SIZE]))
            response = await env.write(offset, int(generator.integers(0, 1 << 32)) & ~0x1F)
            if response != AXIL_SLVERR:
                env._error(f"write of {offset:#05x} while enabled answered {response}")
            counts["refused"] += 1
        elif draw < 0.75:
            response = await env.write(REGS.LMT_UL_PROD_IDX, env.ring_size + int(generator.integers(0, 100)))
            if response != AXIL_SLVERR:
                env._error(f"PROD_IDX write of S or more answered {response}")
            counts["refused"] += 1
        elif draw < 0.85:
            # the doorbell again at its current value; place() writes memory before the producer index moves
            await env.write_ok(REGS.LMT_UL_PROD_IDX, env.producer)
            counts["doorbells"] += 1
        elif draw < 0.9:
            # RESTART while not halted is ignored
            await env.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE | REGS.LMT_UL_CTRL_RESTART)
            counts["restarts"] += 1
        elif draw < 0.95:
            await env.write_ok(REGS.LMT_IRQ_ENABLE, int(generator.integers(0, 4)))
            await env.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_UL_IRQ_DONE)
        else:
            for name in ("LMT_ID", "LMT_STATUS", "LMT_UL_CONS_IDX"):
                await env.write_ok(getattr(REGS, name), 0xFFFFFFFF)
        counts["accesses"] += 1
        await env.cycles(int(generator.integers(1, 40)))


@cocotb.test()
async def registers_during_decoding(dut):
    """Register traffic of every kind while random jobs run: refused ring writes, PROD_IDX out of range, the
    doorbell rung again, RESTART while running, interrupt enables, and writes to read-only registers."""
    env, generator = await start_env(dut, 303, timing=MemoryTiming.random(latency=(1, 20), stall=20, gap=20),
                                     axil_gaps=20, watchdog_cycles=2_000_000, ring_size=6)
    done = []
    counts = {"accesses": 0, "refused": 0, "doorbells": 0, "restarts": 0}
    traffic = cocotb.start_soon(register_traffic(env, np.random.default_rng(3030), lambda: done, counts))
    jobs = [random_job(generator, long_percent=0) for _ in range(24)]
    await submit(env, jobs)
    await env.wait_consumed(timeout=600_000)
    done.append(True)
    await traffic
    log_jobs(jobs)
    cocotb.log.info(f"register traffic: {counts}")
    await env.write_ok(REGS.LMT_IRQ_ENABLE, 0)
    await env.finish()
    await env.expect_error_bits(REGS.LMT_UL_ERR_REG_BUSY if counts["refused"] else 0)


@cocotb.test()
async def enable_toggled_in_traffic(dut):
    """ENABLE cleared and set again at random points of random traffic; fetched jobs finish, and the ring
    resumes where it stopped."""
    env, generator = await start_env(dut, 304, timing=MemoryTiming.random(latency=(1, 30), stall=30, gap=20),
                                     watchdog_cycles=2_000_000, ring_size=7)
    jobs = []
    for _ in range(4):
        batch = [random_job(generator, long_percent=0) for _ in range(int(generator.integers(2, 6)))]
        jobs += batch
        await submit(env, batch)
        await env.cycles(int(generator.integers(0, 3000)))
        await env.enable(False)
        await env.cycles(int(generator.integers(0, 4000)))
        await env.poll()
        await env.enable(True)
    log_jobs(jobs)
    await env.finish()


async def first_cycle_accesses(env, generator):
    """A register read and a ring set-up presented in the first cycle after rst_n rises."""
    read = cocotb.start_soon(env.axil.read(REGS.LMT_STATUS, delay=0))
    write = cocotb.start_soon(env.axil.write(REGS.LMT_UL_RING_BASE, env.ring_base, delay=0))
    data, response = await read
    if (data, response) != (0, OKAY):
        env._error(f"STATUS {data:#x} ({response}) in the first cycle after reset")
    response = await write
    if response != OKAY:
        env._error(f"RING_BASE written in the first cycle after reset answered {response}")


@cocotb.test()
async def resets_in_traffic(dut):
    """Resets at random points of random traffic under random memory timing, each followed by accesses in the
    first cycle after reset and a new ring, and a last ring that must drain."""
    env, generator = await start_env(dut, 305, timing=MemoryTiming.random(latency=(1, 30), stall=30, gap=20),
                                     watchdog_cycles=2_000_000, ring_size=6)
    jobs = []
    for _ in range(5):
        env.memory.timing = random_timing(generator)
        batch = [random_job(generator, long_percent=0) for _ in range(int(generator.integers(1, 5)))]
        jobs += batch
        await submit(env, batch)
        await env.cycles(int(generator.integers(0, 5000)))
        await env.reset(settle=False)
        await first_cycle_accesses(env, generator)
        await env.setup_ring(int(generator.integers(2, 9)))
    batch = [random_job(generator, long_percent=0) for _ in range(6)]
    jobs += batch
    await submit(env, batch)
    log_jobs(jobs)
    await env.finish()


@cocotb.test()
async def short_jobs_alternating_codes(dut):
    """Short jobs (N = 32 and 64) whose code repeats or changes in patterns, at every list size and ilv, with
    fast reads and slow write responses, so that decoded jobs queue up for write-back while tables are reused
    and rebuilt."""
    timing = MemoryTiming(read_latency=(1, 3), write_latency=(20, 90), aw_stall=30, w_stall=30, b_gap=50)
    env, generator = await start_env(dut, 306, timing=timing, watchdog_cycles=2_000_000, ring_size=16)
    codes = [(18, 6, 18), (18, 6, 32), (25, 6, 31), (25, 6, 40), (31, 11, 32), (31, 11, 33), (40, 11, 64),
             (40, 11, 100)]
    jobs = []
    while len(jobs) < 48:
        k_size, crc_length, e_size = codes[int(generator.integers(len(codes)))]
        for _ in range(int(generator.choice([1, 1, 2, 3]))):
            kind = str(generator.choice(["ideal", "awgn", "noise"], p=[0.4, 0.4, 0.2]))
            jobs.append(make_job(generator, k_size, e_size, crc_length=crc_length, ilv=bool(generator.integers(2)),
                                 list_size=int(generator.choice(LIST_SIZES)), kind=kind, ebn0_db=2.0))
    await submit(env, jobs[:48])
    log_jobs(jobs[:48])
    await env.finish()


# wide gathers: ilv = 1 at N = 512 and 1,024 near the largest E
async def last_llr_beat(env, work, taken):
    """Returns at the falling edge of the cycle in which the job's last LLR beat is on the bus with rready high,
    or, with taken, at the falling edge after the rising edge that took it."""
    end = work.window.llr_end
    while True:
        await FallingEdge(env.clock)
        final = [burst for burst in env.memory.read_log[-8:] if burst.ident == LLR_ID and burst.end == end]
        if taken:
            if final and final[-1].done_cycle is not None:
                return
            continue
        beat = env.memory.r_beat
        if beat is not None and beat.ident == LLR_ID and beat.end == end and beat.sent == beat.beats - 1 \
                and int(env.dut.m_axi_rready.value):
            return


async def ring_in_first_cycle(env, jobs, size):
    """After env.reset(settle=False): the jobs are in memory, and the ring set-up and doorbell go out as fast as
    the register port takes them, the first write and a STATUS read presented in the first cycle after rst_n
    rises. Returns that cycle."""
    env.ring_size = size
    env.producer = env.consumer = 0
    for work in jobs:
        env.place(work)
    rise = env.cycle
    read = cocotb.start_soon(env.axil.read(REGS.LMT_STATUS, delay=0, ready_delay=0))
    for offset, value in ((REGS.LMT_UL_RING_BASE, env.ring_base), (REGS.LMT_UL_RING_SIZE, size),
                          (REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE), (REGS.LMT_UL_PROD_IDX, env.producer)):
        response = await env.axil.write(offset, value, delay=0, ready_delay=0)
        if response != OKAY:
            env._error(f"write of {value:#x} to {offset:#05x} after reset answered {response}")
    data, response = await read
    if (data, response) != (0, OKAY):
        env._error(f"STATUS {data:#x} ({response}) in the first cycle after reset")
    return rise


def wide_job(generator, k_size, e_size, list_size, ilv=True, **options):
    options.setdefault("ebn0_db", 1.0)
    crc_length = 6 if k_size - 6 <= 19 else 11
    return make_job(generator, k_size, e_size, crc_length=crc_length, ilv=ilv, list_size=list_size, **options)


# (K, E, L) of the job cut by the reset, when, and (K, E, L) of the job started at once after it, of the other
# N. "presented" resets while the last LLR beat is on the bus, so it is never taken, "taken" half a cycle after the
# edge that took it, and a number that many cycles after that edge.
RESET_POINTS = [
    ((361, 8192, 8), "presented", (64, 8185, 2)),
    ((64, 8192, 4), "taken", (361, 8192, 2)),
    ((361, 8190, 2), 30, (64, 4100, 1)),
    ((64, 8000, 8), 150, (300, 5000, 1)),
    ((330, 8192, 4), 400, (40, 2000, 1)),
]


@cocotb.test()
async def reset_after_last_llr_beat(dut):
    """Resets of an ilv = 1 job at N = 1,024 or 512 and E near 8,192 in the cycle of its last LLR beat and
    between that beat and its result, each followed by a ring of one large ilv = 1 job of the other N that is set
    up from the first cycle after reset."""
    env, generator = await start_env(dut, 311, ring_size=4, timing=MemoryTiming(), watchdog_cycles=200_000)
    for (k_size, e_size, list_size), when, after in RESET_POINTS:
        victim = wide_job(generator, k_size, e_size, list_size)
        n_size = mother_length(k_size, e_size)
        await env.submit([victim])
        await last_llr_beat(env, victim, taken=when != "presented")
        if isinstance(when, int):
            await env.cycles(when)
        written = env.result_writes(victim)
        assert not written, f"{victim.label()}: result written before the reset ({when}): {written[0]}"
        final = max(env.llr_reads(victim), key=lambda burst: burst.end)
        await env.reset(settle=False)
        if when == "presented" and final.done_cycle is not None:
            env._error(f"{victim.label()}: the last LLR beat was taken at {final.done_cycle} under reset")

        follower = wide_job(generator, *after, ebn0_db=2.0)
        assert {n_size, mother_length(*after[:2])} == {512, 1024}, follower.label()
        rise = await ring_in_first_cycle(env, [follower], 4)
        await env.finish()
        fetch = min(burst.accept_cycle for burst in env.descriptor_reads(follower) if burst.accept_cycle >= rise)
        cocotb.log.info(f"reset of {victim.label()} N {n_size} at '{when}' after its last LLR beat; "
                        f"{follower.label()} fetched {fetch - rise} cycles after rst_n rose, status "
                        f"{follower.expectation().status:#04x}")
    counts = env.trace.counts
    assert counts["cut by a reset"] + counts["followed"] >= len(RESET_POINTS), counts


# N = 1,024, 256, 512 and 32 in turn, ilv 0 and 1, E from the smallest to 8,192
ALTERNATING_GROUPS = [
    [(361, 8192, 1, 4), (32, 300, 0, 2), (64, 8192, 1, 4), (18, 32, 1, 1), (500, 900, 1, 2), (31, 32, 0, 8),
     (100, 400, 1, 2)],
    [(32, 5000, 1, 1), (120, 1600, 0, 4), (25, 300, 1, 2), (50, 7000, 1, 8), (25, 31, 0, 2), (330, 8191, 1, 1),
     (40, 4100, 0, 4), (200, 5000, 1, 2)],
]


@cocotb.test()
async def wide_and_narrow_gathers_alternating(dut):
    """Back-to-back jobs whose N cycles through 1,024, 256, 512 and 32 with ilv 0 and 1, so a wide gather is
    followed at once by a narrow one and the reverse. The first group runs on a fast memory, the second with
    random read latency, R and B gaps and AR, AW and W stalls."""
    env, generator = await start_env(dut, 312, ring_size=8, timing=MemoryTiming(), watchdog_cycles=400_000)
    timings = [MemoryTiming(),
               MemoryTiming(read_latency=(1, 60), write_latency=(1, 60), ar_stall=20, aw_stall=40, w_stall=40,
                            r_gap=30, b_gap=40, reorder=True, interleave=True)]
    jobs = []
    for timing, group in zip(timings, ALTERNATING_GROUPS):
        env.memory.timing = timing
        batch = [wide_job(generator, k_size, e_size, list_size, ilv=bool(ilv), ebn0_db=float(generator.uniform(0, 4)))
                 for k_size, e_size, ilv, list_size in group]
        jobs += batch
        await submit(env, batch)
        await env.wait_consumed(timeout=200_000)
    lengths = [mother_length(work.descriptor.k_size, work.descriptor.e_size) for work in jobs]
    cocotb.log.info(f"mother lengths in ring order: {lengths}")
    log_jobs(jobs)
    await env.finish()


async def wait_room(env):
    while env.pending() >= env.ring_size - 1:
        await env.doorbell()
        await env.poll()
        await env.cycles(48)


@cocotb.test()
async def wide_gathers_on_a_wrapping_ring(dut):
    """Large ilv = 1 jobs on a ring of three across a 4 KB page, LLR spans starting one, fifteen and 257 beats
    before a page, and jobs at N = 512 and 1,024 whose LLR address is not 8-byte aligned, which must be rejected
    with status 0x10 and no LLR read."""
    env, generator = await start_env(dut, 313, ring_size=3, timing=MemoryTiming(read_latency=(1, 6), r_gap=10),
                                     watchdog_cycles=300_000)
    await env.enable(False)
    await env.setup_ring(3, base=0x0004_0FC0)
    plan = [((361, 8192, 2), {"llr_page_offset": 8}), ((64, 8192, 4), {"misalign": 3}),
            ((60, 6000, 2), {"llr_page_offset": 120}), ((361, 8192, 1), {"misalign": 7}),
            ((300, 5000, 4), {"llr_page_offset": 2056}), ((18, 32, 1), {}), ((361, 8192, 4), {"llr_page_offset": 8})]
    jobs = []
    for (k_size, e_size, list_size), placement in plan:
        work = wide_job(generator, k_size, e_size, list_size, ebn0_db=2.0)
        await wait_room(env)
        misalign = placement.pop("misalign", 0)
        if misalign:
            placement["llr_address"] = env._llr_address(e_size) + misalign
        env.place(work, **placement)
        await env.doorbell()
        jobs.append(work)
    await env.finish()
    log_jobs(jobs)
    for work in jobs:
        if work.descriptor.llr_address % 8:
            assert work.expectation().status == 0x10, work.label()
            assert not env.llr_reads(work), f"{work.label()}: LLRs read for a rejected descriptor"


@cocotb.test()
async def halt_and_enable_around_wide_gathers(dut):
    """ENABLE cleared half a cycle after the last LLR beat of an ilv = 1 job at N = 1,024, E = 8,192, with a
    large job behind it: jobs whose descriptor read had started complete, no other is fetched until ENABLE is
    set again. Then a result write error on such a job with an N = 512 ilv = 1 job gathering behind it, and
    RESTART during the drain, so both are decoded again."""
    env, generator = await start_env(dut, 314, ring_size=4, timing=MemoryTiming(), watchdog_cycles=300_000)

    # enable cleared at the last beat
    jobs = [wide_job(generator, 361, 8192, 4), wide_job(generator, 64, 4000, 2), wide_job(generator, 18, 32, 1)]
    await env.submit(jobs)
    await last_llr_beat(env, jobs[0], taken=True)
    await env.enable(False)
    status = await wait_status(env, lambda status: not status["busy"], "idle with ENABLE clear", timeout=40_000)
    fetched = [work for work in jobs if env.descriptor_reads(work)]
    done = [work for work in jobs if work.checked]
    cocotb.log.info(f"ENABLE cleared: {len(fetched)} job(s) fetched, {len(done)} done, STATUS {status['raw']:#x}")
    assert done == fetched, f"{len(fetched)} job(s) fetched but {len(done)} done with ENABLE clear"
    assert not status["enabled"] and not status["halted"], f"STATUS {status['raw']:#010x}"
    await env.cycles(200)
    assert len([work for work in jobs if env.descriptor_reads(work)]) == len(fetched), \
        "a descriptor was fetched with ENABLE clear"
    await env.enable(True)
    await env.finish()

    # result write error, drain and restart
    failing, behind = wide_job(generator, 361, 8192, 2), wide_job(generator, 64, 6000, 2)
    env.place(failing)
    env.place(behind)
    start = failing.window.result_start
    rule = env.memory.inject("write", SLVERR, start=start, end=start + 8, count=1)
    await env.doorbell()
    status = await wait_status(env, lambda status: status["halted"], "halt", timeout=40_000)
    gathered = [burst.done_cycle for burst in env.llr_reads(behind)]
    cocotb.log.info(f"halt at ring index {status['index']}, cause {status['cause']}, busy {status['busy']}, "
                    f"{len(gathered)} LLR burst(s) of the job behind read by then")
    assert status["cause"] == 2 and status["index"] == failing.ring_index, f"STATUS {status['raw']:#010x}"
    assert rule.hits == 1
    if not status["busy"]:
        cocotb.log.warning("the drain had ended before RESTART")
    await env.restart()
    await env.finish()
    assert len(env.descriptor_reads(failing)) == 2 and len(env.descriptor_reads(behind)) >= 2
    assert await env.error_bits() == REGS.LMT_UL_ERR_HALT


# soak, outside CI
async def soak(dut, seed, count):
    env, generator = await start_env(dut, seed, timing=MemoryTiming.random(), axil_gaps=int(seed % 3) * 20,
                                     watchdog_cycles=400_000_000, ring_size=8)
    jobs = []
    while len(jobs) < count:
        if generator.random() < 0.3:
            env.memory.timing = random_timing(generator)
        batch = [random_job(generator) for _ in range(int(generator.integers(1, 12)))]
        jobs += batch
        await submit(env, batch, doorbell_each=bool(generator.integers(2)))
        draw = generator.random()
        if draw < 0.05:
            await env.cycles(int(generator.integers(0, 5000)))
            await env.reset(settle=False)
            await first_cycle_accesses(env, generator)
            await env.setup_ring(int(generator.integers(2, 17)))
        elif draw < 0.1:
            await env.enable(False)
            await env.cycles(int(generator.integers(0, 4000)))
            await env.poll()
            await env.enable(True)
        elif draw < 0.4:
            await env.wait_consumed(timeout=2_000_000)
            env.check()
            cocotb.log.info(f"soak: {len(jobs)} jobs placed at cycle {env.cycle}")
    log_jobs(jobs)
    await env.finish()


SOAK_JOBS = int(os.environ.get("LMT_SOAK_JOBS", "600"))


@cocotb.test()
async def soak_seed_2001(dut):
    await soak(dut, 2001, SOAK_JOBS)


@cocotb.test()
async def soak_seed_2002(dut):
    await soak(dut, 2002, SOAK_JOBS)


@cocotb.test()
async def soak_seed_2003(dut):
    await soak(dut, 2003, SOAK_JOBS)


CASES = [
    "boundary_codes_set_1",
    "boundary_codes_set_2",
    "random_ring_with_stalls",
    "registers_during_decoding",
    "enable_toggled_in_traffic",
    "resets_in_traffic",
    "short_jobs_alternating_codes",
    "reset_after_last_llr_beat",
    "wide_and_narrow_gathers_alternating",
    "wide_gathers_on_a_wrapping_ring",
    "halt_and_enable_around_wide_gathers",
]

SOAK_CASES = ["soak_seed_2001", "soak_seed_2002", "soak_seed_2003"]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_ul_stress(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)


@pytest.mark.soak
@pytest.mark.parametrize("case", marked(SOAK_CASES, XFAIL))
def test_ul_soak(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
