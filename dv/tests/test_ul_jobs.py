"""lmt_ul top level: decoded jobs from the descriptor ring, against the model."""

import json

import numpy as np
import pytest

import cocotb
from py3gpp import nrPolarDecode, nrRateRecoverPolar

from lmt_model import channel, construct, decoder, encode, ratemat

import build
from axi4_mem import DECERR, LLR_ID, SLVERR
from core_trace import print_report
from regs import REGS
from ul_env import LEAVES, MemoryTiming, make_job, mode, mother_length, start_env

TOP = "lmt_ul"
BUILD = "tb_ul_jobs"
MODULE = __name__.rsplit(".", 1)[-1]

LATENCY_TARGET = 1600
TARGET_JOBS = [(120, 1600, 11), (370, 1600, 11), (512, 1060, 11)]
REPORT = build.build_dir(BUILD) / "perf"


def crc_for(k_size):
    return 6 if k_size - 6 <= 19 else 11


def job(generator, k_size, e_size, **options):
    options.setdefault("crc_length", crc_for(k_size))
    return make_job(generator, k_size, e_size, **options)


# codes across N and the rate-matching modes, with E around N and K near N
RANGE_CODES = [
    (18, 18), (18, 33), (25, 31), (31, 32), (31, 33),
    (18, 42), (25, 63), (25, 65), (40, 63), (32, 63), (32, 65), (63, 64),
    (18, 75), (38, 65), (25, 127), (40, 129), (64, 127), (64, 129), (120, 128),
    (18, 147), (66, 147), (40, 255), (128, 255), (128, 257), (250, 256),
    (38, 290), (129, 291), (40, 511), (40, 513), (256, 511), (256, 513), (500, 512),
    (66, 579), (255, 579), (66, 1026), (512, 1023), (512, 1025), (1000, 1024), (1023, 1087),
    (120, 1600), (370, 1600), (512, 1060), (40, 8192), (200, 5000),
]


async def run_jobs(env, jobs, **placement):
    await env.submit(jobs, **placement)
    await env.finish()


@cocotb.test()
async def firmware_example(dut):
    """K = 120, E = 1,600, CRC-11, ilv = 0 at L = 1, clean and noisy."""
    env, generator = await start_env(dut, 1, irq=True)
    jobs = [job(generator, 120, 1600, kind="ideal", name="noise-free"),
            job(generator, 120, 1600, ebn0_db=3.0, name="awgn"),
            job(generator, 120, 1600, ebn0_db=-3.0, name="low snr")]
    await run_jobs(env, jobs)
    assert jobs[0].expectation().status == 0x00

    # DONE interrupt
    assert int(dut.irq.value) == 1, "irq low after jobs completed with DONE enabled"
    assert await env.irq_bits() == REGS.LMT_UL_IRQ_DONE
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq high after IRQ_STATUS.DONE was cleared"
    await run_jobs(env, [job(generator, 40, 100)])
    assert int(dut.irq.value) == 1


@cocotb.test()
async def code_range(dut):
    """Every (N, mode) of the uplink range, E just above and below N, K near N."""
    env, generator = await start_env(dut, 2, watchdog_cycles=600_000, ring_size=8)
    jobs = []
    for k_size, e_size in RANGE_CODES:
        ebn0 = float(generator.choice([1.0, 3.0, 6.0]))
        jobs.append(job(generator, k_size, e_size, ebn0_db=ebn0,
                        name=f"N {mother_length(k_size, e_size)} {mode(k_size, e_size)}"))
    await run_jobs(env, jobs)


@cocotb.test()
async def crc6_jobs(dut):
    """CRC-6 codes for every A from 12 to 19."""
    env, generator = await start_env(dut, 3)
    jobs = [job(generator, a_size + 6, int(e_size), crc_length=6, ebn0_db=2.0)
            for a_size, e_size in zip(range(12, 20), generator.integers(25, 600, size=8))]
    jobs.append(job(generator, 25, 1025, crc_length=6, ebn0_db=-4.0, name="low snr"))
    await run_jobs(env, jobs)


@cocotb.test()
async def saturated_llrs(dut):
    """Equal-magnitude saturated LLRs, all-zero LLRs and bytes outside [-31, 31]."""
    env, generator = await start_env(dut, 4)
    jobs = []
    for k_size, e_size in [(120, 1600), (40, 63), (250, 256), (63, 64), (512, 1023), (25, 127)]:
        jobs.append(job(generator, k_size, e_size, kind="ideal", name="+-31"))
    jobs.append(job(generator, 64, 200, kind="zero", name="all zero"))
    jobs.append(job(generator, 64, 1100, kind="zero", name="all zero, repetition"))
    jobs.append(job(generator, 100, 700, kind="noise", name="random bytes"))
    jobs.append(job(generator, 300, 900, raw_scale=60.0, ebn0_db=2.0, name="bytes past +-31"))
    jobs.append(job(generator, 60, 3000, raw_scale=60.0, ebn0_db=-6.0, name="repetition past +-31"))
    await run_jobs(env, jobs)


@cocotb.test()
async def random_memory(dut):
    """Random jobs with random memory latency, stalls, gaps and read reordering between IDs."""
    env, generator = await start_env(dut, 5, timing=MemoryTiming.random(), axil_gaps=30, watchdog_cycles=800_000,
                                     ring_size=6)
    jobs = []
    for _ in range(24):
        crc_length = int(generator.choice([6, 11], p=[0.2, 0.8]))
        a_size = int(generator.integers(12, 20)) if crc_length == 6 else int(generator.integers(20, 360))
        k_size = a_size + crc_length
        e_size = int(generator.integers(k_size, 2400))
        jobs.append(job(generator, k_size, e_size, crc_length=crc_length, ebn0_db=float(generator.uniform(-1, 6))))
    await run_jobs(env, jobs)
    cocotb.log.info(f"bursts answered out of order {env.memory.reordered}, "
                    f"LLR bursts outstanding at most {env.checker.max_outstanding.get(1, 0)}")


@cocotb.test()
async def interleaved_read_data(dut):
    """Read beats of descriptor and LLR bursts interleaved, as AXI4 allows between IDs."""
    timing = MemoryTiming.random(latency=(1, 12), stall=20, gap=10, interleave=True)
    env, generator = await start_env(dut, 6, timing=timing, watchdog_cycles=400_000)
    jobs = [job(generator, int(k), int(e), ebn0_db=4.0)
            for k, e in zip(generator.integers(31, 200, size=10), generator.integers(400, 3000, size=10))]
    await run_jobs(env, jobs)
    # the block need not overlap descriptor and LLR reads, so this is reported rather than required
    cocotb.log.info(f"read beats interleaved between bursts {env.memory.interleaved}, "
                    f"bursts answered out of order {env.memory.reordered}")


async def back_to_back_low_half(dut, list_size):
    env, generator = await start_env(dut, 7)
    pairs = [((250, 256), (31, 600)), ((500, 512), (18, 40)), ((120, 128), (40, 8192)),
             ((1000, 1024), (64, 108)), ((63, 64), (31, 32)), ((1023, 1087), (200, 1024))]
    jobs = []
    for first, second in pairs:
        jobs.append(job(generator, *first, ebn0_db=5.0, list_size=list_size, name="high rate"))
        jobs.append(job(generator, *second, ebn0_db=5.0, list_size=list_size, name="follower"))
    await run_jobs(env, jobs)


@cocotb.test()
async def traceback_overlap(dut):
    """A job with information bits in its low half, then one whose first leaf at bit 0 starts at once."""
    await back_to_back_low_half(dut, 1)


@cocotb.test()
async def traceback_overlap_list_size_8(dut):
    """The same pairs at L = 8, where the traceback walks eight-way slot logs."""
    await back_to_back_low_half(dut, 8)


# Jobs of one group go out with one doorbell, so each job after the first is validated while the job before it
# decodes. K changes at every step, and CRC-6 and CRC-11 jobs alternate in the longer group.
HANDOVER_GROUPS = [
    [(370, 1600, {}), (120, 1600, {})],
    [(200, 600, {}), (25, 100, {})],
    [(120, 1600, {}), (370, 1600, {}), (18, 60, {}), (512, 1060, {}), (24, 40, {}), (1000, 1087, {"ebn0_db": 7.0}),
     (64, 3000, {}), (31, 64, {})],
    [(370, 1600, {"ilv": True}), (120, 1600, {"ilv": True}), (21, 200, {"ilv": True})],
]


async def column_handover(dut, list_size):
    env, generator = await start_env(dut, 16 + list_size, watchdog_cycles=600_000)
    followed = 0
    for group in HANDOVER_GROUPS:
        jobs = []
        for k_size, e_size, options in group:
            options = dict(options)
            options.setdefault("ebn0_db", 5.0)
            jobs.append(job(generator, k_size, e_size, list_size=list_size, **options))
        await run_jobs(env, jobs)

        # a wrong column makes a correct codeword fail its CRC, so every job must pass in the model
        for work in jobs:
            assert work.expectation().status == 0x00, f"{work.label()}: the model fails the CRC at this SNR"

        # the next job's LLR fetch starts before this job's record is written
        for first, second in zip(jobs, jobs[1:]):
            fetch = min(burst.accept_cycle for burst in env.llr_reads(second))
            descriptor = min(burst.accept_cycle for burst in env.descriptor_reads(second))
            record = min(burst.first_activity for burst in env.result_writes(first))
            last_beat = max(first.window.llr_last_cycles)
            cocotb.log.info(f"{first.label()} then {second.label()}: descriptor read at {descriptor}, "
                            f"LLR fetch at {fetch}, last LLR beat of the first job at {last_beat}, "
                            f"its record at {record}")
            assert fetch < record, \
                f"{second.label()}: LLR fetch at cycle {fetch}, after the record of {first.label()} at {record}"

        followed += len(jobs)
        assert env.trace.counts["followed"] == followed and not env.trace.skipped, \
            f"the trace monitor followed {env.trace.counts['followed']} of {followed} jobs, skipped {env.trace.skipped}"


@cocotb.test()
async def column_handover_l1(dut):
    """Jobs of different K back to back, each validated while the one before it decodes, at L = 1."""
    await column_handover(dut, 1)


@cocotb.test()
async def column_handover_l8(dut):
    """The same groups at L = 8, where the first job of a pair decodes longest."""
    await column_handover(dut, 8)


@cocotb.test()
async def ring_wrap(dut):
    """Small rings that wrap several times, with the doorbell rung per job and in groups."""
    env, generator = await start_env(dut, 8, ring_size=3)
    jobs = [job(generator, int(k), int(e), ebn0_db=4.0)
            for k, e in zip(generator.integers(31, 100, size=9), generator.integers(100, 700, size=9))]
    await env.submit(jobs, doorbell_each=True)
    await env.finish()

    await env.enable(False)
    await env.setup_ring(2, base=0x0004_0FC0)
    jobs = [job(generator, int(k), int(e), ebn0_db=4.0)
            for k, e in zip(generator.integers(31, 100, size=5), generator.integers(100, 700, size=5))]
    await run_jobs(env, jobs)


@cocotb.test()
async def placement_and_pages(dut):
    """LLR spans and result records across 4 KB boundaries, and result and status address bits [2:0] set."""
    env, generator = await start_env(dut, 9, timing=MemoryTiming.random(latency=(1, 6), stall=20, gap=10))
    for llr_offset, result_offset, low_bits in [(8, 16, 0), (16, 8, 5), (120, 64, 7), (128, 136, 3), (4088, 4096, 1)]:
        work = job(generator, 1000, 1024, ebn0_db=5.0) if result_offset > 64 else job(generator, 90, 2000)
        await env.submit([work], llr_page_offset=llr_offset, result_page_offset=result_offset,
                         result_low_bits=low_bits, status_low_bits=low_bits)
    await env.finish()


async def decode_with(dut, seed, specs):
    env, generator = await start_env(dut, seed, watchdog_cycles=600_000)
    jobs = []
    for spec in specs:
        k_size, e_size = spec[:2]
        options = spec[2] if len(spec) > 2 else {}
        jobs.append(job(generator, k_size, e_size, **options))
    await run_jobs(env, jobs)


@cocotb.test()
async def ilv_decode(dut):
    """ilv = 1 decodes at E = 8,192, 7,801 and small E, and with six copies a position at E = 3,000."""
    ilv = {"ilv": True, "ebn0_db": 3.0}
    await decode_with(dut, 11, [(40, 8192, ilv), (300, 7801, ilv), (200, 1000, ilv), (18, 25, ilv),
                                (31, 32, ilv), (64, 91, ilv), (120, 1600, ilv), (64, 3000, ilv)])


@cocotb.test()
async def list_sizes(dut):
    """List sizes 2, 4 and 8 against the model at the same list size."""
    specs = []
    for list_size in (2, 4, 8):
        low = {"list_size": list_size, "ebn0_db": 0.5}
        specs += [(120, 1600, low), (40, 300, low), (500, 1024, low), (21, 60, low)]
    await decode_with(dut, 12, specs)


@cocotb.test()
async def ilv_mixed_list_sizes(dut):
    """ilv = 1 and ilv = 0 jobs alternating at every list size, with AXI backpressure and read-data gaps."""
    timing = MemoryTiming.random(latency=(1, 24), stall=30, gap=30)
    env, generator = await start_env(dut, 13, timing=timing, axil_gaps=20, watchdog_cycles=900_000, ring_size=6)
    codes = [(120, 1600), (40, 300), (370, 1600), (64, 3000), (25, 70), (512, 1060), (200, 8192), (31, 32)]
    jobs = []
    for list_size in (1, 2, 4, 8):
        for index, (k_size, e_size) in enumerate(codes):
            ilv = (index + list_size) % 2 == 0
            jobs.append(job(generator, k_size, e_size, ilv=ilv, list_size=list_size,
                            ebn0_db=float(generator.uniform(0.5, 4.0))))
    await run_jobs(env, jobs)


def combining_order_job(generator, k_size, e_size, positions, wrong_late, name):
    """E a multiple of N, so every position has E / N copies. Each copy is the codeword's sign at 10, except at the
    given number of positions, which hold 31 of the wrong sign in all but two copies (the last copies in t when
    wrong_late, the first ones otherwise) and 31 of the right sign in those two."""
    work = job(generator, k_size, e_size, crc_length=11, ilv=True, list_size=8, kind="ideal", name=name)
    n_size = mother_length(k_size, e_size)
    plain, _ = encode.uci_encode(work.payload, e_size, 11, False)
    sign = 1 - 2 * plain[0].astype(np.int64)
    values = 10 * sign
    copies = e_size // n_size
    for position in generator.choice(n_size, positions, replace=False):
        for copy in range(copies):
            t = copy * n_size + position
            wrong = copy >= 2 if wrong_late else copy < copies - 2
            values[t] = -31 * sign[t] if wrong else 31 * sign[t]
    work.llrs = [int(values[index]) for index in encode.coded_bit_interleaver(e_size)]
    return work, values


@cocotb.test()
async def ilv_combining_order(dut):
    """ilv = 1 at E = 8,192 and N = 1,024, where the combining order decides the record.

    At ten positions, six copies of 31 with the wrong sign and two with the right sign sum to 65 against the codeword
    when the six come first in the combining order and to 124 when the two do. Combined from the last copy to the
    first, as specified, the first job decodes and the second fails its CRC, and in ascending order it is the other
    way round.
    """
    env, generator = await start_env(dut, 28, ring_size=4, watchdog_cycles=400_000)
    code = construct.build("ul", 361, 8192, 11)
    jobs = []
    for wrong_late, status, name in ((True, 0x00, "wrong copies last"), (False, 0x01, "wrong copies first")):
        work, deinterleaved = combining_order_job(generator, 361, 8192, 10, wrong_late, name)
        ascending = decoder.decode(code, ratemat.recover(code, deinterleaved[None, :], ilv=False), 8, LEAVES)
        passes_ascending = int(ascending.status[0]) == decoder.CRC_OK
        # with the trace, which the trace monitor takes from the same model run when the job is placed
        specified = work.expectation(trace=True).status
        assert specified == status and passes_ascending == (status != 0x00), \
            f"{work.label()}: status {specified:#04x} in the specified order, and the CRC " \
            f"{'passes' if passes_ascending else 'fails'} in ascending order, so the order does not decide the record"
        jobs.append(work)
    await run_jobs(env, jobs)


def coded_bit_interleave(bits):
    """38.212 section 5.4.1.3: row-wise into the upper-left triangle of T x T, column-wise out, NULLs skipped."""
    e_size = len(bits)
    side = 0
    while side * (side + 1) // 2 < e_size:
        side += 1
    rows = [[None] * side for _ in range(side)]
    k = 0
    for i in range(side):
        for j in range(side - i):
            if k < e_size:
                rows[i][j] = bits[k]
            k += 1
    out = []
    for j in range(side):
        for i in range(side - j):
            if rows[i][j] is not None:
                out.append(rows[i][j])
    return out


# E at and around triangle numbers, short and repeated codes, and the largest E
INTERLEAVER_CODES = [(18, 25), (20, 28), (20, 29), (31, 32), (40, 91), (40, 92), (64, 255), (120, 300),
                     (200, 301), (512, 1060), (120, 1600), (64, 3000), (300, 4095), (250, 4096), (40, 8128),
                     (100, 8129), (200, 8191), (40, 8192), (300, 8192)]


@cocotb.test()
async def interleaver_reference(dut):
    """LLRs interleaved by the testbench's own 38.212 interleaver decode to the payload that was sent."""
    env, generator = await start_env(dut, 14, watchdog_cycles=900_000)
    jobs = []
    for k_size, e_size in INTERLEAVER_CODES:
        work = job(generator, k_size, e_size, ilv=True, kind="ideal")
        plain, _ = encode.uci_encode(work.payload, e_size, work.descriptor.crc_length, False)
        sent = coded_bit_interleave([int(bit) for bit in plain[0]])
        model, _ = encode.uci_encode(work.payload, e_size, work.descriptor.crc_length, True)
        assert sent == [int(bit) for bit in model[0]], f"E {e_size}: the model's interleaver differs from 5.4.1.3"
        work.llrs = [int(value) for value in channel.ideal_llr(np.array(sent, dtype=np.uint8))]
        jobs.append(work)
    await run_jobs(env, jobs)
    for work in jobs:
        result = work.expectation()
        assert result.status == 0 and list(result.payload) == list(work.payload), \
            f"{work.label()}: the model does not return the sent payload"


# repetition at N = 512 and 1024, the codes py3gpp 0.6.0 can rate-recover
PY3GPP_CODES = [(64, 700), (150, 560), (120, 1600), (300, 1100), (500, 1060)]


def record_payload(env, work):
    a_size = work.descriptor.a_size
    words = env.memory.read_words(work.window.result_start, 1 + (a_size + 63) // 64)
    return [(words[1 + i // 64] >> (i % 64)) & 1 for i in range(a_size)]


@cocotb.test()
async def py3gpp_sc_reference(dut):
    """High-SNR repetition jobs at N = 512 and 1024: the block's payloads against py3gpp's own SC decoder."""
    env, generator = await start_env(dut, 15)
    jobs = [job(generator, k_size, e_size, crc_length=11, ebn0_db=6.0, list_size=list_size)
            for list_size in (1, 8) for k_size, e_size in PY3GPP_CODES]
    await run_jobs(env, jobs)
    for work in jobs:
        k_size, e_size = work.descriptor.k_size, work.descriptor.e_size
        n_size = mother_length(k_size, e_size)
        assert n_size in (512, 1024) and mode(k_size, e_size) == construct.REPETITION, (k_size, e_size)
        recovered = nrRateRecoverPolar(np.array(work.llrs, dtype=float), k_size, n_size, discardRepetition=False)
        # py3gpp decodes at N = 2^nmax
        reference = nrPolarDecode(recovered, k_size, e_size, 1, nmax=n_size.bit_length() - 1, iil=False, CRClen=11)
        reference = [int(bit) for bit in reference[: work.descriptor.a_size]]
        # py3gpp must return what was sent, or the comparison below checks nothing
        assert reference == [int(bit) for bit in work.payload], f"{work.label()}: py3gpp misses the payload sent"
        assert record_payload(env, work) == reference, f"{work.label()}: payload differs from nrPolarDecode"


# performance
async def measure(dut, seed, specs, label):
    """Each job alone on an idle core with a fast memory; writes a report for the pytest side."""
    (REPORT / f"{label}.json").unlink(missing_ok=True)
    env, generator = await start_env(dut, seed, watchdog_cycles=600_000)
    rows = []
    for spec in specs:
        k_size, e_size, crc_length = spec[:3]
        options = spec[3] if len(spec) > 3 else {}
        work = job(generator, k_size, e_size, crc_length=crc_length, ebn0_db=4.0, **options)
        await run_jobs(env, [work])
        rows.append({"k": k_size, "e": e_size, "n": mother_length(k_size, e_size),
                     "list": work.descriptor.list_size, "ilv": int(work.descriptor.ilv),
                     "latency": env.latency(work), "decode_cycles": env.decode_cycles(work)})
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / f"{label}.json").write_text(json.dumps(rows, indent=1))
    for row in rows:
        cocotb.log.info(f"K {row['k']} E {row['e']} N {row['n']} L {row['list']} ilv {row['ilv']}: "
                        f"last LLR beat to result response {row['latency']} cycles (target {LATENCY_TARGET}), "
                        f"decode {row['decode_cycles']} cycles")
    return rows


@cocotb.test()
async def perf_target_l1(dut):
    rows = await measure(dut, 20, TARGET_JOBS, "target_l1")
    late = [row for row in rows if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def perf_target_l8(dut):
    rows = await measure(dut, 21, [(*spec, {"list_size": 8}) for spec in TARGET_JOBS], "target_l8")
    late = [row for row in rows if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def perf_target_ilv(dut):
    specs = [(*spec, {"list_size": 8, "ilv": True}) for spec in TARGET_JOBS]
    rows = await measure(dut, 22, specs, "target_l8_ilv")
    late = [row for row in rows if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


STATED_JOBS = [(120, 1600, 11, {"ilv": True}), (370, 1600, 11, {}), (512, 1060, 11, {})]


@cocotb.test()
async def perf_target(dut):
    """The stated target at L = 8 with special leaves, each job on an idle core, then the three back to back."""
    (REPORT / "target.json").unlink(missing_ok=True)
    env, generator = await start_env(dut, 24, watchdog_cycles=600_000)

    def stated_jobs():
        return [job(generator, k_size, e_size, crc_length=crc_length, ebn0_db=4.0, list_size=8, **options)
                for k_size, e_size, crc_length, options in STATED_JOBS]

    alone = stated_jobs()
    for work in alone:
        await run_jobs(env, [work])
    together = stated_jobs()
    await run_jobs(env, together)

    rows = [{"k": work.descriptor.k_size, "e": work.descriptor.e_size, "n": mother_length(work.descriptor.k_size,
             work.descriptor.e_size), "list": 8, "ilv": int(work.descriptor.ilv), "latency": env.latency(work),
             "decode_cycles": env.decode_cycles(work), "back_to_back": env.latency(other)}
            for work, other in zip(alone, together)]
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / "target.json").write_text(json.dumps(rows, indent=1))
    for row in rows:
        cocotb.log.info(f"K {row['k']} E {row['e']} ilv {row['ilv']} L 8: last LLR beat to result response "
                        f"{row['latency']} cycles alone, {row['back_to_back']} back to back (target {LATENCY_TARGET})")
    late = [row for row in rows if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


# retries: the target job passing first time with flips = 8, and a job that fails every attempt
RETRY_JOB = (512, 1060)


@cocotb.test()
async def perf_retry(dut):
    """(512, 1,060) at L = 8 on an idle core: an input that passes at attempt 0, with flips = 0 and 8, which must
    both meet the target, and one that fails every attempt, with flips = 0 and 8, whose nine decodes are reported."""
    from test_ul_retry import find, first, never, retry_job

    (REPORT / "retry.json").unlink(missing_ok=True)
    env, generator = await start_env(dut, 25, watchdog_cycles=600_000)
    k_size, e_size = RETRY_JOB
    passing = find(generator, k_size, e_size, 8, first, 4.0, batch=8)
    failing = find(generator, k_size, e_size, 8, never, 0.5, batch=8)
    rows = []
    for item, flips in ((passing, 0), (passing, 8), (failing, 0), (failing, 8)):
        work = retry_job(generator, item, 8, flips)
        await run_jobs(env, [work])
        word0 = env.memory.read_words(work.window.result_start, 1)[0]
        rows.append({"k": k_size, "e": e_size, "n": mother_length(k_size, e_size), "list": 8, "ilv": 0,
                     "flips": flips, "attempt": (word0 >> REGS.LMT_UL_RES_ATTEMPT_SHIFT) & 0xF,
                     "status": word0 & 0xFF, "latency": env.latency(work), "decode_cycles": env.decode_cycles(work)})
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / "retry.json").write_text(json.dumps(rows, indent=1))
    for row in rows:
        cocotb.log.info(f"K {row['k']} E {row['e']} L 8 flips {row['flips']}: status {row['status']:#04x} at attempt "
                        f"{row['attempt']}, last LLR beat to result response {row['latency']} cycles, decode "
                        f"{row['decode_cycles']} cycles")
    assert [row["attempt"] for row in rows] == [0, 0, 0, 8], f"attempts {[row['attempt'] for row in rows]}"
    late = [row for row in rows[:2] if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    assert not late, f"a job passing first time over the {LATENCY_TARGET}-cycle target: {late}"


# ilv = 1 at the largest E, one job at a time on an idle engine
LARGEST_E = 8192
# the slowest decode over K = 65 to 370 at E = 8,192, ilv = 1, L = 8 (dv/tests/ul_decode_by_k.py, every tenth K
# and then every K around the peaks)
SLOWEST_K = 361


def magnitude_job(generator, k_size, e_size, magnitude=10, deviation=3.0, **options):
    """A codeword at the given LLR magnitude with Gaussian noise."""
    work = job(generator, k_size, e_size, kind="ideal", **options)
    bits, _ = encode.uci_encode(work.payload, e_size, work.descriptor.crc_length, work.descriptor.ilv)
    values = channel.ideal_llr(bits[0], magnitude) + generator.normal(0.0, deviation, e_size)
    work.llrs = [int(value) for value in np.rint(values)]
    return work


async def measure_ilv(dut, seed, k_size, e_size, label):
    """One CRC-11, ilv = 1, L = 8 job in a ring of 4 with a fast memory and no backpressure."""
    (REPORT / f"{label}.json").unlink(missing_ok=True)
    env, generator = await start_env(dut, seed, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    work = magnitude_job(generator, k_size, e_size, crc_length=11, ilv=True, list_size=8)
    await run_jobs(env, [work])
    row = {"k": k_size, "e": e_size, "n": mother_length(k_size, e_size), "list": 8, "ilv": 1,
           "latency": env.latency(work), "decode_cycles": env.decode_cycles(work)}
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / f"{label}.json").write_text(json.dumps([row], indent=1))
    cocotb.log.info(f"K {k_size} E {e_size} ilv 1 L 8: last LLR beat to result response {row['latency']} cycles "
                    f"(target {LATENCY_TARGET}), decode {row['decode_cycles']} cycles")
    assert row["latency"] is not None and row["latency"] <= LATENCY_TARGET, \
        f"over the {LATENCY_TARGET}-cycle target: {row}"


@cocotb.test()
async def perf_ilv_largest_e_k370(dut):
    """K = 370, the largest K that is not segmented at E = 8,192."""
    await measure_ilv(dut, 26, 370, LARGEST_E, "ilv_largest_e_k370")


@cocotb.test()
async def perf_ilv_largest_e_slowest_k(dut):
    """The K whose decode is slowest at E = 8,192, ilv = 1, L = 8."""
    await measure_ilv(dut, 27, SLOWEST_K, LARGEST_E, "ilv_largest_e_slowest_k")


# the slowest jobs of make perf-sweep
@cocotb.test()
async def perf_ilv_slowest_shortened(dut):
    """K = 620, E = 1,023, the slowest decode of every N = 1,024 code, with one position shortened."""
    await measure_ilv(dut, 46, 620, 1023, "ilv_slowest_shortened")


@cocotb.test()
async def perf_ilv_longest_gather(dut):
    """E = 8,133 at K = 361, where the row gather ends two cycles later than at E = 8,192."""
    await measure_ilv(dut, 47, SLOWEST_K, 8133, "ilv_longest_gather")


@cocotb.test()
async def perf_decode_by_length(dut):
    specs = [(25, 32, 6), (40, 64, 11), (60, 128, 11), (100, 256, 11), (200, 512, 11), (400, 1024, 11),
             (120, 1024, 11), (1000, 1024, 11)]
    await measure(dut, 23, specs, "decode_by_length")


# ilv = 1 at large E, L = 8: records against the model, and the latency target for every job on an idle core
def large_ilv_job(generator, k_size, e_size, **options):
    return magnitude_job(generator, k_size, e_size, crc_length=11, ilv=True, list_size=8, **options)


def log_figures(env, jobs):
    for work in jobs:
        cocotb.log.info(f"{work.label()} N {mother_length(work.descriptor.k_size, work.descriptor.e_size)}: "
                        f"last LLR beat to result response {env.latency(work)} cycles, "
                        f"decode {env.decode_cycles(work)} cycles")


def record_response(env, work):
    return max(burst.done_cycle for burst in work.window.attempts[-1].bursts)


def found_idle(env, work, before):
    """True when the job before had its record answered ahead of this job's last LLR beat, so the core was idle."""
    return record_response(env, before) < max(work.window.llr_last_cycles)


def late_jobs(env, jobs):
    return [f"{work.label()}: {env.latency(work)} cycles" for work in jobs
            if env.latency(work) is None or env.latency(work) > LATENCY_TARGET]


async def run_alone(dut, seed, specs):
    """Each job on its own, after the one before it has been written back, so each finds the core idle."""
    env, generator = await start_env(dut, seed, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    jobs = []
    for k_size, e_size in specs:
        work = large_ilv_job(generator, k_size, e_size)
        await run_jobs(env, [work])
        jobs.append(work)
    log_figures(env, jobs)
    return env, jobs


@cocotb.test()
async def ilv_n512_largest_e(dut):
    """E = 8,192 with K = 64, the largest K that gives N = 512, within the latency target."""
    env, jobs = await run_alone(dut, 40, [(64, LARGEST_E)])
    late = late_jobs(env, jobs)
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def ilv_n256_largest_e(dut):
    """E = 8,192 at N = 256 (K = 32 with CRC-11 and K = 25 with CRC-6), records only."""
    env, generator = await start_env(dut, 41, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    jobs = [large_ilv_job(generator, 32, LARGEST_E),
            magnitude_job(generator, 25, LARGEST_E, crc_length=6, ilv=True, list_size=8)]
    for work in jobs:
        assert mother_length(work.descriptor.k_size, LARGEST_E) == 256, work.label()
        await run_jobs(env, [work])
    log_figures(env, jobs)


@cocotb.test()
async def ilv_unaligned_first_copy(dut):
    """N = 1,024 with long triangle rows and E - N not a multiple of 16 (E = 5,000 and 7,801), within the target."""
    env, jobs = await run_alone(dut, 42, [(330, 5000), (361, 7801)])
    for work in jobs:
        e_size = work.descriptor.e_size
        assert mother_length(work.descriptor.k_size, e_size) == 1024 and (e_size - 1024) % 16, work.label()
    late = late_jobs(env, jobs)
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def ilv_large_jobs_back_to_back(dut):
    """E = 8,192 then E = 6,000 under one doorbell, so the second load waits for the first job's LLR buffer.

    The first job finds the core idle and must meet the target. The second one is held to it only if the first
    record was answered before its last LLR beat.
    """
    env, generator = await start_env(dut, 43, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    first, second = large_ilv_job(generator, 361, LARGEST_E), large_ilv_job(generator, 200, 6000)
    await run_jobs(env, [first, second])
    log_figures(env, [first, second])

    fetch = min(burst.accept_cycle for burst in env.llr_reads(second))
    last_beat = max(first.window.llr_last_cycles)
    record = record_response(env, first)
    cocotb.log.info(f"last LLR beat of the first job at {last_beat}, LLR fetch of the second at {fetch} "
                    f"({fetch - last_beat} later), record of the first answered at {record}")
    assert fetch < record, f"the second LLR fetch at {fetch} waited for the first record at {record}"

    held = [first] + ([second] if found_idle(env, second, first) else [])
    late = late_jobs(env, held)
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def ilv_read_error_mid_span(dut):
    """SLVERR on the middle beat of an E = 8,192 span, then a good E = 8,192 job.

    The first job writes word 0 alone with status 0x20 and its status word, and the ring goes on without a halt.
    """
    env, generator = await start_env(dut, 44, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    failing, good = large_ilv_job(generator, 200, LARGEST_E), large_ilv_job(generator, 361, LARGEST_E)
    env.place(failing)
    env.place(good)
    window = failing.window
    middle = window.llr_start + 8 * ((window.llr_end - window.llr_start) // 16)
    rule = env.memory.inject("read", SLVERR, start=middle, end=middle + 8, per_beat=True, ids=[LLR_ID], count=1)
    env.mark_read_error(failing)
    await env.doorbell()
    await env.finish()
    log_figures(env, [failing, good])

    assert rule.hits == 1, f"the error on the beat at {middle:#x} was given {rule.hits} times"
    reads = env.llr_reads(failing)
    cocotb.log.info(f"failing span: {len(reads)} LLR bursts of {sum(burst.beats for burst in reads)} beats read, "
                    f"{(window.llr_end - window.llr_start) // 8} beats in the span")
    assert failing.expectation().to_words() == [0x20]
    status = await env.status()
    assert not status["halted"], f"STATUS {status['raw']:#010x} halted on an LLR read error"
    assert await env.error_bits() == 0

    if found_idle(env, good, failing):
        late = late_jobs(env, [good])
        assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"
    else:
        cocotb.log.info("the good job's last LLR beat came before the failing job was written back, "
                        "so the target does not apply to it")


@cocotb.test()
async def ilv_read_error_last_beat(dut):
    """SLVERR on the last beat of an E = 8,192 span, then a good job at E = 8,190.

    The last beat at E = 8,192 puts four of its LLRs in one buffer bank, so the fetch is still writing that beat when
    the error arrives. The failing job writes word 0 alone with status 0x20, and the ring goes on without a halt.
    """
    env, generator = await start_env(dut, 45, ring_size=4, timing=MemoryTiming(), watchdog_cycles=600_000)
    failing, good = large_ilv_job(generator, 361, LARGEST_E), large_ilv_job(generator, 361, 8190)
    assert mother_length(361, LARGEST_E) == 1024 and mother_length(361, 8190) == 1024
    env.place(failing)
    env.place(good)
    window = failing.window
    last = window.llr_end - 8
    rule = env.memory.inject("read", SLVERR, start=last, end=window.llr_end, per_beat=True, ids=[LLR_ID], count=1)
    env.mark_read_error(failing)
    await env.doorbell()
    await env.finish()
    log_figures(env, [failing, good])

    # the error lands on the final beat of the span's final burst
    assert rule.hits == 1, f"the error on the beat at {last:#x} was given {rule.hits} times"
    reads = env.llr_reads(failing)
    final = max(reads, key=lambda burst: burst.address)
    cocotb.log.info(f"failing span: {len(reads)} LLR bursts of {sum(burst.beats for burst in reads)} beats read, "
                    f"{(window.llr_end - window.llr_start) // 8} beats in the span, last burst {final}")
    assert final.end == window.llr_end, f"the last LLR burst {final} does not end the span at {window.llr_end:#x}"

    # record and status word as the specification gives them for an LLR read error
    assert failing.expectation().to_words() == [0x20]
    tag = failing.seen_descriptor.user_tag
    status_word = env.memory.read_words(window.status_address, 1)[0]
    assert status_word == 1 | 0x20 << 8 | failing.ring_index << 16 | tag << 48, \
        f"{failing.label()}: status word {status_word:#018x}"
    assert good.expectation().status == 0x00, f"{good.label()}: the model fails the CRC"
    status = await env.status()
    assert not status["halted"], f"STATUS {status['raw']:#010x} halted on an LLR read error"
    assert await env.error_bits() == 0

    if found_idle(env, good, failing):
        late = late_jobs(env, [good])
        assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"
    else:
        cocotb.log.info(f"the good job's last LLR beat at {max(good.window.llr_last_cycles)} came before the failing "
                        f"job's record was answered at {record_response(env, failing)}, so the target does not "
                        "apply to it")


# (K, E, L, ilv) of a failing and a good job, and the beats of the failing span that get the error
def second_last_beat(window):
    return {"start": window.llr_end - 16, "end": window.llr_end - 8}


def first_beat_of_last_burst(window):
    return {"match": lambda burst, beat, address, end=window.llr_end: burst.end == end and beat == 0}


def last_sixteen_beats(window):
    return {"start": window.llr_end - 128, "end": window.llr_end}


NEAR_END_ERRORS = [
    ((64, 8192, 4), DECERR, second_last_beat, [(361, 8192, 8)]),
    ((330, 8191, 2), SLVERR, first_beat_of_last_burst, [(64, 7990, 8)]),
    ((361, 8192, 1), DECERR, last_sixteen_beats, [(32, 4000, 4), (200, 3000, 2)]),
]


@cocotb.test()
async def ilv_read_errors_near_end(dut):
    """LLR read errors on beats near the end of ilv = 1 spans at N = 512 and 1,024 and E near 8,192, each job
    followed at once by good ilv = 1 jobs. The failing job writes word 0 alone with status 0x20 and its status
    word, and the ring goes on without a halt. The last group runs under random memory timing."""
    env, generator = await start_env(dut, 46, ring_size=8, timing=MemoryTiming(), watchdog_cycles=300_000)
    failing_jobs = []
    for index, ((k_size, e_size, list_size), response, beats, good_specs) in enumerate(NEAR_END_ERRORS):
        if index == len(NEAR_END_ERRORS) - 1:
            env.memory.timing = MemoryTiming(read_latency=(1, 30), write_latency=(1, 30), ar_stall=20, aw_stall=30,
                                             w_stall=30, r_gap=25, b_gap=30, reorder=True, interleave=True)
        failing = large_ilv_job(generator, k_size, e_size)
        failing.descriptor.list_size = list_size
        goods = [large_ilv_job(generator, k, e) for k, e, _ in good_specs]
        for work, (_, _, good_list) in zip(goods, good_specs):
            work.descriptor.list_size = good_list
        env.place(failing)
        for work in goods:
            env.place(work)
        rule = env.memory.inject("read", response, per_beat=True, ids=[LLR_ID], **beats(failing.window))
        env.mark_read_error(failing)
        await env.doorbell()
        await env.finish()
        log_figures(env, [failing] + goods)
        assert rule.hits >= 1, f"{failing.label()}: no LLR burst got the error"
        failing_jobs.append(failing)

        reads = env.llr_reads(failing)
        final = max(reads, key=lambda burst: burst.end)
        cocotb.log.info(f"{failing.label()}: {len(reads)} LLR bursts of {sum(burst.beats for burst in reads)} beats, "
                        f"last burst {final} with responses {final.responses}")
        assert failing.expectation().to_words() == [0x20]
        for work in goods:
            assert work.expectation().status == 0x00, f"{work.label()}: the model fails the CRC"
    status = await env.status()
    assert not status["halted"], f"STATUS {status['raw']:#010x} halted on an LLR read error"
    assert await env.error_bits() == 0


CASES = [
    "firmware_example",
    "code_range",
    "crc6_jobs",
    "saturated_llrs",
    "random_memory",
    "interleaved_read_data",
    "traceback_overlap",
    "traceback_overlap_list_size_8",
    "ring_wrap",
    "placement_and_pages",
    "ilv_decode",
    "list_sizes",
    "interleaver_reference",
    "ilv_mixed_list_sizes",
    "py3gpp_sc_reference",
    "ilv_combining_order",
]

PERF_CASES = [
    "perf_target_l1",
    "perf_target_l8",
    "perf_target_ilv",
    "perf_target",
    "perf_decode_by_length",
    "perf_retry",
    "perf_ilv_largest_e_k370",
    "perf_ilv_largest_e_slowest_k",
    "perf_ilv_slowest_shortened",
    "perf_ilv_longest_gather",
]

PERF_REPORTS = {"perf_target_l1": "target_l1", "perf_target_l8": "target_l8", "perf_target_ilv": "target_l8_ilv",
                "perf_target": "target", "perf_decode_by_length": "decode_by_length", "perf_retry": "retry",
                "perf_ilv_largest_e_k370": "ilv_largest_e_k370",
                "perf_ilv_largest_e_slowest_k": "ilv_largest_e_slowest_k",
                "perf_ilv_slowest_shortened": "ilv_slowest_shortened", "perf_ilv_longest_gather": "ilv_longest_gather"}


CASES += ["column_handover_l1", "column_handover_l8"]
CASES += ["ilv_n512_largest_e", "ilv_n256_largest_e", "ilv_unaligned_first_copy", "ilv_large_jobs_back_to_back",
          "ilv_read_error_mid_span", "ilv_read_error_last_beat", "ilv_read_errors_near_end"]


@pytest.mark.parametrize("case", CASES)
def test_ul_jobs(top_runner, case):
    try:
        build.run(top_runner, TOP, BUILD, MODULE, case)
    finally:
        print_report(BUILD, case)


class TargetMissed(AssertionError):
    """A run whose records all checked but whose latency is over the target."""


def _print_report(label):
    path = REPORT / f"{label}.json"
    if path.is_file():
        for row in json.loads(path.read_text()):
            print(f"K {row['k']:4} E {row['e']:5} N {row['n']:4} L {row['list']} ilv {row['ilv']}"
                  + (f" flips {row['flips']} attempt {row['attempt']}" if "flips" in row else "") + ": "
                  f"latency {row['latency']} (target {LATENCY_TARGET}), decode {row['decode_cycles']} cycles"
                  + (f", back to back {row['back_to_back']}" if "back_to_back" in row else ""))


def _late_rows(label):
    """The rows of a report over the target, or nothing when the run left no report."""
    path = REPORT / f"{label}.json"
    rows = json.loads(path.read_text()) if path.is_file() else []
    return [row for row in rows if row["latency"] is not None and row["latency"] > LATENCY_TARGET]


# A run that checked every record but missed the target fails as TargetMissed, with the late rows in its message
@pytest.mark.perf
@pytest.mark.parametrize("case", PERF_CASES)
def test_ul_perf(top_runner, case):
    label = PERF_REPORTS[case]
    # a report left by an earlier run must not stand for this one
    (REPORT / f"{label}.json").unlink(missing_ok=True)
    try:
        build.run(top_runner, TOP, BUILD, MODULE, case)
    except AssertionError as failure:
        late = _late_rows(label)
        if late:
            raise TargetMissed(f"over the {LATENCY_TARGET}-cycle target: " + ", ".join(
                f"K {row['k']} E {row['e']} ilv {row['ilv']} L {row['list']} latency {row['latency']}, decode "
                f"{row['decode_cycles']}" for row in late)) from failure
        raise
    finally:
        _print_report(label)
