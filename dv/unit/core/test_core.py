"""lmt_core against the model: leaf LLRs, selections, leaf PMs, CRC state and result records."""

import math
import os
import re
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (ROOT / "dv" / "model", ROOT / "dv" / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from lmt_model import channel, construct, decoder, encode, job, ratemat  # noqa: E402
from core_trace import (JOB, PKG, PM_W, PE_GROUPS, PE_PER_GROUP, RTL_ROOT, CoreTrace, TraceJob,  # noqa: E402
                        find, pack, unpack)

N_MAX = int(os.environ.get("LMT_N_MAX", "1024"))
LEAVES = os.environ.get("LMT_LEAVES", "bit")
# LMT_IHP_MACRO=1 runs every case with the RAM wrappers on their SRAM macro path
IHP_MACRO = os.environ.get("LMT_IHP_MACRO", "0") == "1"
LINK = "ul" if N_MAX == 1024 else "dl"
BANKS = 8
BANK_DEPTH = 1024
BUFFER = BANKS * BANK_DEPTH
RES_DATA_W = 64
CRC_CODES = {6: 0, 11: 1, 24: 2}
TIMEOUT = 200000
LLR_CH_W = PKG["LLR_CH_W"]

RES_HDR = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", PKG["K_W"]), ("a_len", PKG["K_W"]), ("status", 2),
    ("pm_gap", PM_W), ("cycles", PKG["CYC_W"]), ("attempt", PKG["FLIPS_W"]),
]


# codes
# one (K, E, CRC length) per mother code length for the bring-up cases
CODES = {
    "ul": {32: (18, 30, 6), 64: (25, 60, 6), 128: (40, 120, 11), 256: (60, 240, 11), 512: (120, 500, 11),
           1024: (200, 1000, 11)},
    "dl": {64: (36, 48, 24), 128: (40, 108, 24), 256: (64, 216, 24), 512: (64, 432, 24)},
}
SIZES = sorted(CODES[LINK])

# Between them these bring every leaf class at every size the link reaches and every reachable N and
# rate-matching mode; special_cover checks that against the model.
COVER = {
    "ul": [(18, 28), (21, 33), (19, 35), (18, 49), (36, 65), (62, 70), (23, 85), (36, 131), (89, 132),
           (49, 145), (201, 258), (106, 260), (95, 292), (249, 512), (364, 515), (68, 579), (343, 1025)],
    "dl": [(38, 40), (44, 64), (41, 65), (36, 83), (63, 128), (36, 145), (144, 185), (78, 256), (158, 261),
           (100, 291), (158, 513)],
}

# K near N (a rate-1 or single-parity-check root), E at N - 1, N and N + 1
CORNERS = {
    "ul": [(32, 32), (31, 32), (32, 255), (32, 256), (32, 257), (64, 511), (64, 512), (64, 513),
           (128, 1023), (128, 1024), (128, 1025), (300, 1024)],
    "dl": [(64, 64), (60, 64), (36, 63), (36, 64), (36, 65), (64, 255), (64, 256), (64, 257), (64, 511),
           (64, 512), (64, 513), (164, 256)],
}

# repetition deep enough that combined LLRs saturate at +-127
DEEP_REPETITION = {"ul": [(200, 5200), (40, 6000)], "dl": [(100, 2700), (48, 3000)]}


def crc_length_for(k_size):
    if LINK == "dl":
        return 24
    return 6 if k_size <= 25 else 11


def in_subset(k_size, e_size):
    if e_size < k_size or e_size > BUFFER:
        return False
    if LINK == "dl":
        return 36 <= k_size <= 164
    a_size = k_size - crc_length_for(k_size)
    if not (18 <= k_size <= 25 or (k_size >= 31 and a_size <= 1012)):
        return False
    return not (a_size >= 360 and e_size >= 1088)


def reachable():
    """(N, mode) pairs that the link can reach."""
    pairs = set()
    for k_size, e_size in COVER[LINK]:
        code = job.code_for(LINK, k_size, e_size, crc_length_for(k_size))
        pairs.add((code.n_size, code.mode))
    return sorted(pairs)


def random_code(rng, n_size, mode):
    """A random (K, E) whose code has mother length n_size in the given mode."""
    n_max_log = construct.N_MAX_LOG[LINK]
    k_low, k_high = (36, 165) if LINK == "dl" else (18, min(n_size, 420))
    for _ in range(20000):
        k_size = int(rng.integers(k_low, k_high))
        if mode == construct.REPETITION:
            e_size = int(rng.integers(n_size, min(3 * n_size, 3000) + 1))
        elif k_size < n_size:
            e_size = int(rng.integers(k_size, n_size))
        else:
            continue
        if not in_subset(k_size, e_size):
            continue
        if 1 << construct.mother_length_log(k_size, e_size, n_max_log) != n_size:
            continue
        if construct.rate_matching_mode(k_size, e_size, n_size) == mode:
            return k_size, e_size, crc_length_for(k_size)
    raise AssertionError(f"no code found for N = {n_size}, {mode}")


# budgets
def step_cycles(code, leaves, list_size, bubbles):
    """Sum over the F and G steps of ceil(a M / 64), with a the active paths (a = 1 gives the PE bound of one path)."""
    n_log = code.n_log
    total = 0
    forks = 0
    for cls, first, size in code.schedule(leaves):
        stage = size.bit_length() - 1
        top = n_log - 1 if first == 0 else min((first & -first).bit_length() - 1, n_log - 1)
        paths = min(list_size, 1 << forks)
        for t in range(top, stage - 1, -1):
            total += math.ceil(paths * (1 << t) / (PE_GROUPS * PE_PER_GROUP))
            if bubbles and t + 1 < n_log and t + 1 >= 5 and not (first >> t) & 1:
                total += 1
        forks += {construct.R0: 0, construct.BIT: 1, construct.REP: 1}.get(cls, 2)
    return total


# jobs
class Job(TraceJob):
    def __init__(self, index, rng, seed, code, list_size=1, llr=None, noisy=True, early_stop=False, snr_db=1.0,
                 flips=0, rnti=None):
        k_size, e_size, crc_length = code
        self.index = index
        self.seed = seed
        code = job.code_for(LINK, k_size, e_size, crc_length)
        drawn = int(rng.integers(1, 1 << 16)) if LINK == "dl" else 0
        rnti = drawn if rnti is None else rnti
        if llr is None:
            payload = channel.random_payloads(rng, 1, code.a_size)
            if noisy and LINK == "dl":
                bits, _ = encode.dci_encode(payload, rnti, e_size)
            elif noisy:
                bits, _ = encode.uci_encode(payload, e_size, crc_length)
            if noisy:
                llr = channel.quantize(channel.awgn_llr(rng, bits[0], snr_db))
            else:
                llr = rng.integers(-31, 32, size=e_size)
        self.llr = np.asarray(llr, dtype=np.int64)
        self.base = None
        model = job.run(LINK, k_size, e_size, crc_length, self.llr, list_size=list_size,
                        early_stop=early_stop, mask=construct.rnti_mask(rnti, crc_length),
                        leaves=LEAVES, trace=True, flips=flips)
        super().__init__(model, list_size, LEAVES, commits=LEAVES == "bit" and list_size == 1)
        self.flips = flips
        self.token = {
            "id": index % 16, "tag": index % 256, "cand": index % 64, "k": k_size, "e": e_size,
            "crc": CRC_CODES[crc_length], "crc_ilv": int(LINK == "dl"), "rnti": rnti,
            "list_log2": list_size.bit_length() - 1, "early_stop": int(early_stop), "flips": flips,
        }
        self.cycles = None
        self.waits = None
        self.ends = []
        self.taken = None

    def describe(self):
        code = self.code
        return (f"job {self.index} (K={code.k_size}, E={code.e_size}, CRC={code.crc_length}, L={self.list_size}, "
                f"N={code.n_size} {code.mode}, seed={self.seed}, flips={self.flips}, leaves={LEAVES})")


# leaf queue state that reset must clear, whatever the queue held before
RESET_STATE = ["u_tree_seq.queue_wr_q", "u_tree_seq.queue_rd_q", "u_tree_seq.queue_count_q",
               "u_tree_seq.sched_rd_pending_q", "u_tree_seq.sched_rd_index_q"]


def reset_state_errors(dut):
    """Registers of RESET_STATE that are not zero, read while rst_n is low."""
    errors = []
    for path in RESET_STATE:
        handle = find(dut, path)
        if handle is None:
            errors.append(f"[reset] {path} missing")
        elif int(handle.value) != 0:
            errors.append(f"[reset] {path} is {int(handle.value)} in reset, expected 0")
    return errors


class Bench:
    def __init__(self, dut, items):
        self.dut = dut
        self.items = items
        self.banks = np.zeros((BANKS, BANK_DEPTH), dtype=np.int64)
        self.trace = CoreTrace(dut, commits=True)
        self.starts = self.trace.starts
        self.ended = []
        self.records = []
        self.record_cycles = []
        self.done_ids = []
        self.tasks = []
        self.cycle = 0
        self.wait_counter = find(dut, "u_tree_seq.sched_wait_cycles_q")
        self.reset_errors = []
        self.llr_loaded = dut.fe_core_llr_loaded

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fe_core_job_valid.value = 0
        dut.fe_core_job.value = 0
        dut.fe_core_res_ready.value = 1
        dut.buf_core_rd_llr.value = 0
        # a count of loaded LLRs: all ones, every job's LLRs are in the buffer before its token
        self.llr_loaded.value = (1 << len(self.llr_loaded)) - 1
        await ClockCycles(dut.clk, 5)
        self.reset_errors = reset_state_errors(dut)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def load(self, item):
        for t, value in enumerate(item.llr.tolist()):
            p = item.base + t
            self.banks[p % BANKS, p // BANKS] = int(value) & ((1 << LLR_CH_W) - 1)

    async def buffer(self):
        """Answers every bank read one cycle later."""
        dut = self.dut
        pending = None
        while True:
            await FallingEdge(dut.clk)
            word = 0
            if pending is not None:
                for bank, address in pending:
                    word |= int(self.banks[bank, address]) << (bank * LLR_CH_W)
            dut.buf_core_rd_llr.value = word
            enable = int(dut.core_buf_rd_en.value)
            addresses = int(dut.core_buf_rd_addr.value)
            pending = [(bank, ((addresses >> (bank * PKG["BUF_BANK_ADDR_W"])) & 0x7FF) % BANK_DEPTH)
                       for bank in range(BANKS) if (enable >> bank) & 1]

    async def submit(self, spaced=False):
        """Loads each job into a ring of LLR buffer space once its span is free, then presents the token.

        spaced presents each token only once the job before it has its record, so every job starts on an
        idle core.
        """
        dut = self.dut
        base = 0
        outstanding = []
        for position, item in enumerate(self.items):
            while spaced and len(self.records) < position:
                await FallingEdge(dut.clk)
            e_size = item.code.e_size
            if base + e_size > BUFFER:
                base = 0
            item.base = base
            while True:
                done = set(self.done_ids)
                outstanding = [other for other in outstanding if other.index not in done]
                if not any(other.base < base + e_size and base < other.base + other.code.e_size
                           for other in outstanding):
                    break
                await FallingEdge(dut.clk)
            self.load(item)
            outstanding.append(item)
            base = (base + e_size + 7) // 8 * 8
            dut.fe_core_job.value = pack(JOB, dict(item.token, llr_base=item.base))
            dut.fe_core_job_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if int(dut.core_fe_job_ready.value):
                    break
            item.taken = self.cycle
            await FallingEdge(dut.clk)
            dut.fe_core_job_valid.value = 0

    async def monitor(self):
        """Job ends and LLR releases, and the trace streams, one sample a cycle."""
        dut = self.dut
        waits_before = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.core_fe_llr_done.value):
                done = int(dut.core_fe_llr_done_id.value)
                waiting = [item.index for item in self.items
                           if item.index % 16 == done and item.index not in self.done_ids and item.base is not None]
                if waiting:
                    self.done_ids.append(waiting[0])
            self.trace.sample(self.cycle)

            # a job has ended at the first decode end after the start of its last attempt
            if int(dut.seq_crc_end.value) and len(self.ended) < len(self.items):
                item = self.items[len(self.ended)]
                item.ends.append((self.cycle, int(dut.seq_crc_cycles.value)))
                last_start = sum(len(other.attempts) for other in self.items[: len(self.ended) + 1]) - 1
                if last_start < len(self.starts):
                    item.cycles = item.ends[-1][1]
                    if self.wait_counter is not None:
                        waits = int(self.wait_counter.value)
                        item.waits = waits - waits_before
                        waits_before = waits
                    self.ended.append(item)

    async def backpressure(self, seed, ready_share, stall=None):
        """Holds the result port not ready for a random share of cycles, and with stall (period, length) for
        length cycles in every period."""
        rng = np.random.default_rng(seed)
        cycle = 0
        while True:
            await FallingEdge(self.dut.clk)
            cycle += 1
            stalled = stall is not None and cycle % stall[0] < stall[1]
            self.dut.fe_core_res_ready.value = int(rng.random() < ready_share and not stalled)

    async def results(self):
        dut = self.dut
        beats = []
        while True:
            await RisingEdge(dut.clk)
            if int(dut.core_fe_res_valid.value) and int(dut.fe_core_res_ready.value):
                beats.append(int(dut.core_fe_res_data.value))
                if int(dut.core_fe_res_last.value):
                    self.records.append((unpack(RES_HDR, int(dut.core_fe_res_hdr.value)), beats))
                    self.record_cycles.append(self.cycle)
                    beats = []

    def start(self, ready_share=1.0, spaced=False, stall=None):
        self.tasks = [cocotb.start_soon(self.buffer()), cocotb.start_soon(self.monitor()),
                      cocotb.start_soon(self.results()), cocotb.start_soon(self.submit(spaced))]
        if ready_share < 1.0 or stall is not None:
            self.tasks.append(cocotb.start_soon(self.backpressure(7, ready_share, stall)))

    async def wait(self, wait_records=True):
        for _ in range(TIMEOUT):
            await RisingEdge(self.dut.clk)
            done = len(self.ended) == len(self.items)
            if wait_records:
                done = done and len(self.records) == len(self.items)
            if done:
                break
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        for task in self.tasks:
            task.cancel()

    def stream_errors(self, require_trace):
        commits = LEAVES == "bit" and all(item.list_size == 1 for item in self.items)
        return self.reset_errors + self.trace.stream_errors(self.items, require_trace, commits)


def record_errors(dut, items, records):
    errors = []
    if len(records) != len(items):
        errors.append(f"[results] {len(records)} of {len(items)} records")
    statuses = [header["status"] for header, _ in records]
    dut._log.info(f"record status counts (ok, fail, early): {[statuses.count(s) for s in range(3)]}")
    for item, (header, beats) in zip(items, records):
        model = item.model
        where = f"[results] {item.describe()}: record"
        if header["id"] != item.index % 16:
            errors.append(f"{where} id expected {item.index % 16} observed {header['id']}")
            break
        if header["status"] != model.status:
            errors.append(f"{where} status expected {model.status} observed {header['status']}")
            continue
        if header["attempt"] != model.attempt:
            errors.append(f"{where} attempt expected {model.attempt} observed {header['attempt']}")
        if header["cycles"] != item.cycles:
            errors.append(f"{where} cycles {header['cycles']}, decode ended after {item.cycles}")
        if item.terminated:
            continue
        if LEAVES == "bit" and item.list_size == 1:
            bound = step_cycles(item.code, "bit", 1, bubbles=True)
        else:
            bound = step_cycles(item.code, LEAVES, 1, bubbles=False)
        # every attempt that runs to its last leaf counts at least the bound
        full = sum(not getattr(attempt, "stopped", False) for attempt in item.attempts)
        bound = min(full * bound, 0xFFFF)
        if header["cycles"] < bound:
            errors.append(f"{where} {header['cycles']} cycles, below the PE bound {bound} of {full} full "
                          f"attempt(s)")
        if header["pm_gap"] != model.pm_gap:
            errors.append(f"{where} PM gap expected {model.pm_gap} observed {header['pm_gap']}")
        words = (len(model.payload) + RES_DATA_W - 1) // RES_DATA_W
        if beats[:words] != job.pack_bits(model.payload, RES_DATA_W, words):
            errors.append(f"{where} payload expected {job.pack_bits(model.payload, RES_DATA_W, words)} "
                          f"observed {beats[:words]}")
    return errors


async def run_items(dut, items, ready_share=1.0, require_trace=True, wait_records=True, stall=None):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, items)
    await bench.reset()
    bench.start(ready_share, stall=stall)
    await bench.wait(wait_records)
    errors = []
    if len(bench.ended) != len(items):
        errors.append(f"{len(bench.ended)} of {len(items)} jobs ended within {TIMEOUT} cycles")
    errors += bench.stream_errors(require_trace)
    if wait_records:
        errors += record_errors(dut, items, bench.records)
    return bench, errors


def report(dut, errors):
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} errors, the first: {errors[0]}"


def make_items(seed, codes, list_size=1, early_stop=False, noisy=(True, False), llrs=None):
    rng = np.random.default_rng(seed)
    items = []
    for index, code in enumerate(codes):
        if len(code) == 2:
            code = (code[0], code[1], crc_length_for(code[0]))
        llr = None if llrs is None else llrs(rng, index, code)
        items.append(Job(index, rng, seed, code, list_size=list_size, llr=llr,
                         noisy=noisy[index % len(noisy)], early_stop=early_stop))
    return items


# bring-up cases at L = 1
@cocotb.test()
async def core_decisions(dut):
    """Bit-leaf decisions and PMs at L = 1 for N = 32 .. N_MAX, and decode cycles."""
    codes = [CODES[LINK][n] for n in SIZES + SIZES[::-1]]
    items = make_items(1, codes)
    bench, errors = await run_items(dut, items, require_trace=False, wait_records=False)
    for item in items[: len(SIZES)]:
        dut._log.info(f"N = {item.code.n_size:4d}: {item.cycles} decode cycles, budget "
                      f"{step_cycles(item.code, LEAVES, 1, bubbles=True)}")
    report(dut, errors)


@cocotb.test()
async def core_records(dut):
    """Result records against the model under result backpressure, with early termination on the downlink."""
    codes = [CODES[LINK][n] for n in SIZES + SIZES[::-1]]
    items = make_items(2, codes, early_stop=LINK == "dl", noisy=(True, False, True))
    bench, errors = await run_items(dut, items, ready_share=0.3, require_trace=False)
    report(dut, errors)


def legacy_random_code(rng):
    if LINK == "dl":
        k_size = int(rng.integers(36, 125))
        return k_size, int(rng.integers(max(k_size + 8, 48), 800)), 24
    k_size = int(rng.choice([rng.integers(18, 26), rng.integers(31, 200)]))
    return k_size, int(rng.integers(k_size + 8, 800)), 6 if k_size < 26 else 11


@cocotb.test()
async def core_random(dut):
    """Random codes over every rate-matching mode, decisions and records."""
    rng = np.random.default_rng(5)
    codes = [legacy_random_code(rng) for _ in range(10)]
    items = make_items(6, codes, early_stop=LINK == "dl")
    bench, errors = await run_items(dut, items, ready_share=0.5, require_trace=False)
    report(dut, errors)


@cocotb.test()
async def core_reset(dut):
    """Reset in the middle of a decode, then new jobs from the first cycle after reset."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    first = make_items(3, [CODES[LINK][n] for n in (SIZES[-1], SIZES[-2], SIZES[-1])], noisy=(True,))
    bench = Bench(dut, first)
    await bench.reset()
    bench.start()
    while len(bench.starts) < 2:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 100)
    for task in bench.tasks:
        task.cancel()

    # the second set reuses the first set's buffer space, so stale LLRs would show
    second = make_items(4, [CODES[LINK][n] for n in (SIZES[-2], SIZES[0], SIZES[-1])], noisy=(False, True))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.fe_core_job_valid.value = 0
    await ClockCycles(dut.clk, 3)
    # the leaf queue was mid-job, so a pointer that reset missed keeps a stale value
    mid_job_reset = reset_state_errors(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = Bench(dut, second)
    bench.start()
    await bench.wait()
    errors = mid_job_reset + bench.stream_errors(require_trace=False) + record_errors(dut, second, bench.records)
    report(dut, errors)


# every list size
def list_random_codes(seed):
    rng = np.random.default_rng(seed)
    pairs = reachable()
    codes = [random_code(rng, n_size, mode) for n_size, mode in pairs]
    codes += [random_code(rng, n_size, mode) for n_size, mode in
              (pairs[int(i)] for i in rng.integers(0, len(pairs), 4))]
    return codes


async def list_random(dut, list_size):
    """Random codes at every reachable N and rate-matching mode, AWGN and noise LLRs, result backpressure."""
    seed = 10 + list_size
    codes = list_random_codes(seed)
    items = make_items(seed, codes, list_size=list_size, early_stop=LINK == "dl", noisy=(True, True, False))
    dut._log.info(f"codes (K, E, N, mode): {[(c[0], c[1], i.code.n_size, i.code.mode) for c, i in zip(codes, items)]}")
    bench, errors = await run_items(dut, items, ready_share=0.4)
    report(dut, errors)


def saturated_llrs(rng, index, code):
    """Every byte at +31 or -31: a saturated codeword, all +31, random signs, or a codeword with a few flips."""
    k_size, e_size, crc_length = code
    style = index % 4
    if style == 1:
        return np.full(e_size, 31)
    if style == 2:
        return rng.choice([-31, 31], size=e_size)
    built = job.code_for(LINK, k_size, e_size, crc_length)
    payload = channel.random_payloads(rng, 1, built.a_size)
    if LINK == "dl":
        bits, _ = encode.dci_encode(payload, int(rng.integers(1, 1 << 16)), e_size)
    else:
        bits, _ = encode.uci_encode(payload, e_size, crc_length)
    llr = np.where(bits[0] == 0, 31, -31)
    if style == 3:
        flips = rng.choice(e_size, size=max(1, e_size // 16), replace=False)
        llr[flips] = -llr[flips]
    return llr


async def list_corners(dut, list_size):
    """Saturated LLRs that force ties, K near N, E at N - 1, N and N + 1, deep repetition."""
    seed = 20 + list_size
    codes = CORNERS[LINK] + DEEP_REPETITION[LINK] + [CODES[LINK][n] for n in SIZES]
    items = make_items(seed, codes, list_size=list_size, early_stop=LINK == "dl", llrs=saturated_llrs)
    noisy = make_items(seed + 100, CORNERS[LINK], list_size=list_size, early_stop=LINK == "dl", noisy=(True, False))
    for offset, item in enumerate(noisy):
        item.index = len(items) + offset
        item.token.update(id=item.index % 16, tag=item.index % 256, cand=item.index % 64)
    items += noisy
    bench, errors = await run_items(dut, items, ready_share=0.6)
    report(dut, errors)


def special_codes():
    """The cover codes, with the (class, size) pairs they bring and those the link can reach."""
    brought = set()
    for k_size, e_size in COVER[LINK]:
        code = job.code_for(LINK, k_size, e_size, crc_length_for(k_size))
        brought |= {(cls, size) for cls, _, size in code.schedule("special")}
    return COVER[LINK], brought


def coverage_notes(items):
    """Leaf events the special-leaf cases must see: SPC parity both ways and equal smallest magnitudes."""
    seen = set()
    for item in items:
        for want in item.expected["llr"]:
            if want["cls"] not in (construct.SPC, construct.R1):
                continue
            for position, ok in enumerate(want["valid"]):
                if not ok:
                    continue
                llr = np.asarray(want["llr"][position])
                magnitude = np.sort(np.abs(llr))
                if want["cls"] == construct.SPC:
                    seen.add(("spc parity", int((llr < 0).sum() & 1)))
                if len(set(magnitude[:3].tolist())) < min(3, len(magnitude)):
                    seen.add((want["cls"], "equal smallest"))
    return seen


async def special_leaves(dut, list_size):
    """Every leaf class at every size the link reaches, noisy and saturated, and the corner codes."""
    seed = 30 + list_size
    codes, brought = special_codes()
    sizes = [1 << s for s in range(1, 6)]
    wanted = {(construct.R0, s) for s in [1] + sizes + [64, 128] + ([256] if LINK == "ul" else [])}
    wanted |= {(construct.REP, s) for s in sizes} | {(construct.R1, s) for s in sizes}
    wanted |= {(construct.SPC, s) for s in sizes[1:]}
    assert wanted <= brought, f"cover codes miss {sorted(wanted - brought)}"

    items = make_items(seed, codes, list_size=list_size, early_stop=LINK == "dl", noisy=(True, True, False))
    saturated = make_items(seed + 100, codes + CORNERS[LINK], list_size=list_size, early_stop=LINK == "dl",
                           llrs=saturated_llrs)
    for offset, item in enumerate(saturated):
        item.index = len(items) + offset
        item.token.update(id=item.index % 16, tag=item.index % 256, cand=item.index % 64)
    items += saturated
    seen = coverage_notes(items) if LEAVES == "special" else set()
    dut._log.info(f"leaf coverage: {sorted(map(str, seen))}")
    bench, errors = await run_items(dut, items, ready_share=0.5)
    if LEAVES == "special":
        for point in (("spc parity", 0), ("spc parity", 1), (construct.SPC, "equal smallest"),
                      (construct.R1, "equal smallest")):
            if point not in seen:
                errors.append(f"cover point not reached: {point}")
    report(dut, errors)


async def small_roots(dut, list_size):
    """N = 32 and 64 in every mode the link reaches, noisy, noise and saturated LLRs: the root steps read a-
    and b-chunks from one row of the channel memory."""
    seed = 50 + list_size
    rng = np.random.default_rng(seed)
    pairs = [(n_size, mode) for n_size, mode in reachable() if n_size <= 64]
    codes = [random_code(rng, n_size, mode) for n_size, mode in pairs for _ in range(2)]
    codes += [code for code in CORNERS[LINK] if job.code_for(LINK, *code, crc_length_for(code[0])).n_size <= 64]
    items = make_items(seed, codes, list_size=list_size, early_stop=LINK == "dl", noisy=(True, False))
    saturated = make_items(seed + 100, codes, list_size=list_size, early_stop=LINK == "dl", llrs=saturated_llrs)
    for offset, item in enumerate(saturated):
        item.index = len(items) + offset
        item.token.update(id=item.index % 16, tag=item.index % 256, cand=item.index % 64)
    items += saturated
    dut._log.info(f"codes (K, E, N, mode): {[(i.code.k_size, i.code.e_size, i.code.n_size, i.code.mode) for i in items]}")
    bench, errors = await run_items(dut, items, ready_share=0.7)
    report(dut, errors)


async def perf_cycles(dut):
    """Decode cycles per codeword for N = 32 .. N_MAX at L = 1, 2, 4 and 8, and schedule waits."""
    codes = [CODES[LINK][n] for n in SIZES]
    items = []
    for list_size in (1, 2, 4, 8):
        batch = make_items(40 + list_size, codes, list_size=list_size, noisy=(True,))
        for item in batch:
            item.index = len(items)
            item.token.update(id=item.index % 16, tag=item.index % 256, cand=item.index % 64)
            items.append(item)
    bench, errors = await run_items(dut, items)
    lines = [f"decode cycles per codeword, {LEAVES} leaves, N_MAX = {N_MAX}",
             "   N     L  cycles  PE budget  schedule waits"]
    for item in items:
        budget = step_cycles(item.code, LEAVES, item.list_size, bubbles=True)
        lines.append(f"{item.code.n_size:4d}  {item.list_size:4d}  {item.cycles!s:>6}  {budget:9d}  "
                     f"{item.waits if item.waits is not None else 'n/a':>14}")
    if bench.wait_counter is None:
        errors.append("schedule wait counter u_tree_seq.sched_wait_cycles_q missing")
    for line in lines:
        dut._log.info(line)
    (Path(os.environ.get("LMT_PERF_DIR", ".")) / f"perf_{LEAVES}.txt").write_text("\n".join(lines) + "\n")
    report(dut, errors)


async def count_high(dut, handle, counter):
    while True:
        await FallingEdge(dut.clk)
        counter[0] += int(handle.value)


# Codes whose first CRC check comes early and whose bit-leaf schedule is long, from a sweep of the downlink codes
BUILD_CUT_CODES = [(37, 65), (36, 73), (36, 74), (36, 78), (36, 77), (40, 67), (38, 66), (39, 70)]


@cocotb.test()
async def sched_build_cut(dut):
    """Noise jobs at L = 1 with early termination, each started on an idle core, so it decodes on a schedule that
    is still being built. With bit leaves some stop at a CRC check before their last leaf is written, and the
    builder must then stop too. A clean codeword follows each one and is built in the other half."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    cuts = [0]
    cocotb.start_soon(count_high(dut, find(dut, "u_tree_seq.build_abort"), cuts))
    errors = []
    for seed in range(4):
        rng = np.random.default_rng(60 + seed)
        for index, (k_size, e_size) in enumerate(BUILD_CUT_CODES):
            code = (k_size, e_size, 24)
            follower = BUILD_CUT_CODES[(index + 1) % len(BUILD_CUT_CODES)] + (24,)
            items = [Job(0, rng, 60 + seed, code, noisy=False, early_stop=True),
                     Job(1, rng, 60 + seed, follower, noisy=True, early_stop=True, snr_db=8.0)]
            bench = Bench(dut, items)
            await bench.reset()
            bench.start()
            await bench.wait()
            errors += bench.stream_errors(True) + record_errors(dut, items, bench.records)
    dut._log.info(f"schedule builds cut by early termination: {cuts[0]}")
    if cuts[0] == 0:
        errors.append("no schedule build was cut by early termination")
    report(dut, errors)


# bit-flip retry
# CRC-11 codes on the uplink, CRC-24 with early termination on the interleaved CRC on the downlink
RETRY_CODES = {
    "ul": [(40, 120, 11), (60, 240, 11), (120, 500, 11), (200, 1000, 11)],
    "dl": [(40, 108, 24), (64, 216, 24), (64, 432, 24), (100, 291, 24)],
}
RETRY_SNRS = (-4.0, -3.0, -2.0, -1.0, 0.0)
FLIPS_MAX = PKG["FLIPS_MAX"]
SCAN_FRAMES = 32
SCAN_ROUNDS = 60

# outcomes of a decode with flips = FLIPS_MAX, by (attempt, CRC passed)
OUTCOMES = {
    "first": lambda attempt, ok: attempt == 0 and ok,
    "second": lambda attempt, ok: attempt == 1 and ok,
    "later": lambda attempt, ok: attempt >= 2 and ok,
    "never": lambda attempt, ok: attempt == FLIPS_MAX and not ok,
}


def scan_retry_inputs(seed, list_size, early_stop, wanted=tuple(OUTCOMES), first_code=0):
    """Channel LLRs at low SNR from a fixed seed, one for each wanted outcome of the model's decode with
    flips = FLIPS_MAX: {outcome: (code, rnti, llr)}. The codes from first_code on and the SNRs are taken in
    turn, a batch of frames each, until every outcome is found."""
    rng = np.random.default_rng(seed)
    codes = RETRY_CODES[LINK]
    found = {}
    for round_index in range(SCAN_ROUNDS):
        code = codes[(first_code + round_index) % len(codes)]
        snr_db = RETRY_SNRS[(round_index // len(codes)) % len(RETRY_SNRS)]
        k_size, e_size, crc_length = code
        built = job.code_for(LINK, k_size, e_size, crc_length)
        rnti = int(rng.integers(1, 1 << 16)) if LINK == "dl" else 0
        payload = channel.random_payloads(rng, SCAN_FRAMES, built.a_size)
        if LINK == "dl":
            bits, _ = encode.dci_encode(payload, rnti, e_size)
        else:
            bits, _ = encode.uci_encode(payload, e_size, crc_length)
        llr = channel.quantize(channel.awgn_llr(rng, bits, snr_db))
        result = decoder.decode(built, ratemat.recover(built, llr), list_size, LEAVES, early_stop,
                                construct.rnti_mask(rnti, crc_length), flips=FLIPS_MAX)
        for frame in range(SCAN_FRAMES):
            outcome = (int(result.attempt[frame]), int(result.status[frame]) == decoder.CRC_OK)
            for name in wanted:
                if name not in found and OUTCOMES[name](*outcome):
                    found[name] = (code, rnti, llr[frame])
        if len(found) == len(wanted):
            break
    return found


def renumber(items):
    for index, item in enumerate(items):
        item.index = index
        item.token.update(id=index % 16, tag=index % 256, cand=index % 64)
    return items


def retry_items(seed, list_size):
    """Jobs that pass at attempt 1, at a later attempt and never, one that runs out of flips, one that passes
    at once with flips, noise with flips, and jobs without flips between them, back to back."""
    early_stop = LINK == "dl"
    # each outcome starts its search at another code, so that the retries cover several N
    found = {}
    for position, name in enumerate(OUTCOMES):
        found.update(scan_retry_inputs(seed + position, list_size, early_stop, wanted=(name,),
                                       first_code=position))
    missing = [name for name in OUTCOMES if name not in found]
    assert not missing, f"no input found for the outcomes {missing} (seed {seed}, L = {list_size})"
    rng = np.random.default_rng(seed + 1000)
    later = job.run(LINK, *found["later"][0], found["later"][2], list_size=list_size, early_stop=early_stop,
                    mask=construct.rnti_mask(found["later"][1], found["later"][0][2]), leaves=LEAVES,
                    flips=FLIPS_MAX)
    # outcome, flips, attempts and whether the last one passes; None leaves the job to the model
    plan = [
        ("noisy", 0, None), ("second", FLIPS_MAX, (2, True)), ("noisy", 0, None),
        ("later", FLIPS_MAX, None), ("never", FLIPS_MAX, (FLIPS_MAX + 1, False)),
        ("later", int(later.decode.attempt[0]) - 1, (int(later.decode.attempt[0]), False)),
        ("first", FLIPS_MAX, (1, True)), ("noisy", 0, None), ("noise", 3, None), ("second", 1, (2, True)),
    ]
    items = []
    for index, (name, flips, want) in enumerate(plan):
        if name in found:
            code, rnti, llr = found[name]
            item = Job(index, rng, seed, code, list_size=list_size, llr=llr, early_stop=early_stop, flips=flips,
                       rnti=rnti)
        else:
            code = RETRY_CODES[LINK][index % len(RETRY_CODES[LINK])]
            item = Job(index, rng, seed, code, list_size=list_size, noisy=name == "noisy", early_stop=early_stop,
                       flips=flips)
        item.outcome = (name, want)
        items.append(item)
    return items


def attempt_cycle_errors(bench):
    """A retried job's decode cycles are the sum of its attempts' counts. The sequencer reports the running sum
    at the end of every attempt, so each attempt adds a count that fits between its own start and end, and the
    record carries the last sum."""
    errors = []
    position = 0
    for item in bench.items:
        count = len(item.attempts)
        starts = bench.starts[position:position + count]
        position += count
        if count < 2 or item not in bench.ended:
            continue
        where = f"[sequencer] {item.describe()}"
        if len(item.ends) != count or len(starts) != count:
            errors.append(f"{where}: {len(item.ends)} decode ends and {len(starts)} starts for {count} attempts")
            continue
        total = 0
        for number, (start, (end, running)) in enumerate(zip(starts, item.ends)):
            added = running - total
            saturated = running == (1 << PKG["CYC_W"]) - 1
            if not (0 < added <= end - start or saturated):
                errors.append(f"{where}: attempt {number} adds {added} decode cycles to the sum {total}, between "
                              f"its start at cycle {start} and end at {end}")
            total = running
    return errors


def outcome_errors(items):
    """The stimulus must bring what the plan asks of each job, or the case does not test what it claims."""
    errors = []
    for item in items:
        name, want = item.outcome
        seen = (len(item.attempts), item.model.status == decoder.CRC_OK)
        if name == "later" and want is None:
            want = (seen[0], True) if seen[0] >= 3 else ("3 or more", True)
        if want is not None and seen != want:
            errors.append(f"[testbench] {item.describe()}: the model makes {seen[0]} attempt(s), passing "
                          f"{seen[1]}, the plan wants {want} for outcome {name}")
    return errors


def overlap_errors(bench):
    """Cover points of the retry: a next job's token taken during a retried job's attempts, and a record of
    the job ahead written after a retry has started."""
    trace = bench.trace
    if not trace.has_retry:
        return []
    position = 0
    prepared = traced = 0
    for index, item in enumerate(bench.items):
        count = len(item.attempts)
        starts = trace.starts[position:position + count]
        verdicts = [verdict[0] for verdict in trace.verdicts[position:position + count]]
        position += count
        if count < 2 or len(verdicts) < count:
            continue
        following = bench.items[index + 1] if index + 1 < len(bench.items) else None
        if following is not None and following.taken is not None and following.taken < verdicts[-1]:
            prepared += 1
        if index and len(bench.record_cycles) >= index and bench.record_cycles[index - 1] > starts[1]:
            traced += 1
    bench.dut._log.info(f"retried jobs with the next token taken before their verdict {prepared}, "
                        f"with the record ahead written after their first retry started {traced}")
    errors = []
    if not prepared:
        errors.append("cover point not reached: the next job taken while a job retries")
    if not traced:
        errors.append("cover point not reached: the job ahead traced back while a job retries")
    return errors


async def retry(dut, list_size):
    """Retries at one list size, bit-exact with the trace monitor, with jobs without flips between them."""
    seed = 70 + list_size
    items = retry_items(seed, list_size)
    dut._log.info("jobs (K, E, flips, attempts, status): " + ", ".join(
        f"({item.code.k_size}, {item.code.e_size}, {item.flips}, {len(item.attempts)}, {item.model.status})"
        for item in items))
    errors = outcome_errors(items)
    # long stalls of the result port keep the job ahead in traceback while a job retries
    bench, run_errors = await run_items(dut, items, ready_share=0.5, stall=(5000, 2500))
    report(dut, errors + run_errors + attempt_cycle_errors(bench) + overlap_errors(bench))


async def retry_cycles(dut):
    """Jobs that pass at attempt 0 report the same decode cycles with flips = FLIPS_MAX as with flips = 0, each
    on an idle core and back to back, where a job with flips holds the next one until its verdict."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    errors = []
    for list_size in (1, 2, 4, 8):
        seed = 80 + list_size
        found = scan_retry_inputs(seed, list_size, LINK == "dl", wanted=("first",))
        assert "first" in found, f"no input that passes at attempt 0 found (seed {seed})"
        runs = {}
        for spaced in (True, False):
            for flips in (0, FLIPS_MAX):
                rng = np.random.default_rng(seed)
                code, rnti, llr = found["first"]
                items = [Job(0, rng, seed, code, list_size=list_size, llr=llr, early_stop=LINK == "dl",
                             flips=flips, rnti=rnti)]
                items += [Job(index, rng, seed, RETRY_CODES[LINK][index % len(RETRY_CODES[LINK])],
                              list_size=list_size, early_stop=LINK == "dl", flips=flips, snr_db=6.0)
                          for index in range(1, 6)]
                for item in items:
                    if len(item.attempts) != 1 or item.model.status != decoder.CRC_OK:
                        errors.append(f"[testbench] {item.describe()}: does not pass at attempt 0")
                bench = Bench(dut, items)
                await bench.reset()
                bench.start(ready_share=1.0, spaced=spaced)
                await bench.wait()
                errors += bench.stream_errors(True) + record_errors(dut, items, bench.records)
                runs[(spaced, flips)] = [(header["cycles"], item.waits) for item, (header, _) in
                                         zip(items, bench.records)]
        for spaced in (True, False):
            plain, retried = runs[(spaced, 0)], runs[(spaced, FLIPS_MAX)]
            dut._log.info(f"L = {list_size}, {'spaced' if spaced else 'back to back'}: (cycles, waits) with "
                          f"flips 0 {plain}, with flips {FLIPS_MAX} {retried}")
            where = "on an idle core" if spaced else "back to back"
            for index, ((cycles, waits), (cycles_retry, waits_retry)) in enumerate(zip(plain, retried)):
                if cycles != cycles_retry:
                    errors.append(f"[sequencer] L = {list_size} job {index} {where}: {cycles} decode cycles "
                                  f"({waits} schedule waits) with flips 0, {cycles_retry} ({waits_retry}) with "
                                  f"flips {FLIPS_MAX}")
    report(dut, errors)


def _register(name, function, **arguments):
    async def case(dut):
        await function(dut, **arguments)

    case.__doc__ = function.__doc__
    globals()[name] = cocotb.test(name=name)(case)


for _size in (1, 2, 4, 8):
    _register(f"list_random_l{_size}", list_random, list_size=_size)
    _register(f"list_corners_l{_size}", list_corners, list_size=_size)
    _register(f"special_leaves_l{_size}", special_leaves, list_size=_size)
    _register(f"small_roots_l{_size}", small_roots, list_size=_size)
_register("perf_cycles", perf_cycles)
for _size in (1, 2, 4, 8):
    _register(f"retry_l{_size}", retry, list_size=_size)
_register("retry_cycles", retry_cycles)


# pytest entry
def core_parameters():
    """The parameter list of lmt_core, from its header."""
    text = (RTL_ROOT / "rtl" / "lmt_core.sv").read_text()
    header = text[text.index("module lmt_core"): text.index(");")]
    return set(re.findall(r"parameter\s+\w+(?:\s+\w+)?\s+(\w+)\s*=", header))


def _folder(n_max, leaves, ihp_macro):
    return f"n{n_max}" + ("_special" if leaves == "special" else "") + ("_macro" if ihp_macro else "")


def _run(testcase, n_max, leaves="bit", ihp_macro=IHP_MACRO):
    from cocotb_tools.runner import get_results

    import build

    assert "SPECIAL_LEAVES" in core_parameters(), "lmt_core has no SPECIAL_LEAVES parameter"
    if ihp_macro:
        assert "IHP_MACRO" in core_parameters(), "lmt_core has no IHP_MACRO parameter"
    runner = build.build_core(n_max, leaves, RTL_ROOT, ihp_macro)
    folder = _folder(n_max, leaves, ihp_macro)
    work_dir = ROOT / "build" / "unit_core" / (folder if RTL_ROOT == ROOT else f"{folder}_copy") / testcase
    work_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        hdl_toplevel="lmt_core",
        test_module="test_core",
        testcase=testcase,
        build_dir=runner.build_dir,
        test_dir=work_dir,
        results_xml=str(work_dir / "results.xml"),
        plusargs=build.init_plusargs(f"{folder}/{testcase}"),
        extra_env={"PYTHONPATH": str(HERE), "LMT_N_MAX": str(n_max), "LMT_LEAVES": leaves,
                   "LMT_PERF_DIR": str(work_dir)},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{testcase}: {failed} of {total} failed"


@pytest.mark.parametrize("n_max", [1024, 512])
def test_core_decisions(n_max):
    _run("core_decisions", n_max)


@pytest.mark.parametrize("n_max", [1024, 512])
def test_core_records(n_max):
    _run("core_records", n_max)


@pytest.mark.parametrize("n_max", [1024, 512])
def test_core_random(n_max):
    _run("core_random", n_max)


@pytest.mark.parametrize("n_max", [1024, 512])
def test_core_reset(n_max):
    _run("core_reset", n_max)


LIST_CASES = [pytest.param(f"{kind}_l{size}", n_max, leaves, id=f"{kind}_l{size}-{n_max}-{leaves}")
              for kind, leaves in (("list_random", "bit"), ("list_corners", "bit"), ("special_leaves", "special"))
              for size in (1, 2, 4, 8) for n_max in (1024, 512)]


@pytest.mark.parametrize("testcase,n_max,leaves", LIST_CASES)
def test_core_list(testcase, n_max, leaves):
    _run(testcase, n_max, leaves)


@pytest.mark.parametrize("n_max,leaves", [(1024, "bit"), (1024, "special"), (512, "bit")])
@pytest.mark.parametrize("list_size", [1, 8])
def test_core_small_roots(list_size, n_max, leaves):
    _run(f"small_roots_l{list_size}", n_max, leaves)


# retries on the uplink codes and on the downlink with early termination and the interleaved CRC
RETRY_CASES = [pytest.param(size, n_max, leaves, id=f"l{size}-{n_max}-{leaves}")
               for size in (1, 2, 4, 8) for n_max in (1024, 512) for leaves in ("special", "bit")
               if leaves == "special" or size == 1]


@pytest.mark.parametrize("list_size,n_max,leaves", RETRY_CASES)
def test_core_retry(list_size, n_max, leaves):
    _run(f"retry_l{list_size}", n_max, leaves)


@pytest.mark.parametrize("n_max,leaves", [(1024, "special"), (512, "special")])
def test_core_retry_cycles(n_max, leaves):
    _run("retry_cycles", n_max, leaves)


# downlink only: the uplink has no early termination
def test_core_sched_build_cut():
    _run("sched_build_cut", 512)


# path LLR banks on the SRAM macro models, inside the datapath
def test_core_macro():
    _run("list_random_l8", 512, ihp_macro=True)


@pytest.mark.perf
@pytest.mark.parametrize("n_max,leaves", [
    pytest.param(n_max, leaves, id=f"{n_max}-{leaves}")
    for leaves in ("bit", "special") for n_max in (1024, 512)])
def test_core_perf(n_max, leaves):
    try:
        _run("perf_cycles", n_max, leaves)
    finally:
        table = ROOT / "build" / "unit_core" / _folder(n_max, leaves, IHP_MACRO) / "perf_cycles" / f"perf_{leaves}.txt"
        if table.exists():
            print(table.read_text())
