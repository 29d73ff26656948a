"""lmt_ul top level: bit-flip retries against the model."""

from dataclasses import dataclass

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from lmt_model import channel, decoder, encode, job, ratemat, retry_cases

from axil import OKAY, SLVERR
from core_trace import getter, top_cores
from regs import REGS
from top_cases import marked, run_case
from top_env import expect_read
from ul_env import LEAVES, MemoryTiming, make_job, start_env

TOP = "lmt_ul"
BUILD = "tb_ul_retry"
MODULE = __name__.rsplit(".", 1)[-1]

FLIPS_MAX = 8
STATUS_OK = 0x00
STATUS_CRC_FAIL = 0x01
STATUS_INVALID = 0x10

# the model's finder draws these outcomes, and find() the others
MODEL_OUTCOMES = {"once": retry_cases.FIRST_RETRY, "later": retry_cases.LATER_RETRY, "never": retry_cases.NEVER}


# inputs from the model
@dataclass
class Found:
    """One job's LLRs and what the model does with them at the list size and flips it was found at."""
    k_size: int
    e_size: int
    crc_length: int
    ilv: bool
    llrs: list
    attempt: int
    status: int
    flip_list: list


def crc_for(k_size):
    return 6 if k_size - 6 <= 19 else 11


def first(item):
    return item.status == decoder.CRC_OK and item.attempt == 0


def once(item):
    return item.status == decoder.CRC_OK and item.attempt == 1


def later(item):
    return item.status == decoder.CRC_OK and item.attempt >= 2


def never(item):
    return item.status != decoder.CRC_OK and item.attempt == len(item.flip_list) == FLIPS_MAX


def find(generator, k_size, e_size, list_size, want, ebn0_db, flips=FLIPS_MAX, ilv=False, batch=32, tries=150):
    """The first AWGN input at ebn0_db whose decode at (list_size, flips) meets want, by the model."""
    crc_length = crc_for(k_size)
    code = job.code_for("ul", k_size, e_size, crc_length)
    esn0 = channel.ebn0_to_esn0(ebn0_db, k_size - crc_length, e_size)
    if want.__name__ in MODEL_OUTCOMES:
        return find_with_model(generator, k_size, e_size, crc_length, list_size, want, esn0, flips, ilv)
    for _ in range(tries):
        llrs = []
        for _ in range(batch):
            payload = channel.random_payloads(generator, 1, k_size - crc_length)[0]
            bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
            llrs.append(channel.quantize(channel.awgn_llr(generator, bits[0], esn0)))
        llrs = np.array(llrs, dtype=np.int64)
        result = decoder.decode(code, ratemat.recover(code, llrs, ilv=ilv), list_size, LEAVES, False, 0, flips=flips)
        for frame in range(batch):
            item = Found(k_size=k_size, e_size=e_size, crc_length=crc_length, ilv=ilv,
                         llrs=[int(value) for value in llrs[frame]], attempt=int(result.attempt[frame]),
                         status=int(result.status[frame]), flip_list=list(result.flip_list[frame]))
            if want(item):
                return item
    raise AssertionError(f"the model gave no input for {want.__name__} at K {k_size}, E {e_size}, L {list_size}, "
                         f"flips {flips} in {tries * batch} tries")


def find_with_model(generator, k_size, e_size, crc_length, list_size, want, esn0, flips, ilv, seeds=20):
    """The model finder's case for want, drawn on seeds from generator until one also meets want here."""
    for _ in range(seeds):
        case = retry_cases.find("ul", k_size, e_size, crc_length, list_size, False, flips, MODEL_OUTCOMES[want.__name__],
                                esn0, seed=int(generator.integers(1 << 30)), ilv=ilv, leaves=LEAVES)
        result = case.result
        item = Found(k_size=k_size, e_size=e_size, crc_length=crc_length, ilv=ilv,
                     llrs=[int(value) for value in case.llr], attempt=result.attempt, status=result.status,
                     flip_list=list(result.decode.flip_list[0]))
        if want(item):
            return item
    raise AssertionError(f"the model's finder gave no {want.__name__} input that uses every flip at K {k_size}, "
                         f"E {e_size}, L {list_size}, flips {flips}")


def retry_job(generator, item, list_size, flips, name=""):
    """An uplink job carrying a found input, or a new AWGN job when item is (K, E, Eb/N0)."""
    if isinstance(item, Found):
        work = make_job(generator, item.k_size, item.e_size, crc_length=item.crc_length, ilv=item.ilv,
                        list_size=list_size, name=name)
        work.llrs = list(item.llrs)
    else:
        k_size, e_size, ebn0_db = item
        work = make_job(generator, k_size, e_size, crc_length=crc_for(k_size), list_size=list_size,
                        ebn0_db=ebn0_db, name=name)
    work.descriptor.flips = flips
    return work


def record_word0(env, work):
    return env.memory.read_words(work.window.result_start, 1)[0]


def attempt_field(word0):
    return (word0 >> REGS.LMT_UL_RES_ATTEMPT_SHIFT) & ((1 << REGS.LMT_UL_RES_ATTEMPT_WIDTH) - 1)


def require_attempts(env, jobs, wanted, some=()):
    """Result records must have been written with every attempt number in wanted and with one of some."""
    seen = {attempt_field(record_word0(env, work)) for work in jobs}
    missing = set(wanted) - seen
    assert not missing, f"no result record with attempt {sorted(missing)}, the records had {sorted(seen)}"
    assert not some or seen & set(some), f"no result record with an attempt in {sorted(some)}, seen {sorted(seen)}"


def model_attempt(work):
    return work.expectation().attempt


class AttemptWatch:
    """Attempt starts (seq_dp_start) of the core, sampled at the falling edge. A reset clears them."""

    def __init__(self, env):
        self.env = env
        self.core = top_cores(env.dut)[0]
        self.starts = []
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    def forget(self):
        self.starts = []

    async def _run(self):
        start = getter(self.core.seq_dp_start)
        rst_n = getter(self.env.dut.rst_n)
        falling = FallingEdge(self.env.dut.clk)
        while True:
            await falling
            if rst_n() and start():
                self.starts.append(self.env.cycle)

    async def wait_starts(self, count, timeout=200_000):
        for _ in range(timeout):
            await RisingEdge(self.env.dut.clk)
            if len(self.starts) >= count:
                return
        raise AssertionError(f"the core did not reach {count} attempt starts in {timeout} cycles")


# directed cases
async def run_ring(env, jobs, **placement):
    await env.submit(jobs, **placement)
    await env.finish()


@cocotb.test()
async def back_to_back_with_retries(dut):
    """One doorbell for jobs that pass first, after one retry, after several, or never, at every list size and
    flips from 1 to 8, so retries meet the next job's fetch and preparation and the previous job's write-back."""
    env, generator = await start_env(dut, 901, ring_size=16, watchdog_cycles=800_000)
    watch = AttemptWatch(env)
    jobs = []
    plans = [(1, 40, 200, 2.0, 8), (2, 120, 400, 1.5, 8), (4, 64, 300, 1.5, 3), (8, 100, 256, 1.5, 8),
             (8, 25, 120, 2.0, 1)]
    for list_size, k_size, e_size, ebn0_db, flips in plans:
        for want in (first, once, later, never):
            item = find(generator, k_size, e_size, list_size, want, ebn0_db)
            jobs.append(retry_job(generator, item, list_size, flips, name=want.__name__))
    await run_ring(env, jobs)
    watch.stop()
    attempts = [model_attempt(work) for work in jobs]
    assert len(watch.starts) == sum(attempts) + len(jobs), \
        f"{len(watch.starts)} attempt starts, the model decodes {sum(attempts) + len(jobs)} attempts"
    require_attempts(env, jobs, {0, 1, 3, 8}, some=range(2, 8))


@cocotb.test()
async def back_to_back_without_retries(dut):
    """Jobs that pass at attempt 0, back to back with flips = 0 and again with flips = 8: the records are the same,
    decode cycles included. Each ring starts after a reset, so both find the core in the same state."""
    env, generator = await start_env(dut, 902, watchdog_cycles=800_000)
    plans = [(8, 512, 1060, 4.0), (1, 120, 1600, 3.0), (4, 370, 1600, 3.0), (2, 40, 300, 3.0), (8, 31, 32, 6.0)]
    found = [(list_size, find(generator, k_size, e_size, list_size, first, ebn0_db))
             for list_size, k_size, e_size, ebn0_db in plans]
    runs = []
    for flips in (0, FLIPS_MAX):
        await env.reset()
        await env.setup_ring(16)
        jobs = [retry_job(generator, item, list_size, flips) for list_size, item in found]
        await run_ring(env, jobs)
        runs.append(jobs)
    for plain, flipped in zip(*runs):
        words = [env.memory.read_words(work.window.result_start, 1 + (work.descriptor.a_size + 63) // 64)
                 for work in (plain, flipped)]
        assert words[0] == words[1], (f"{flipped.label()}: record with flips = 8 differs from flips = 0: "
                                      f"{[hex(w) for w in words[1]]} against {[hex(w) for w in words[0]]}")


@cocotb.test()
async def flips_above_8(dut):
    """Descriptors with flips of 9 to 15 are invalid: status 0x10, a one-word record and no LLR read. Valid jobs
    with retries run between them."""
    env, generator = await start_env(dut, 903, watchdog_cycles=600_000)
    good = [find(generator, 64, 300, 4, want, 1.5) for want in (once, never)]
    jobs = []
    for flips in range(9, 16):
        jobs.append(retry_job(generator, good[flips % 2], 4, flips, name=f"flips {flips}"))
        jobs.append(retry_job(generator, good[(flips + 1) % 2], 4, FLIPS_MAX))
    await run_ring(env, jobs)
    for work in jobs:
        if work.descriptor.flips > FLIPS_MAX:
            assert work.expectation().status == STATUS_INVALID, f"{work.label()}: the model does not reject it"
            assert not env.llr_reads(work), f"{work.label()}: LLRs of an invalid descriptor were read"
    require_attempts(env, jobs, {1, 8})


@cocotb.test()
async def reset_mid_retry(dut):
    """Reset in a retry, once inside an attempt and once in the first cycle of a retry, each with a STATUS read and
    a doorbell presented in the first cycle after reset. A new ring with retries then decodes."""
    env, generator = await start_env(dut, 904, watchdog_cycles=800_000)
    watch = AttemptWatch(env)
    failing = find(generator, 120, 400, 8, never, 0.5)
    for starts, delay in ((3, 150), (5, 0)):
        jobs = [retry_job(generator, failing, 8, FLIPS_MAX) for _ in range(2)]
        await env.submit(jobs)
        await watch.wait_starts(starts)
        await env.cycles(delay)
        await env.reset(settle=False)
        read = cocotb.start_soon(env.axil.read(REGS.LMT_STATUS, delay=0))
        doorbell = cocotb.start_soon(env.axil.write(REGS.LMT_UL_PROD_IDX, 0, delay=0))
        data, response = await read
        assert (data, response) == (0, OKAY), f"STATUS in the first cycle after a reset in a retry: {data:#x} {response}"
        # reset leaves RING_SIZE at 0, so the doorbell is out of range and refused
        assert await doorbell == SLVERR, "doorbell to an empty ring in the first cycle after reset"
        assert await env.error_bits() == REGS.LMT_UL_ERR_REG_BUSY
        await expect_read(env, REGS.LMT_UL_CONS_IDX, 0, what="CONS_IDX after a reset in a retry")
        watch.forget()
        await env.setup_ring(8)
    found = [find(generator, 64, 300, 2, want, 1.5) for want in (once, later)]
    jobs = [retry_job(generator, item, 2, 5) for item in found] + [retry_job(generator, failing, 8, 2)]
    await run_ring(env, jobs)
    require_attempts(env, jobs, {1}, some=range(2, 6))


@cocotb.test()
async def fewer_candidates_than_flips(dut):
    """K = 32 at E = 32 is one rate-1 root of 32 bits: at L = 4 and 8 no fork step has more children than the list
    holds, so a failing job ends at attempt 0. At L = 1 and 2 it has two and one candidates."""
    env, generator = await start_env(dut, 905)
    jobs = []
    for list_size, entries in ((8, 0), (4, 0), (2, 1), (1, 2)):
        def failing(item, entries=entries):
            return item.status != decoder.CRC_OK and len(item.flip_list) == entries and item.attempt == entries
        failing.__name__ = f"failing_with_{entries}_candidates"
        for _ in range(2):
            item = find(generator, 32, 32, list_size, failing, 1.0)
            jobs.append(retry_job(generator, item, list_size, FLIPS_MAX, name=failing.__name__))
        jobs.append(retry_job(generator, (32, 32, 8.0), list_size, FLIPS_MAX))
    await run_ring(env, jobs)
    require_attempts(env, jobs, {0, 1, 2})


@cocotb.test()
async def n1024_list_size_8(dut):
    """N = 1024 at L = 8: jobs that pass after one retry, after several, or never, with flips = 8."""
    env, generator = await start_env(dut, 906, watchdog_cycles=1_500_000)
    jobs = []
    for k_size, e_size, ebn0_db in ((512, 1060, 1.0), (370, 1600, 0.5)):
        for want in (once, later, never):
            item = find(generator, k_size, e_size, 8, want, ebn0_db, batch=16, tries=60)
            jobs.append(retry_job(generator, item, 8, FLIPS_MAX, name=want.__name__))
    await run_ring(env, jobs)
    require_attempts(env, jobs, {1, 8}, some=range(2, 8))


# random rings near the decoding threshold
def random_retry_job(generator):
    crc_length = int(generator.choice([6, 11], p=[0.2, 0.8]))
    a_size = int(generator.integers(12, 20)) if crc_length == 6 else int(generator.integers(20, 300))
    k_size = a_size + crc_length
    e_size = int(generator.integers(k_size, min(2 * k_size + 200, 2400)))
    work = make_job(generator, k_size, e_size, crc_length=crc_length, ilv=bool(generator.integers(2)),
                    list_size=int(generator.choice([1, 2, 4, 8])), ebn0_db=float(generator.uniform(-0.5, 2.0)))
    work.descriptor.flips = int(generator.choice([0, 1, 2, 4, 8, 8, 8, 9]))
    return work


async def random_ring(dut, seed, count):
    env, generator = await start_env(dut, seed, timing=MemoryTiming.random(latency=(1, 30)), axil_gaps=20,
                                     ring_size=6, watchdog_cycles=1_500_000)
    jobs = [random_retry_job(generator) for _ in range(count)]
    for start in range(0, count, 5):
        await env.submit(jobs[start:start + 5])
    await env.finish()
    outcomes = [(work.expectation().status, model_attempt(work)) for work in jobs]
    passed_late = sum(status == STATUS_OK and attempt >= 1 for status, attempt in outcomes)
    failed_late = sum(status == STATUS_CRC_FAIL and attempt >= 1 for status, attempt in outcomes)
    cocotb.log.info(f"{count} jobs, {passed_late} passing after a retry, {failed_late} failing after retries")
    assert passed_late >= 2 and failed_late >= 2, "too few retries in the random ring"


@cocotb.test()
async def random_ring_seed_921(dut):
    await random_ring(dut, 921, 40)


@cocotb.test()
async def random_ring_seed_922(dut):
    await random_ring(dut, 922, 40)


CASES = [
    "back_to_back_with_retries",
    "back_to_back_without_retries",
    "flips_above_8",
    "reset_mid_retry",
    "fewer_candidates_than_flips",
    "n1024_list_size_8",
    "random_ring_seed_921",
    "random_ring_seed_922",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_ul_retry(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
