"""lmt_ul latency of N = 1,024, L = 8 jobs over K, E, the CRC and ilv, one job at a time on an idle engine."""

import json

import pytest

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

import build
from core_trace import getter
from lmt_model import construct
from test_ul_jobs import LATENCY_TARGET, SLOWEST_K, magnitude_job, run_jobs
from ul_env import CLOCK_PS, MemoryTiming, mother_length, start_env

TOP = "lmt_ul"
BUILD = "tb_ul_latency_sweep"
MODULE = __name__.rsplit(".", 1)[-1]
REPORT = build.build_dir(BUILD) / "sweep"

E_MAX = 8192
# from this E on, a CRC-11 payload of 360 bits or more is segmented, so K is at most 370
SEGMENTED_E = 1088
# The decode of a repetition code depends on K alone. K = 621 decodes slowest of every K at N = 1,024
# (repetition_k_low and repetition_k_high), and K = 620 at E = 1,023 slowest of every shortened and
# punctured code (ranked by a least-squares fit of the decode cycles to the leaf schedule, within 1.5 cycles
# on 1,832 measured codes, and the first 100 of the ranking measured).
SLOWEST_REPETITION_K = 621
SLOWEST_SHORTENED = (620, 1023)
SLOWEST_SHORTENED_CODES = [
    (620, 1023), (621, 1023), (632, 1023), (631, 1023), (619, 1023), (618, 1023), (619, 1022), (588, 991),
    (604, 1007), (612, 1015), (616, 1019), (618, 1021), (630, 1023), (620, 1022), (631, 1022), (630, 1022),
    (619, 1021), (589, 991), (605, 1007), (613, 1015), (617, 1019), (600, 991), (630, 1021), (599, 991),
]
GRID_E = [513, 516, 520, 528, 544, 560, 576, 577, 580, 600, 640, 660, 700, 750, 768, 800, 850, 900, 950, 1000,
          1016, 1020, 1023]


def n1024(k_size, e_size):
    return mother_length(k_size, e_size) == 1024


def legal_k(e_size):
    """CRC-11 K that give N = 1,024 at this E and are not segmented."""
    high = min(e_size, 370 if e_size >= SEGMENTED_E else 1023)
    return [k for k in range(65, high + 1) if n1024(k, e_size)]


def triangle_steps():
    """E at each triangle size T(T + 1) / 2 from 1,088 on, the E after it, and the next multiple of 16 and the
    E before that, so that steps of T meet multiples and non-multiples of 8 and 16."""
    lengths = {SEGMENTED_E}
    side = 1
    while side * (side + 1) // 2 <= E_MAX:
        size = side * (side + 1) // 2
        if size >= SEGMENTED_E:
            multiple = (size + 17) // 16 * 16
            lengths |= {size, size + 1, multiple - 1, multiple}
        side += 1
    return sorted(e for e in lengths if e <= E_MAX)


# (K, E, CRC, ilv) of each case
def repetition_k(low, high):
    return [(k, SEGMENTED_E - 1, 11, 0) for k in range(low, high + 1)]


def shortened_and_punctured():
    jobs = []
    for e_size in GRID_E:
        ks = legal_k(e_size)
        jobs += [(k, e_size, 11, 0) for k in sorted(set(ks[::32] + ks[-1:]))]
    for ilv in (0, 1):
        jobs += [(k, e, 11, ilv) for k, e in SLOWEST_SHORTENED_CODES]
    k_size, e_size = SLOWEST_SHORTENED
    jobs += [(k, e_size, 11, 1) for k in range(600, 641) if (k, e_size) not in SLOWEST_SHORTENED_CODES]
    return jobs


def interleaver_triangle_steps():
    lengths = sorted(set(triangle_steps()) | set(range(E_MAX - 63, E_MAX + 1)))
    return [(SLOWEST_K, e, 11, 1) for e in lengths]


def interleaver_near_n():
    jobs = [(SLOWEST_REPETITION_K, e, 11, 1) for e in range(1024, SEGMENTED_E)]
    k_size = SLOWEST_SHORTENED[0]
    return jobs + [(k_size, e, 11, 1) for e in range(k_size, 1024) if n1024(k_size, e) and e >= 991]


def k_spread_largest_e():
    ks = sorted(set(range(65, 371, 15)) | {SLOWEST_K, 369, 370})
    jobs = []
    for e_size, ilv in ((E_MAX, 1), (8133, 1), (E_MAX, 0)):
        jobs += [(k, e_size, 11, ilv) for k in ks]
    return jobs


def crc6():
    """CRC-6 payloads (K = 18 to 25) reach N = 256 at most, so the target does not bind them."""
    return [(k, e, 6, ilv) for k in range(18, 26) for e, ilv in ((E_MAX, 1), (E_MAX, 0), (SEGMENTED_E - 1, 1))]


SWEEPS = {
    "repetition_k_low": lambda: repetition_k(65, 544),
    "repetition_k_high": lambda: repetition_k(545, 1023),
    "shortened_and_punctured": shortened_and_punctured,
    "interleaver_triangle_steps": interleaver_triangle_steps,
    "interleaver_near_n": interleaver_near_n,
    "k_spread_largest_e": k_spread_largest_e,
    "crc6": crc6,
}


class CoreEvents:
    """Cycles of the core's release of the LLR buffer (end of rate recovery), first decode step and decode end.

    They are internal nets of lmt_core that the trace monitor also reads, not ports.
    """

    NAMES = ("core_fe_llr_done", "seq_dp_start", "seq_crc_end")

    def __init__(self, dut):
        self.read = {name: getter(getattr(dut.u_core, name)) for name in self.NAMES}
        self.cycles = {name: [] for name in self.NAMES}
        self.task = cocotb.start_soon(self._run(dut.clk))

    async def _run(self, clock):
        falling = FallingEdge(clock)
        while True:
            await falling
            cycle = int(get_sim_time("ps")) // CLOCK_PS
            for name, read in self.read.items():
                if read():
                    self.cycles[name].append(cycle)

    def after(self, name, start, end):
        """The first event in [start, end], counted from start, or None."""
        return next((cycle - start for cycle in self.cycles[name] if start <= cycle <= end), None)


async def sweep(dut, case):
    specs = SWEEPS[case]()
    (REPORT / f"{case}.json").unlink(missing_ok=True)
    # the trace monitor is left out for speed, and the scoreboard still checks every record
    env, generator = await start_env(dut, 50 + list(SWEEPS).index(case), ring_size=4, timing=MemoryTiming(),
                                     watchdog_cycles=100_000_000, trace=False)
    events = CoreEvents(dut)
    rows = []
    for k_size, e_size, crc_length, ilv in specs:
        work = magnitude_job(generator, k_size, e_size, crc_length=crc_length, ilv=bool(ilv), list_size=8)
        await run_jobs(env, [work])
        last_beat = max(work.window.llr_last_cycles)
        response = max(burst.done_cycle for burst in work.window.attempts[-1].bursts)
        rows.append({"k": k_size, "e": e_size, "crc": crc_length, "ilv": ilv, "n": mother_length(k_size, e_size),
                     "mode": construct.rate_matching_mode(k_size, e_size, mother_length(k_size, e_size)),
                     "status": work.expectation().status, "latency": env.latency(work),
                     "decode_cycles": env.decode_cycles(work),
                     "llr_done": events.after("core_fe_llr_done", last_beat, response),
                     "decode_start": events.after("seq_dp_start", last_beat, response),
                     "decode_end": events.after("seq_crc_end", last_beat, response)})
    REPORT.mkdir(parents=True, exist_ok=True)
    (REPORT / f"{case}.json").write_text(json.dumps(rows, indent=1))
    bound = [row for row in rows if row["n"] == 1024]
    late = [row for row in bound if row["latency"] is None or row["latency"] > LATENCY_TARGET]
    worst = max(bound, key=lambda row: row["latency"] or 0, default=None)
    cocotb.log.info(f"{case}: {len(rows)} jobs, {len(bound)} at N = 1,024, worst {worst}")
    assert not late, f"over the {LATENCY_TARGET}-cycle target: {late}"


@cocotb.test()
async def repetition_k_low(dut):
    """Every K from 65 to 544 at E = 1,087, ilv = 0."""
    await sweep(dut, "repetition_k_low")


@cocotb.test()
async def repetition_k_high(dut):
    """Every K from 545 to 1,023 at E = 1,087, ilv = 0."""
    await sweep(dut, "repetition_k_high")


@cocotb.test()
async def shortened_and_punctured(dut):
    """E below N on a grid of K, and the slowest shortened codes with both ilv values."""
    await sweep(dut, "shortened_and_punctured")


@cocotb.test()
async def interleaver_triangle_steps(dut):
    """ilv = 1 at the slowest K up to 370, at every triangle size step from E = 1,088 and every E from 8,129."""
    await sweep(dut, "interleaver_triangle_steps")


@cocotb.test()
async def interleaver_near_n(dut):
    """ilv = 1 at E from 991 to 1,087, at the slowest repetition K and the slowest shortened K."""
    await sweep(dut, "interleaver_near_n")


@cocotb.test()
async def k_spread_largest_e(dut):
    """K from 65 to 370 at E = 8,192 with and without ilv, and at E = 8,133, the longest gather."""
    await sweep(dut, "k_spread_largest_e")


@cocotb.test()
async def crc6(dut):
    """CRC-6 jobs at their largest N, reported without the target."""
    await sweep(dut, "crc6")


def summary(case, count=5):
    path = REPORT / f"{case}.json"
    if not path.is_file():
        print(f"{case}: no report")
        return
    rows = json.loads(path.read_text())
    print(f"{case}: {len(rows)} jobs, slowest:")
    for row in sorted(rows, key=lambda row: -(row["latency"] or 0))[:count]:
        print(f"  K {row['k']:4} E {row['e']:5} CRC-{row['crc']} ilv {row['ilv']} N {row['n']:4} {row['mode']}: "
              f"latency {row['latency']} (target {LATENCY_TARGET} at N = 1,024), decode {row['decode_cycles']}, "
              f"from the last beat: buffer released {row['llr_done']}, decode {row['decode_start']} to "
              f"{row['decode_end']}")


@pytest.mark.perf_sweep
@pytest.mark.parametrize("case", list(SWEEPS))
def test_ul_latency_sweep(top_runner, case):
    try:
        build.run(top_runner, TOP, BUILD, MODULE, case)
    finally:
        summary(case)
