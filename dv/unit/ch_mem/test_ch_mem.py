"""Channel memory unit testbench: rate recovery writes lmt_ch_mem, the decoder port reads it back."""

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
RR_DIR = ROOT / "dv" / "unit" / "rate_recovery"
for folder in (ROOT / "dv" / "model", ROOT / "dv" / "tb", RR_DIR):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import lmt_structs as fields  # noqa: E402
from lmt_model import construct, ratemat, tables  # noqa: E402
from rr_bench import BUF_SIZE, LANES, LLR_MAX, MODE_NAMES, Bench, Job, random_job  # noqa: E402

# LMT_RTL_ROOT points the build at a copy of the tree, as for the core testbench
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))
N_MAX = int(os.environ.get("LMT_N_MAX", "1024"))
ROW_LLRS = 64
LLR_W = 8
POS_W = 10
# spacing of the combinational probes within one cycle
PROBE_PS = 100


def model_llrs(job, buffer):
    """The model's channel LLRs of a job, from its received LLRs."""
    code = construct.Code(link="ul", k_size=0, e_size=job.e_size, crc_length=0)
    code.n_size = job.n_size
    code.mode = MODE_NAMES[job.mode]
    code.jmap = tables.subblock_map(job.n_size)
    return ratemat.recover(code, buffer[job.base : job.base + job.e_size], ilv=job.ilv)[0].astype(int)


def describe(job):
    mode = MODE_NAMES[job.mode]
    return (f"job {job.seq} (N={job.n_size} E={job.e_size} {mode} ilv={int(job.ilv)} base={job.base}"
            f"{' shared' if job.share else ''})")


class ChBench(Bench):
    """The rate recovery bench with lmt_ch_mem behind it and a decoder on the read port.

    The memory itself is the store. No check relies on a channel model of the
    bench's own, and a job's half is read back through the decoder port: in the
    cycle its prep token is handed over, the earliest cycle the decoder may
    read it, and again in the cycle it is released. All rows are probed one
    after the other within that cycle. A job marked with hold_for keeps its
    half until that later job is handed over, and meanwhile the decoder reads
    random rows of it every cycle.
    """

    def __init__(self, dut, rng, **kwargs):
        super().__init__(dut, rng, **kwargs)
        self.readbacks = []
        self.reference = None
        self.reference_reads = 0
        self.reads_during_combining = 0
        self.read_back_jobs = 0
        # what the write port last wrote to every position, for the failure messages
        self.port = np.zeros((2, N_MAX), dtype=np.int64)

    def model(self, job):
        if not job.share:
            job.expected = model_llrs(job, self.buffer)
        return job

    async def reset(self):
        dut = self.dut
        dut.dp_ch_rd_valid.value = 0
        dut.dp_ch_rd_half.value = 0
        dut.dp_ch_rd_row_a.value = 0
        dut.dp_ch_rd_row_b.value = 0
        await super().reset()

    async def watch_port(self):
        """Samples the write port late in every cycle, once the buffer read data has settled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await Timer(4, unit="ns")
            enables = int(dut.rr_ch_wr_en.value)
            if not enables:
                continue
            half = int(dut.rr_ch_wr_half.value)
            accumulate = int(dut.rr_ch_wr_acc.value)
            addresses = fields.lanes(int(dut.rr_ch_wr_addr.value), LANES, POS_W)
            values = fields.lanes(int(dut.rr_ch_wr_llr.value), LANES, LLR_W, signed=True)
            for lane in range(LANES):
                if enables >> lane & 1:
                    total = values[lane] + (self.port[half, addresses[lane]] if accumulate else 0)
                    self.port[half, addresses[lane]] = max(-LLR_MAX, min(LLR_MAX, total))

    def apply_writes(self):
        pass

    def check_half(self, job, half, when):
        self.readbacks.append((job, half, when))

    def release(self):
        if self.releases:
            job = self.releases[0][1]
            if getattr(job, "hold_for", None) is not None and \
                    job.hold_for not in [other.seq for other, _ in self.accepted]:
                self.dut.seq_rr_ch_release.value = 0
                return
        super().release()

    async def probe(self, half, row_a, row_b):
        dut = self.dut
        dut.dp_ch_rd_valid.value = 1
        dut.dp_ch_rd_half.value = half
        dut.dp_ch_rd_row_a.value = row_a
        dut.dp_ch_rd_row_b.value = row_b
        await Timer(PROBE_PS, unit="ps")
        return (fields.lanes(int(dut.ch_dp_row_a.value), ROW_LLRS, LLR_W, signed=True),
                fields.lanes(int(dut.ch_dp_row_b.value), ROW_LLRS, LLR_W, signed=True))

    def compare(self, job, half, row, values, when):
        for lane, observed in enumerate(values):
            position = row * ROW_LLRS + lane
            if position >= job.n_size:
                break
            expected = int(job.expected[position])
            if observed != expected:
                self.errors.append(
                    f"{describe(job)} half {half} {when}, cycle {self.cycle}: position {position} "
                    f"expected {expected} observed {observed} (the write port gave {int(self.port[half, position])})")
                return

    async def read_back(self, job, half, when):
        used = (job.n_size + ROW_LLRS - 1) // ROW_LLRS
        for first in range(0, used, 2):
            second = min(first + 1, used - 1)
            row_a, row_b = await self.probe(half, first, second)
            self.compare(job, half, first, row_a, f"read back {when}")
            self.compare(job, half, second, row_b, f"read back {when}")
        if when == "at hand-over":
            self.read_back_jobs += 1
            if getattr(job, "hold_for", None) is not None:
                self.reference = (job, half)
        elif self.reference is not None and job is self.reference[0]:
            self.reference = None

    async def read_ports(self):
        dut = self.dut
        if self.readbacks:
            for job, half, when in self.readbacks:
                await self.read_back(job, half, when)
            self.readbacks = []
        elif self.reference is not None:
            job, half = self.reference
            used = (job.n_size + ROW_LLRS - 1) // ROW_LLRS
            first, second = self.rng.randrange(used), self.rng.randrange(used)
            row_a, row_b = await self.probe(half, first, second)
            self.compare(job, half, first, row_a, "while the other half is written")
            self.compare(job, half, second, row_b, "while the other half is written")
            self.reference_reads += 1
            if int(dut.rr_ch_wr_en.value) and int(dut.rr_ch_wr_acc.value):
                assert int(dut.rr_ch_wr_half.value) != half, "combining into the half under read"
                self.reads_during_combining += 1
        else:
            dut.dp_ch_rd_valid.value = 0

    async def tick(self):
        await super().tick()
        await self.read_ports()

    async def drain_tick(self):
        await super().drain_tick()
        await self.read_ports()

    async def run(self, max_cycles):
        await super().run(max_cycles)
        self.dut.dp_ch_rd_valid.value = 0


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    assert len(dut.ctor_rr_prep) == fields.width(fields.PREP), "lmt_prep_t layout changed"
    assert len(dut.ch_dp_row_a) == ROW_LLRS * LLR_W, "decoder row is not 64 LLRs"
    bench = ChBench(dut, random.Random(seed), **kwargs)
    await bench.reset()
    cocotb.start_soon(bench.watch_port())
    return bench


def sizes():
    return [1 << n_log for n_log in range(5, N_MAX.bit_length())]


def queue(bench, seq, n_size, e_size, mode, base=None, **options):
    if base is None:
        base = bench.rng.randint(0, BUF_SIZE - e_size)
    job = bench.model(Job(seq, n_size.bit_length() - 1, e_size, mode, base, bench.buffer, **options))
    bench.queue(job)
    return job


async def finish(bench, max_cycles):
    await bench.run(max_cycles)
    assert bench.read_back_jobs == len(bench.accepted), "a job was not read back"
    bench.dut._log.info(f"{bench.read_back_jobs} jobs read back, {bench.reference_reads} reads of a held half, "
                        f"{bench.reads_during_combining} of them while the other half combined")


# cases
async def every_length(dut, mode):
    """Every N with E on both sides of the aligned values, random unaligned bases."""
    bench = await start(dut, 11 + mode, ready_rate=0.8, release_delay=(0, 3))
    seq = 0
    for n_size in sizes():
        if mode == fields.RM_REPEAT:
            lengths = [n_size, n_size + 8, 2 * n_size + 3, 3 * n_size - 1]
        else:
            lengths = [n_size - 1, n_size - 8, n_size // 2 + 5, (3 * n_size) // 4, 7]
        for e_size in lengths:
            queue(bench, seq, n_size, e_size, mode)
            seq += 1
    await finish(bench, 60_000)


async def puncturing_unaligned_start(dut):
    """Puncturing walks that start at N - E with N - E mod 8 from 1 to 7, from aligned and unaligned bases."""
    bench = await start(dut, 21, ready_rate=0.9, release_delay=(0, 2))
    seq = 0
    for n_size in sizes():
        for skip in (1, 2, 3, 5, 7, 9, 13, 31, 33):
            if skip >= n_size:
                continue
            base = bench.rng.choice([8 * bench.rng.randint(0, 900), bench.rng.randint(0, BUF_SIZE - n_size)])
            queue(bench, seq, n_size, n_size - skip, fields.RM_PUNCTURE, base=base)
            seq += 1
    await finish(bench, 60_000)


async def repetition_long(dut):
    """N = 32 and 64 repeated up to E = 8,192, over the saturated stretches of the buffer, from three bases."""
    bench = await start(dut, 22, release_delay=(0, 2))
    seq = 0
    for n_size, e_size, base in [(32, BUF_SIZE, 0), (32, BUF_SIZE - 1, 1), (32, BUF_SIZE - 7, 7),
                                 (64, BUF_SIZE, 0), (32, 5000, 1024)]:
        queue(bench, seq, n_size, e_size, fields.RM_REPEAT, base=base)
        seq += 1
    await finish(bench, 20_000)


async def repetition_wrap(dut):
    """The repetition walk wrapping from N - 1 to 0 inside a group of eight LLRs, at every N."""
    bench = await start(dut, 23, ready_rate=0.9, release_delay=(0, 2))
    seq = 0
    for n_size in sizes():
        for extra in (1, 3, 5, 7):
            for copies in (1, 2):
                base = 8 * bench.rng.randint(0, 500) + bench.rng.randint(0, 7)
                queue(bench, seq, n_size, copies * n_size + extra, fields.RM_REPEAT, base=base)
                seq += 1
    await finish(bench, 60_000)


async def ilv_uplink(dut):
    """ilv = 1: E = 8,192, 7,801, the uplink target lengths and small E in every mode, LLRs arriving a beat at a time."""
    bench = await start(dut, 24, ready_rate=0.8, release_delay=(0, 10), load_rate=0.8)
    specs = [(1024, 8192, fields.RM_REPEAT), (32, 8192, fields.RM_REPEAT), (1024, 7801, fields.RM_REPEAT),
             (1024, 1600, fields.RM_REPEAT), (1024, 1060, fields.RM_REPEAT), (1024, 700, fields.RM_SHORTEN),
             (1024, 700, fields.RM_PUNCTURE), (32, 18, fields.RM_PUNCTURE), (32, 25, fields.RM_SHORTEN),
             (32, 33, fields.RM_REPEAT), (128, 91, fields.RM_PUNCTURE), (64, 100, fields.RM_REPEAT),
             (256, 250, fields.RM_SHORTEN), (512, 333, fields.RM_PUNCTURE)]
    for seq, (n_size, e_size, mode) in enumerate(specs):
        queue(bench, seq, n_size, e_size, mode, ilv=True)
    await finish(bench, 150_000)


async def read_during_combining(dut):
    """Random rows of a held half read every cycle while repetition combining writes the other half."""
    bench = await start(dut, 25, release_delay=(0, 1))
    pairs = [((1024, 900, fields.RM_PUNCTURE), (1024, 8192, 0)),
             ((64, 50, fields.RM_SHORTEN), (32, 8192, 0)),
             ((512, 2000, fields.RM_REPEAT), (128, 5000, 700)),
             ((32, 100, fields.RM_REPEAT), (1024, 3000, 5000)),
             ((256, 200, fields.RM_PUNCTURE), (64, 4000, 4003))]
    seq = 0
    for (n_held, e_held, mode), (n_size, e_size, base) in pairs:
        held = queue(bench, seq, n_held, e_held, mode)
        queue(bench, seq + 1, n_size, e_size, fields.RM_REPEAT, base=base)
        held.hold_for = seq + 1
        seq += 2
    await finish(bench, 30_000)
    assert bench.reads_during_combining > 1000, \
        f"only {bench.reads_during_combining} decoder reads in cycles with a combining write"


async def random_mix(dut):
    """Random codes of every size and mode with shared halves, decoder backpressure and slow releases."""
    bench = await start(dut, 26, ready_rate=0.6, release_delay=(0, 30))
    previous = None
    for seq in range(50):
        job = bench.model(random_job(bench, seq, previous))
        bench.queue(job)
        previous = job
    await finish(bench, 150_000)


def _register(name, function, **arguments):
    async def case(dut):
        await function(dut, **arguments)

    case.__doc__ = function.__doc__
    globals()[name] = cocotb.test(name=name)(case)


_register("every_length_puncturing", every_length, mode=fields.RM_PUNCTURE)
_register("every_length_shortening", every_length, mode=fields.RM_SHORTEN)
_register("every_length_repetition", every_length, mode=fields.RM_REPEAT)
for _name, _function in [("puncturing_unaligned_start", puncturing_unaligned_start),
                         ("repetition_long", repetition_long), ("repetition_wrap", repetition_wrap),
                         ("ilv_uplink", ilv_uplink), ("read_during_combining", read_during_combining),
                         ("random_mix", random_mix)]:
    _register(_name, _function)

CASES = ["every_length_puncturing", "every_length_shortening", "every_length_repetition",
         "puncturing_unaligned_start", "repetition_long", "repetition_wrap", "ilv_uplink",
         "read_during_combining", "random_mix"]


# pytest entry
def sources():
    rtl = RTL_ROOT / "rtl"
    return [rtl / "lmt_pkg.sv", rtl / "gen" / "lmt_tables_pkg.sv", rtl / "lmt_fifo.sv", rtl / "lmt_ilv_pkg.sv",
            rtl / "lmt_ilv_geom.sv", rtl / "lmt_rate_recovery.sv", rtl / "lmt_ch_pack.sv",
            rtl / "lmt_ch_slice.sv", rtl / "lmt_ch_mem.sv",
            rtl / "chk" / "lmt_fifo_chk.sv", rtl / "chk" / "lmt_rate_recovery_chk.sv",
            rtl / "chk" / "lmt_ch_mem_chk.sv", HERE / "lmt_ch_mem_harness.sv"]


def rate_recovery_ports():
    text = (RTL_ROOT / "rtl" / "lmt_rate_recovery.sv").read_text()
    start = text.index("module lmt_rate_recovery")
    return text[start : text.index(");", start)]


# the smallest build, one row a half, with the cases whose codes fit in it
SMALL_CASES = ["every_length_puncturing", "every_length_shortening", "every_length_repetition",
               "puncturing_unaligned_start", "repetition_long", "repetition_wrap"]


@pytest.mark.parametrize("case,n_max", [(case, 1024) for case in CASES] + [(case, 64) for case in SMALL_CASES])
def test_ch_mem(case, n_max):
    import build

    missing = [str(source) for source in sources() if not source.is_file()]
    assert not missing, f"sources missing: {missing}"
    defines = ["+define+LMT_RR_WR_BUSY"] if "ch_rr_wr_busy" in rate_recovery_ports() else []
    runner = build.build_unit("lmt_ch_mem_harness", sources(), parameters={"N_MAX": n_max},
                              build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)] + defines, timescale=build.TIMESCALE)
    name = f"unit_ch_mem/n{n_max}" + ("" if RTL_ROOT == ROOT else "_copy")
    python_path = os.pathsep.join([str(HERE), str(RR_DIR)] + [str(path) for path in build.PYTHON_PATHS] +
                                  [os.environ.get("PYTHONPATH", "")])
    build.run(runner, "lmt_ch_mem_harness", name, "test_ch_mem", case,
              extra_env={"PYTHONPATH": python_path, "LMT_N_MAX": str(n_max)})
