"""lmt_dl search-mix target at one and at two decoder cores."""

import hashlib
import json
import time

import pytest

import cocotb
from cocotb.triggers import FallingEdge
from lmt_model import search as search_model
from lmt_model.search import Config, Features

import build
from core_trace import JOB, getter, print_report, top_cores, unpack
from dl_env import CORES, start_env
from dl_stimulus import Transmission, aggregation_spans, make_search
from regs import REGS, get_field
from top_env import run_dir

TOP = "lmt_dl"
BUILD = "tb_dl_perf"
MODULE = __name__.rsplit(".", 1)[-1]
CASE = "search_mix"

RNTI = 0x4A21
OTHER_RNTI = 0x1234
HIGH_SNR = 8.0
SEED = 11
LIST_SIZE = 8
PM_GAP_MIN = 24

# the 36-candidate mix with K = 64 over one CORESET
MIX_LEVELS = [1] * 8 + [2] * 10 + [4] * 10 + [8] * 6 + [16] * 2
MIX_TARGET_CYCLES = 32000
TWO_CORE_RATIO_MAX = 0.60

# search tag and early_stop of each measured search
RUNS = ((1, True), (2, False))

RUN_IDLE = 0

# We count from the cycle the first beat is presented to the cycle the summary
# is queued. The summary's own counter starts when that beat is accepted and
# stops once the search is done, before its record is assembled, so it reads
# a few tens of cycles less.
COUNTER_SLACK = 32

# The default build has two cores and is shared with the other top-level
# modules. CAPS and the hierarchy tell which count a build really has.
BUILDS = {1: {"CORES": 1}, 2: None}


def mix_case(generator, tag, config):
    spans = aggregation_spans(MIX_LEVELS, overlap=True)
    sent = [Transmission(2, RNTI, HIGH_SNR), Transmission(26, RNTI, HIGH_SNR), Transmission(33, RNTI, HIGH_SNR),
            Transmission(20, OTHER_RNTI, HIGH_SNR)]
    return make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans, transmissions=sent, config=config)


def stimulus_digest(case):
    """Digest of the descriptor and LLRs, which must be the same at one and two cores."""
    text = repr((case.descriptor.k_size, [(c.e_size, c.llr_offset) for c in case.descriptor.candidates],
                 [value & 0xFF for value in case.llrs]))
    return hashlib.sha1(text.encode()).hexdigest()[:12]


class CoreActivity:
    """Job handshakes of every core by search tag, and each core's busy sequencer cycles while a search is open."""

    def __init__(self, dut):
        self.dut = dut
        self.cores = top_cores(dut)
        self.tokens = {}
        self.busy = {}
        self.tag = None
        self.task = cocotb.start_soon(self._run())

    def open(self, tag):
        self.tag = tag
        self.busy[tag] = [0] * len(self.cores)

    def close(self):
        self.tag = None

    def stop(self):
        self.task.cancel()

    async def _run(self):
        ports = [(getter(core.fe_core_job_valid), getter(core.core_fe_job_ready), getter(core.fe_core_job),
                  getter(core.u_tree_seq.run_state_q)) for core in self.cores]
        falling = FallingEdge(self.dut.clk)
        while True:
            # valid and ready are settled at the falling edge, before the edge that transfers
            await falling
            for index, (valid, ready, job, state) in enumerate(ports):
                if valid() and ready():
                    token = unpack(JOB, job())
                    self.tokens.setdefault(token["tag"], []).append((index, token["cand"]))
                if self.tag is not None and state() != RUN_IDLE:
                    self.busy[self.tag][index] += 1


async def measure(env, generator, activity, tag, early_stop, flips=0):
    config = Config(list_size=LIST_SIZE, early_stop=early_stop, pm_gap_min=PM_GAP_MIN, flips=flips)
    await env.configure(config)
    await env.wait_idle()
    case = mix_case(generator, tag, config)
    activity.open(tag)
    entry = await env.search(case)
    await env.wait_idle()
    activity.close()

    summary = entry.observed[-1]
    if entry.summary_queued is None or entry.packet.presented_cycle is None:
        raise AssertionError(f"search {tag}: the first beat or the queued summary was not seen")
    tokens = activity.tokens.get(tag, [])
    return {
        "early_stop": int(early_stop),
        "cycles": entry.summary_queued - entry.packet.presented_cycle,
        "counter": summary[2],
        "tokens": [sum(1 for core, _ in tokens if core == index) for index in range(CORES)],
        "candidates": sorted(cand for _, cand in tokens),
        "busy": activity.busy[tag],
        "stimulus": stimulus_digest(case),
        "attempts": decode_attempts(case) if flips else None,
    }


def decode_attempts(case):
    """Attempts the model decodes over the search's candidates."""
    decodes = []
    search_model.run(case.descriptor, case.packet_llrs(), leaves="special", decodes=decodes)
    return sum(result.attempt + 1 for _, result in decodes)


@cocotb.test()
async def search_mix(dut):
    """The mix at L = 8 with early_stop = 1 and then 0, with the cores' shares of the tokens."""
    env, generator = await start_env(dut, SEED, features=Features())
    caps = await env.read_value(REGS.LMT_CAPS)
    assert get_field(caps, REGS.LMT_CAPS_CORES_MASK) == CORES, f"CAPS {caps:#010x} does not show {CORES} core(s)"
    assert len(top_cores(dut)) == CORES, f"{len(top_cores(dut))} lmt_core instances in a build of {CORES}"

    activity = CoreActivity(dut)
    figures = [await measure(env, generator, activity, tag, early_stop) for tag, early_stop in RUNS]
    activity.stop()
    (run_dir() / f"{CASE}.json").write_text(json.dumps({"cores": CORES, "runs": figures}, indent=1) + "\n")
    await env.finish()

    count = len(MIX_LEVELS)
    for figure in figures:
        label = f"early_stop = {figure['early_stop']}"
        assert figure["candidates"] == list(range(count)), \
            f"{label}: cores took tokens for candidates {figure['candidates']}, expected each of 0..{count - 1} once"
        assert 0 <= figure["cycles"] - figure["counter"] <= COUNTER_SLACK, \
            f"{label}: summary counter {figure['counter']} against {figure['cycles']} counted by the testbench"


# the same mix with retries
FLIPS = 2
FLIPS_CASE = "search_mix_flips"
FLIPS_RUNS = ((3, True), (4, False))


@cocotb.test()
async def search_mix_flips(dut):
    """The mix at L = 8 with flips = 2, early_stop = 1 and then 0. Every candidate that fails is decoded up to three
    times, so the figures are reported against the decodes the model runs, without a target."""
    env, generator = await start_env(dut, SEED, features=Features())
    activity = CoreActivity(dut)
    figures = [await measure(env, generator, activity, tag, early_stop, flips=FLIPS) for tag, early_stop in FLIPS_RUNS]
    activity.stop()
    (run_dir() / f"{FLIPS_CASE}.json").write_text(json.dumps({"cores": CORES, "runs": figures}, indent=1) + "\n")
    await env.finish()
    for figure in figures:
        assert figure["candidates"] == list(range(len(MIX_LEVELS))), \
            f"early_stop = {figure['early_stop']}: cores took tokens for candidates {figure['candidates']}"


def table(figures, seconds):
    lines = [f"lmt_dl search mix ({len(MIX_LEVELS)} candidates, K = 64, L = {LIST_SIZE}), first beat to summary, "
             f"target {MIX_TARGET_CYCLES}, two cores at most {TWO_CORE_RATIO_MAX:.0%} of one core",
             "early_stop  cores  cycles  counter  tokens core 0/1  busy core 0/1  ratio"]
    for index, (_, early_stop) in enumerate(RUNS):
        for cores in sorted(figures):
            run = figures[cores]["runs"][index]
            tokens, busy = ([str(value) for value in run[key]] + ["-"] for key in ("tokens", "busy"))
            ratio = f"{run['cycles'] / figures[1]['runs'][index]['cycles']:.3f}" if cores == 2 and 1 in figures else ""
            lines.append(f"{int(early_stop):10d}  {cores:5d}  {run['cycles']:6d}  {run['counter']:7d}  "
                         f"{tokens[0]:>6s}/{tokens[1]:<9s}  {busy[0]:>6s}/{busy[1]:<6s}  {ratio}")
    lines.append("simulation seconds: " + ", ".join(f"{cores} core(s) {value:.0f}"
                                                  for cores, value in sorted(seconds.items())))
    return "\n".join(lines)


@pytest.mark.perf
def test_dl_perf():
    figures, seconds, failures = {}, {}, []
    for cores, parameters in BUILDS.items():
        name = f"{BUILD}_cores{cores}"
        figures_file = build.build_dir(name) / f"{CASE}.json"
        runner = build.build(TOP, name, parameters)
        figures_file.unlink(missing_ok=True)
        start = time.monotonic()
        try:
            # each build's run keeps its own coverage data
            build.run(runner, TOP, name, MODULE, CASE, owner=f"{MODULE}_cores{cores}")
        except AssertionError as error:
            failures.append(str(error))
        finally:
            seconds[cores] = time.monotonic() - start
            print_report(name, CASE)
        if figures_file.is_file():
            figures[cores] = json.loads(figures_file.read_text())
    report = table(figures, seconds)
    print(report)
    build.build_dir(BUILD).mkdir(parents=True, exist_ok=True)
    (build.build_dir(BUILD) / f"{CASE}.txt").write_text(report + "\n")

    # bounds of every figure measured, also when a run failed its checks
    problems = list(failures)
    if sorted(figures) != [1, 2]:
        problems.append(f"figures of {sorted(figures)} core(s) only, expected 1 and 2")
    for index, (_, early_stop) in enumerate(RUNS):
        runs = {cores: figure["runs"][index] for cores, figure in figures.items()}
        for cores, run in sorted(runs.items()):
            if run["cycles"] > MIX_TARGET_CYCLES:
                problems.append(f"early_stop = {int(early_stop)}, {cores} core(s): {run['cycles']} cycles, "
                                f"over the {MIX_TARGET_CYCLES}-cycle target")
        if len(runs) < 2:
            continue
        one, two = runs[1], runs[2]
        if one["stimulus"] != two["stimulus"]:
            problems.append(f"early_stop = {int(early_stop)}: the two builds were given different stimulus")
        if two["cycles"] > TWO_CORE_RATIO_MAX * one["cycles"]:
            problems.append(f"early_stop = {int(early_stop)}: two cores take {two['cycles']} cycles, "
                            f"{two['cycles'] / one['cycles']:.1%} of one core's {one['cycles']}")
    assert not problems, "\n".join(problems)


def flips_table(figures, seconds):
    lines = [f"lmt_dl search mix ({len(MIX_LEVELS)} candidates, K = 64, L = {LIST_SIZE}) with flips = {FLIPS}, first "
             "beat to summary, reported only",
             "early_stop  cores  cycles  counter  decodes  tokens core 0/1  busy core 0/1"]
    for index, (_, early_stop) in enumerate(FLIPS_RUNS):
        for cores in sorted(figures):
            run = figures[cores]["runs"][index]
            tokens, busy = ([str(value) for value in run[key]] + ["-"] for key in ("tokens", "busy"))
            lines.append(f"{int(early_stop):10d}  {cores:5d}  {run['cycles']:6d}  {run['counter']:7d}  "
                         f"{run['attempts']:7d}  {tokens[0]:>6s}/{tokens[1]:<9s}  {busy[0]:>6s}/{busy[1]:<6s}")
    lines.append("simulation seconds: " + ", ".join(f"{cores} core(s) {value:.0f}"
                                                  for cores, value in sorted(seconds.items())))
    return "\n".join(lines)


@pytest.mark.perf
def test_dl_perf_flips():
    """The mix with flips = 2 on the default build of two cores."""
    cores, parameters = 2, BUILDS[2]
    name = f"{BUILD}_cores{cores}"
    figures_file = build.build_dir(name) / f"{FLIPS_CASE}.json"
    runner = build.build(TOP, name, parameters)
    figures_file.unlink(missing_ok=True)
    start = time.monotonic()
    failures, figures = [], {}
    try:
        build.run(runner, TOP, name, MODULE, FLIPS_CASE, owner=f"{MODULE}_cores{cores}")
    except AssertionError as error:
        failures.append(str(error))
    finally:
        seconds = {cores: time.monotonic() - start}
        print_report(name, FLIPS_CASE)
    if figures_file.is_file():
        figures[cores] = json.loads(figures_file.read_text())
    report = flips_table(figures, seconds)
    print(report)
    build.build_dir(BUILD).mkdir(parents=True, exist_ok=True)
    (build.build_dir(BUILD) / f"{FLIPS_CASE}.txt").write_text(report + "\n")
    if not figures:
        failures.append("no figures measured")
    assert not failures, "\n".join(failures)
