"""Bring-up test of lmt_core: job tokens in, leaf decisions and result records checked against lmt_model."""

import os
import sys
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lmt_model import channel, construct, decoder, encode, job, ratemat  # noqa: E402

N_MAX = int(os.environ.get("LMT_N_MAX", "1024"))
LINK = "ul" if N_MAX == 1024 else "dl"
BANKS = 8
BANK_DEPTH = 1024
LLR_CH_W = 6
PM_W = 10
L_MAX = 8
LEAF_MAX = 32
RES_DATA_W = 64
CRC_CODES = {6: 0, 11: 1, 24: 2}
TIMEOUT = 40000

# packed structs of lmt_pkg, most significant field first
JOB = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("e", 14), ("llr_base", 13),
    ("crc", 2), ("crc_ilv", 1), ("rnti", 16), ("list_log2", 2), ("early_stop", 1),
    ("pm_gap_min", 10), ("bit_ilv", 1), ("share_llr", 1),
]
DEC = [
    ("slot_valid", 8), ("src_slot", 24), ("bits", L_MAX * LEAF_MAX), ("info_mask", LEAF_MAX),
    ("first_info", 10), ("first_bit", 10), ("last", 1),
]
RES_HDR = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("a_len", 10), ("status", 2),
    ("pm_gap", 10), ("cycles", 16),
]


def pack(fields, values):
    word = 0
    for name, size in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << size), f"{name}={value} does not fit in {size} bits"
        word = (word << size) | value
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


# one (K, E, CRC length) per mother code length: uplink codes at N_MAX = 1024,
# downlink DCI codes at N_MAX = 512
CODES = {
    "ul": {
        32: (18, 30, 6),
        64: (25, 60, 6),
        128: (40, 120, 11),
        256: (60, 240, 11),
        512: (120, 500, 11),
        1024: (200, 1000, 11),
    },
    "dl": {
        64: (36, 48, 24),
        128: (40, 108, 24),
        256: (64, 216, 24),
        512: (64, 432, 24),
    },
}
SIZES = sorted(CODES[LINK])


def leaf_llrs(d, u):
    """Leaf LLRs of successive cancellation along the decided u, from the model's f and g."""
    out = np.zeros(len(d), dtype=np.int64)

    def node(alpha, first):
        size = len(alpha)
        if size == 1:
            out[first] = int(alpha[0])
            return np.array([u[first]], dtype=np.uint8)
        a, b = alpha[: size // 2], alpha[size // 2 :]
        left = node(decoder.f_minsum(a, b), first)
        right = node(decoder.g_sat(a, b, left), first + size // 2)
        return np.concatenate([left ^ right, right])

    node(np.asarray(d, dtype=np.int16), 0)
    return out


def ideal_cycles(n_size):
    """Budget: ceil(M/64) cycles a step, one bubble before an F step that reads a RAM stage."""
    n_log = n_size.bit_length() - 1
    total = 0
    for first in range(n_size):
        top = n_log - 1 if first == 0 else min((first & -first).bit_length() - 1, n_log - 1)
        for t in range(top, -1, -1):
            total += max(1, (1 << t) // 64)
            if t + 1 < n_log and t + 1 >= 5 and not (first >> t) & 1:
                total += 1
    return total


class Job:
    def __init__(self, index, n_size, rng, base, noisy=True, early_stop=False, code=None):
        k_size, e_size, crc_length = code if code is not None else CODES[LINK][n_size]
        self.index = index
        self.code = job.code_for(LINK, k_size, e_size, crc_length)
        assert code is not None or self.code.n_size == n_size, (n_size, self.code.n_size)
        rnti = int(rng.integers(1, 1 << 16)) if LINK == "dl" else 0
        payload = channel.random_payloads(rng, 1, self.code.a_size)
        if noisy and LINK == "dl":
            bits, _ = encode.dci_encode(payload, rnti, e_size)
        elif noisy:
            bits, _ = encode.uci_encode(payload, e_size, crc_length)
        if noisy:
            llr = channel.quantize(channel.awgn_llr(rng, bits[0], 1.0))
        else:
            llr = rng.integers(-31, 32, size=e_size)
        self.llr = np.asarray(llr, dtype=np.int64)
        self.base = base
        self.model = job.run(LINK, k_size, e_size, crc_length, self.llr, list_size=1,
                             early_stop=early_stop, mask=construct.rnti_mask(rnti, crc_length),
                             leaves="bit", trace=True)
        self.u = self.model.decode.u[0]
        self.d = ratemat.recover(self.code, self.llr[None, :])[0]
        self.leaf_llr = leaf_llrs(self.d, self.u)
        self.pm = [int(entry["pm"][0][0]) for entry in self.model.decode.trace if entry["fork"] is None]
        self.token = pack(JOB, {
            "id": index % 16, "tag": index % 256, "cand": index % 64, "k": k_size, "e": e_size,
            "llr_base": base, "crc": CRC_CODES[crc_length], "crc_ilv": int(LINK == "dl"),
            "rnti": rnti, "early_stop": int(early_stop),
        })
        self.commits = []
        self.cycles = None
        self.start_cycle = None
        self.end_cycle = None

    @property
    def terminated(self):
        return self.model.status == decoder.EARLY_TERMINATED


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = np.zeros((BANKS, BANK_DEPTH), dtype=np.int64)
        self.started = []
        self.ended = []
        self.records = []
        self.tasks = []

    def load(self, item):
        for t, value in enumerate(item.llr.tolist()):
            p = item.base + t
            self.banks[p % BANKS, p // BANKS] = int(value) & ((1 << LLR_CH_W) - 1)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fe_core_job_valid.value = 0
        dut.fe_core_job.value = 0
        dut.fe_core_res_ready.value = 1
        dut.buf_core_rd_llr.value = 0
        # every job's LLRs are in the buffer before its token
        dut.fe_core_llr_loaded.value = (1 << 14) - 1
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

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
            pending = [(bank, ((addresses >> (bank * 11)) & 0x7FF) % BANK_DEPTH)
                       for bank in range(BANKS) if (enable >> bank) & 1]

    async def submit(self, items):
        """Presents each token from the current cycle on, holding it until taken."""
        dut = self.dut
        for item in items:
            dut.fe_core_job.value = item.token
            dut.fe_core_job_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if int(dut.core_fe_job_ready.value):
                    break
            await FallingEdge(dut.clk)
            dut.fe_core_job_valid.value = 0

    async def monitor(self, items):
        """Leaf commits, PMs and job ends, seen inside the core."""
        dut = self.dut
        current = None
        pm_pending = False
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            if pm_pending:
                current.commits[-1]["pm"] = int(dut.u_pm_unit.pm_q.value) & ((1 << PM_W) - 1)
                pm_pending = False
            if int(dut.seq_dp_start.value):
                current = items[len(self.started)]
                current.start_cycle = cycle
                self.started.append(current)
            if int(dut.pm_dp_commit_valid.value):
                dec = unpack(DEC, int(dut.pm_dp_commit.value))
                llr = int(dut.pe_dp_llr.value) & 0xFF
                current.commits.append({"first": dec["first_bit"], "bit": dec["bits"] & 1,
                                        "llr": llr - 256 if llr > 127 else llr,
                                        "fork": int(dut.pm_dp_commit_fork.value), "last": dec["last"]})
                pm_pending = True
            if int(dut.seq_crc_end.value):
                current.cycles = int(dut.seq_crc_cycles.value)
                current.end_cycle = cycle
                self.ended.append(current)

    async def backpressure(self, seed, ready_share):
        """Holds the result port not ready for a random share of cycles."""
        rng = np.random.default_rng(seed)
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.fe_core_res_ready.value = int(rng.random() < ready_share)

    async def results(self):
        dut = self.dut
        beats = []
        while True:
            await RisingEdge(dut.clk)
            if int(dut.core_fe_res_valid.value) and int(dut.fe_core_res_ready.value):
                beats.append(int(dut.core_fe_res_data.value))
                if int(dut.core_fe_res_last.value):
                    self.records.append((unpack(RES_HDR, int(dut.core_fe_res_hdr.value)), beats))
                    beats = []


def check_decisions(item):
    """Every leaf of the job committed in order with the model's bit and PM."""
    n_size = item.code.n_size
    errors = []
    # an early-terminated job stops committing where the CRC unit aborts it
    expected = list(range(len(item.commits))) if item.terminated else list(range(n_size))
    if [c["first"] for c in item.commits] != expected:
        errors.append(f"job {item.index}: leaves {len(item.commits)} of {n_size} or out of order")
        return errors
    for commit in item.commits:
        p = commit["first"]
        frozen = bool(item.code.frozen[p])
        if commit["fork"] == frozen:
            errors.append(f"job {item.index} bit {p}: fork {commit['fork']} on frozen={frozen}")
        if commit["llr"] != item.leaf_llr[p]:
            errors.append(f"job {item.index} bit {p}: leaf LLR {commit['llr']}, model {item.leaf_llr[p]}")
        if commit["bit"] != int(item.u[p]):
            errors.append(f"job {item.index} bit {p}: decision {commit['bit']}, model {item.u[p]}")
        if commit["pm"] != item.pm[p]:
            errors.append(f"job {item.index} bit {p}: PM {commit['pm']}, model {item.pm[p]}")
        if commit["last"] != int(p == n_size - 1) or commit["pm"] is None:
            errors.append(f"job {item.index} bit {p}: last flag {commit['last']}")
        if len(errors) > 8:
            break
    return errors


def random_code(rng):
    """(K, E, CRC length) drawn across sizes and rate-matching modes."""
    if LINK == "dl":
        k_size = int(rng.integers(36, 125))
        return k_size, int(rng.integers(max(k_size + 8, 48), 800)), 24
    k_size = int(rng.choice([rng.integers(18, 26), rng.integers(31, 200)]))
    return k_size, int(rng.integers(k_size + 8, 800)), 6 if k_size < 26 else 11


def make_jobs(seed, sizes, noisy_pattern, early_stop=False, codes=None):
    rng = np.random.default_rng(seed)
    items = []
    base = 0
    for index, n_size in enumerate(sizes):
        item = Job(index, n_size, rng, base, noisy=noisy_pattern[index % len(noisy_pattern)],
                   early_stop=early_stop, code=None if codes is None else codes[index])
        base = (base + item.code.e_size + 7) // 8 * 8
        items.append(item)
    assert base <= BANKS * BANK_DEPTH
    return items


def start_bench(dut, items, ready_share=1.0):
    bench = Bench(dut)
    for item in items:
        bench.load(item)
    bench.tasks = [cocotb.start_soon(bench.buffer()), cocotb.start_soon(bench.monitor(items)),
                   cocotb.start_soon(bench.results()), cocotb.start_soon(bench.submit(items))]
    if ready_share < 1.0:
        bench.tasks.append(cocotb.start_soon(bench.backpressure(7, ready_share)))
    return bench


async def wait_jobs(dut, bench, items, wait_records):
    for _ in range(TIMEOUT):
        await RisingEdge(dut.clk)
        done = len(bench.ended) == len(items)
        if wait_records:
            done = done and len(bench.records) == len(items)
        if done:
            break
    for task in bench.tasks:
        task.cancel()


async def run_jobs(dut, items, wait_records, ready_share=1.0):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    bench = start_bench(dut, items, ready_share)
    await wait_jobs(dut, bench, items, wait_records)
    return bench


def check_records(dut, items, records):
    assert len(records) == len(items), f"{len(records)} of {len(items)} records"
    statuses = [header["status"] for header, _ in records]
    dut._log.info(f"record status counts (ok, fail, early): {[statuses.count(s) for s in range(3)]}")
    for item, (header, beats) in zip(items, records):
        model = item.model
        assert header["id"] == item.index % 16
        assert header["status"] == model.status, (item.index, header, model.status)
        assert header["cycles"] == item.cycles, (item.index, header, item.cycles)
        if item.terminated:
            continue
        ideal = ideal_cycles(item.code.n_size)
        assert header["cycles"] >= ideal, f"{item.index}: {header['cycles']} cycles, below the ideal {ideal}"
        assert header["pm_gap"] == model.pm_gap, (item.index, header, model.pm_gap)
        words = (len(model.payload) + RES_DATA_W - 1) // RES_DATA_W
        assert beats[:words] == job.pack_bits(model.payload, RES_DATA_W, words), item.index


@cocotb.test()
async def core_decisions(dut):
    """Bit-leaf decisions and PMs at L = 1 for N = 32 .. N_MAX, and decode cycles."""
    sizes = SIZES
    items = make_jobs(1, sizes + sizes[::-1], [True, False])
    bench = await run_jobs(dut, items, wait_records=False)

    assert len(bench.ended) == len(items), f"{len(bench.ended)} of {len(items)} jobs ended"
    errors = []
    for item in items:
        errors += check_decisions(item)
    for item in items[: len(sizes)]:
        n_size = item.code.n_size
        dut._log.info(f"N = {n_size:4d}: {item.cycles:5d} decode cycles, budget "
                      f"{ideal_cycles(n_size):5d}")
    gaps = [after.start_cycle - before.end_cycle for before, after in zip(items, items[1:])]
    dut._log.info(f"cycles from a job's end to the next job's start: {gaps}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def core_records(dut):
    """Result records against the model under result backpressure, with early termination on the downlink."""
    items = make_jobs(2, SIZES + SIZES[::-1], [True, False, True], early_stop=LINK == "dl")
    bench = await run_jobs(dut, items, wait_records=True, ready_share=0.3)
    check_records(dut, items, bench.records)


@cocotb.test()
async def core_random(dut):
    """Random codes over every rate-matching mode, decisions and records."""
    rng = np.random.default_rng(5)
    codes = [random_code(rng) for _ in range(10)]
    items = make_jobs(6, [None] * len(codes), [True, False], early_stop=LINK == "dl", codes=codes)
    modes = sorted({item.code.mode for item in items})
    dut._log.info(f"codes (K, E, N): {[(c[0], c[1], i.code.n_size) for c, i in zip(codes, items)]}, {modes}")
    bench = await run_jobs(dut, items, wait_records=True, ready_share=0.5)

    errors = []
    for item in items:
        errors += check_decisions(item)
    assert not errors, "\n".join(errors[:20])
    check_records(dut, items, bench.records)


@cocotb.test()
async def core_reset(dut):
    """Reset in the middle of a decode, then new jobs from the first cycle after reset."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    first = make_jobs(3, [SIZES[-1], SIZES[-2], SIZES[-1]], [True])
    bench = Bench(dut)
    await bench.reset()
    bench = start_bench(dut, first)
    while len(bench.started) < 2:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 100)
    for task in bench.tasks:
        task.cancel()

    # the second set overlaps the first set's buffer space, so stale LLRs would show
    second = make_jobs(4, [SIZES[-2], SIZES[0], SIZES[-1]], [False, True])
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.fe_core_job_valid.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = start_bench(dut, second)
    await wait_jobs(dut, bench, second, wait_records=True)

    errors = []
    for item in second:
        errors += check_decisions(item)
    assert not errors, "\n".join(errors[:20])
    check_records(dut, second, bench.records)


UNITS = ["fifo", "core", "tree_seq", "llr_mem", "psum", "pm_unit", "code_ctor", "rate_recovery",
         "crc_unit", "result_writer"]


# LMT_RTL_ROOT points the build at a copy of the tree, for example a mutant
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))


def _runner(n_max):
    from cocotb_tools.runner import get_runner

    sources = [RTL_ROOT / line.strip()
               for line in (RTL_ROOT / "rtl" / "lmt_core.f").read_text().splitlines()
               if line.strip() and not line.startswith("//")]
    sources += [path for path in (RTL_ROOT / "rtl" / "chk" / f"lmt_{unit}_chk.sv" for unit in UNITS)
                if path.exists()]
    build_dir = ROOT / "build" / "unit_core" / (f"n{n_max}" if RTL_ROOT == ROOT else f"n{n_max}_copy")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="lmt_core",
        parameters={"N_MAX": n_max},
        build_dir=build_dir,
        build_args=["--assert", "-Wno-fatal", "-O2", "-y", str(RTL_ROOT / "rtl"),
                    str(ROOT / "syn" / "verilator_waivers.vlt")],
        always=False,
    )
    return runner, build_dir


def _run(testcase, n_max):
    from cocotb_tools.runner import get_results

    runner, build_dir = _runner(n_max)
    results = runner.test(
        hdl_toplevel="lmt_core",
        test_module="test_core",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / f"{testcase}.xml"),
        extra_env={"PYTHONPATH": str(HERE), "LMT_N_MAX": str(n_max)},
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
