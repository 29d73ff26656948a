"""lmt_dl top level: bit-flip retries against the model."""

from dataclasses import dataclass

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from lmt_model import channel, construct, decoder, encode, job, ratemat, retry_cases
from lmt_model import search as search_model
from lmt_model.search import Config

from axil import OKAY
from core_trace import JOB, getter, top_cores, unpack, value_of
from dl_env import LEAVES, start_env
from dl_stimulus import Transmission, make_search
from regs import REGS, get_field
from top_cases import marked, run_case

TOP = "lmt_dl"
BUILD = "tb_dl_retry"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0x5B3D
OTHER_RNTI = 0x2C41
HIGH_SNR = 8.0
CRC_LENGTH = 24
FLIPS_MAX = 8
RESULT_QUEUE = 16

FORK_STEPS = {construct.BIT: 1, construct.REP: 1, construct.SPC: 2, construct.R1: 2}


# inputs from the model
@dataclass
class Found:
    """One candidate's LLRs and what the model does with them at the list size and flips it was found at."""
    k_size: int
    e_size: int
    llrs: list
    attempt: int
    status: int
    flip_list: list
    steps: list
    saturated_gap: int = None
    first_status: int = None

    def retried(self):
        """(gap, step) of the retry step of every attempt after the first."""
        return self.flip_list[: self.attempt]

    def retried_classes(self):
        return [self.steps[step] for _, step in self.retried()]


def fork_steps(code):
    """(leaf class, fork of the leaf) of every fork step of a decode, in decoding order."""
    return [(cls, fork) for cls, _, _ in code.schedule(LEAVES) for fork in range(FORK_STEPS.get(cls, 0))]


def first(item):
    return item.status == decoder.CRC_OK and item.attempt == 0


def once(item):
    return item.status == decoder.CRC_OK and item.attempt == 1


def later(item):
    return item.status == decoder.CRC_OK and item.attempt >= 2


def never(item):
    return item.status != decoder.CRC_OK and item.attempt == len(item.flip_list) == FLIPS_MAX


# the model's finder draws these outcomes, and find() the others
MODEL_OUTCOMES = {"once": retry_cases.FIRST_RETRY, "later": retry_cases.LATER_RETRY, "never": retry_cases.NEVER}


def awgn(snr_db):
    def source(generator, k_size, e_size):
        payload = channel.random_payloads(generator, 1, k_size - CRC_LENGTH)[0]
        bits, _ = encode.dci_encode(payload, RNTI, e_size)
        return channel.quantize(channel.awgn_llr(generator, bits, snr_db))[0]
    source.snr_db = snr_db
    return source


def sign_errors(probability):
    """Noise-free LLRs at +-31 with each sign wrong at the given probability, so that repeated LLRs combine to
    large magnitudes and path metrics saturate."""
    def source(generator, k_size, e_size):
        payload = channel.random_payloads(generator, 1, k_size - CRC_LENGTH)[0]
        bits, _ = encode.dci_encode(payload, RNTI, e_size)
        llrs = channel.ideal_llr(bits)[0].astype(np.int64)
        return np.where(generator.random(e_size) < probability, -llrs, llrs)
    return source


class SaturationProbe:
    """For every fork step of attempt 0 whose best discarded child is saturated while its worst kept child is not,
    records the gap the step would have had if only the kept side were looked at (1023 less the worst kept PM). It
    wraps the model's candidate gap of a step."""

    def __init__(self, steps):
        self.steps = steps
        self.gaps = []

    def __enter__(self):
        self.original = decoder._step_gap

        def probe(sorted_keys, list_size):
            if len(self.gaps) < self.steps:
                scale = 2 * list_size
                kept = sorted_keys[:, list_size - 1] // scale
                discarded = sorted_keys[:, list_size] // scale
                saturated = (sorted_keys[:, list_size] < decoder.INVALID_KEY) & (discarded >= decoder.PM_MAX) \
                    & (kept < decoder.PM_MAX)
                self.gaps.append(np.where(saturated, decoder.PM_MAX - kept, decoder.NO_GAP))
            return self.original(sorted_keys, list_size)

        decoder._step_gap = probe
        return self

    def __exit__(self, *_):
        decoder._step_gap = self.original

    def by_frame(self, frames):
        """The smallest such gap of each frame, NO_GAP where no step is saturated that way."""
        if not self.gaps:
            return np.full(frames, decoder.NO_GAP)
        return np.array(self.gaps).min(axis=0)


def find(generator, k_size, e_size, list_size, want, source, flips=FLIPS_MAX, early_stop=False, batch=48,
         tries=150, saturation=False, first_status=False):
    """The first input of source whose decode at (list_size, flips) meets want, by the model. With first_status
    the status of attempt 0 is found too."""
    code = job.code_for("dl", k_size, e_size, CRC_LENGTH)
    steps = fork_steps(code)
    if want.__name__ in MODEL_OUTCOMES and hasattr(source, "snr_db") and not saturation and not first_status:
        return find_with_model(generator, k_size, e_size, list_size, want, source.snr_db, flips, early_stop, steps)
    for _ in range(tries):
        llrs = np.array([source(generator, k_size, e_size) for _ in range(batch)], dtype=np.int64)
        recovered = ratemat.recover(code, llrs)
        if saturation:
            with SaturationProbe(len(steps)) as probe:
                result = decoder.decode(code, recovered, list_size, LEAVES, early_stop, RNTI, flips=flips)
            saturated = probe.by_frame(batch)
        else:
            result = decoder.decode(code, recovered, list_size, LEAVES, early_stop, RNTI, flips=flips)
            saturated = np.full(batch, decoder.NO_GAP)
        if first_status:
            statuses = decoder.decode(code, recovered, list_size, LEAVES, early_stop, RNTI).status
        for frame in range(batch):
            item = Found(k_size=k_size, e_size=e_size, llrs=[int(value) for value in llrs[frame]],
                         attempt=int(result.attempt[frame]), status=int(result.status[frame]),
                         flip_list=[tuple(entry) for entry in result.flip_list[frame]], steps=steps,
                         saturated_gap=int(saturated[frame]) if saturated[frame] < decoder.NO_GAP else None,
                         first_status=int(statuses[frame]) if first_status else None)
            if want(item):
                return item
    raise AssertionError(f"the model gave no input for {want.__name__} at K {k_size}, E {e_size}, L {list_size}, "
                         f"flips {flips} in {tries * batch} tries")


def find_with_model(generator, k_size, e_size, list_size, want, snr_db, flips, early_stop, steps, seeds=20):
    """The model finder's case for want, drawn on seeds from generator until one also meets want here."""
    for _ in range(seeds):
        case = retry_cases.find("dl", k_size, e_size, CRC_LENGTH, list_size, early_stop, flips,
                                MODEL_OUTCOMES[want.__name__], snr_db, seed=int(generator.integers(1 << 30)),
                                rnti=RNTI, leaves=LEAVES)
        result = case.result
        item = Found(k_size=k_size, e_size=e_size, llrs=[int(value) for value in case.llr], attempt=result.attempt,
                     status=result.status, flip_list=[tuple(entry) for entry in result.decode.flip_list[0]],
                     steps=steps)
        if want(item):
            return item
    raise AssertionError(f"the model's finder gave no {want.__name__} input that uses every flip at K {k_size}, "
                         f"E {e_size}, L {list_size}, flips {flips}")


# searches
def retry_search(generator, tag, k_size, items, config, background_snr=0.0):
    """One candidate per item on spans back to back. An item is a Found, whose LLRs are placed as found, or
    (kind, E) with kind hit (clean DCI to the RNTI), other (another RNTI's DCI) or noise."""
    spans, offset = [], 0
    for item in items:
        e_size = item.e_size if isinstance(item, Found) else item[1]
        spans.append((e_size, offset))
        offset += e_size
    sent = []
    for index, item in enumerate(items):
        if isinstance(item, Found):
            continue
        kind = item[0]
        if kind == "hit":
            sent.append(Transmission(index, RNTI, HIGH_SNR if 2 * k_size <= item[1] else None))
        elif kind == "other":
            sent.append(Transmission(index, OTHER_RNTI, HIGH_SNR))
        else:
            sent.append(Transmission(index, None))
    case = make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent,
                       config=config, background_snr=background_snr)
    for (e_size, start), item in zip(spans, items):
        if isinstance(item, Found):
            case.llrs[start:start + e_size] = item.llrs
    return case


def model_outcomes(case):
    """(status, attempt) of every decoded candidate by the model, by candidate index."""
    decodes = []
    search_model.run(case.descriptor, case.packet_llrs(), leaves=LEAVES, decodes=decodes)
    return {candidate: (result.status, result.attempt) for candidate, result in decodes}


def hit_attempts(env):
    """Attempt field of every hit record read, by (search tag, candidate)."""
    attempts = {}
    for entry in env.done:
        for words in entry.observed[:-1]:
            attempts[(entry.case.descriptor.tag, words[0] & REGS.LMT_DL_REC_CAND_MASK)] = \
                get_field(words[1], REGS.LMT_DL_HIT_ATTEMPT_MASK)
    return attempts


def require_hit_attempts(env, wanted, some=()):
    """Hit records must have been read with every attempt number in wanted and with one of some."""
    seen = set(hit_attempts(env).values())
    missing = set(wanted) - seen
    assert not missing, f"no hit record with attempt {sorted(missing)}, the hits read had {sorted(seen)}"
    assert not some or seen & set(some), f"no hit record with an attempt in {sorted(some)}, seen {sorted(seen)}"


# attempts as the cores run them
class AttemptWatch:
    """Job tokens and attempt starts (seq_dp_start) of every core, sampled at the falling edge, which is what the
    next rising edge takes. A reset clears them."""

    def __init__(self, env):
        self.env = env
        self.cores = top_cores(env.dut)
        self.tokens = [[] for _ in self.cores]
        self.starts = [[] for _ in self.cores]
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    def forget(self):
        self.tokens = [[] for _ in self.cores]
        self.starts = [[] for _ in self.cores]

    async def _run(self):
        reads = [(getter(core.fe_core_job_valid), getter(core.core_fe_job_ready), core.fe_core_job,
                  getter(core.seq_dp_start)) for core in self.cores]
        rst_n = getter(self.env.dut.rst_n)
        falling = FallingEdge(self.env.dut.clk)
        while True:
            await falling
            if not rst_n():
                continue
            cycle = self.env.cycle
            for index, (valid, ready, token, start) in enumerate(reads):
                if valid() and ready():
                    fields = unpack(JOB, value_of(token))
                    self.tokens[index].append((cycle, fields["tag"], fields["cand"]))
                if start():
                    self.starts[index].append(cycle)

    def decodes(self, attempts):
        """Per core, (taken, tag, candidate, attempt starts) of each token, where token (tag, candidate) takes
        attempts[(tag, candidate)] + 1 starts in token order."""
        out = []
        for tokens, starts in zip(self.tokens, self.starts):
            position = 0
            runs = []
            for taken, tag, cand in tokens:
                count = attempts.get((tag, cand), 0) + 1
                runs.append((taken, tag, cand, starts[position:position + count]))
                position += count
            out.append(runs)
        return out

    async def wait_starts(self, count, timeout=100_000):
        """Waits until one core has count attempt starts, and returns that core."""
        for _ in range(timeout):
            await RisingEdge(self.env.dut.clk)
            for index, starts in enumerate(self.starts):
                if len(starts) >= count:
                    return index
        raise AssertionError(f"no core reached {count} attempt starts in {timeout} cycles")


def tagged_attempts(cases):
    """Model attempt of every decoded candidate by (tag, candidate)."""
    return {(case.descriptor.tag, cand): attempt for case in cases
            for cand, (_, attempt) in model_outcomes(case).items()}


# directed cases
async def outcomes_at(env, generator, first_tag, list_size, k_size, e_size, snr_db, flips_runs):
    """One search per flips value over candidates that pass at attempt 0, at attempt 1, later and never (found at
    flips = 8), with a clean hit, another RNTI's DCI and noise among them."""
    source = awgn(snr_db)
    found = [find(generator, k_size, e_size, list_size, want, source) for want in (once, later, never, first, once,
                                                                                    later)]
    for tag, flips in enumerate(flips_runs, start=first_tag):
        config = Config(list_size=list_size, flips=flips)
        await env.configure(config)
        items = found + [("hit", e_size), ("other", e_size), ("noise", e_size)]
        order = generator.permutation(len(items))
        await env.search(retry_search(generator, tag, k_size, [items[index] for index in order], config))


@cocotb.test()
async def fail_once_then_pass_list_size_8(dut):
    """L = 8: candidates that fail once and then pass, pass later, never pass, or pass first, at flips 8, 1 and 2."""
    env, generator = await start_env(dut, 801)
    await outcomes_at(env, generator, 1, 8, 64, 108, 1.5, (8, 1, 2))
    await env.finish()
    require_hit_attempts(env, {0, 1}, some=range(2, 9))


@cocotb.test()
async def sc_flip_list_size_1(dut):
    """L = 1 (SC-flip): the alternative child of the retry step survives with PM 0."""
    env, generator = await start_env(dut, 802)
    await outcomes_at(env, generator, 1, 1, 64, 108, 2.0, (8, 3))
    await env.finish()
    require_hit_attempts(env, {0, 1}, some=range(2, 9))


@cocotb.test()
async def list_sizes_2_and_4(dut):
    """L = 2 and 4, whose lists are narrower than the sort network."""
    env, generator = await start_env(dut, 803)
    await outcomes_at(env, generator, 1, 2, 64, 108, 1.5, (8,))
    await outcomes_at(env, generator, 2, 4, 100, 216, 1.5, (8, 4))
    await env.finish()
    require_hit_attempts(env, {0, 1}, some=range(2, 9))


@cocotb.test()
async def fewer_candidates_than_flips(dut):
    """K = 48 and E = 48 (an R1 leaf of 32 and one of 16) has a single candidate step at L = 8, so a failing job
    ends at attempt 1 with flips = 8. With early_stop = 1 a job that stops at its first check has recorded no
    candidate, because its steps so far kept every child, and it ends at attempt 0."""
    env, generator = await start_env(dut, 805)
    watch = AttemptWatch(env)

    def short(item):
        return item.status != decoder.CRC_OK and len(item.flip_list) == 1 and item.attempt == 1

    def none(item):
        return item.status == decoder.EARLY_TERMINATED and not item.flip_list and item.attempt == 0

    def short_pass(item):
        return item.status == decoder.CRC_OK and item.attempt == 1 and len(item.flip_list) == 1

    cases = []
    plans = [(1, False, [short, short_pass, first], 2.0), (2, True, [none, none, first], 2.0)]
    for tag, early_stop, wants, snr_db in plans:
        config = Config(list_size=8, early_stop=early_stop, flips=FLIPS_MAX)
        found = [find(generator, 48, 48, 8, want, awgn(snr_db), early_stop=early_stop) for want in wants]
        await env.configure(config)
        case = retry_search(generator, tag, 48, found + [("noise", 48)], config)
        cases.append(case)
        await env.search(case)
        await env.wait_idle()
    await env.finish()
    watch.stop()

    outcomes = [model_outcomes(case) for case in cases]
    assert (decoder.CRC_FAIL, 1) in outcomes[0].values(), f"no job failing at attempt 1: {outcomes[0]}"
    assert (decoder.EARLY_TERMINATED, 0) in outcomes[1].values(), f"no job stopped without candidates: {outcomes[1]}"
    runs = watch.decodes(tagged_attempts(cases))
    retried = [run for core in runs for run in core if len(run[3]) > 1]
    assert retried, f"no core started a retry: {runs}"
    require_hit_attempts(env, {0, 1})


@cocotb.test()
async def retry_steps_in_spc_and_r1_leaves(dut):
    """Retry steps in both fork steps of SPC and R1 leaves, each the step of the attempt that passes, at L = 8
    and L = 2, on high-rate codes where most fork steps are in such leaves."""
    env, generator = await start_env(dut, 806)
    cases = []
    for tag, (list_size, k_size, e_size, snr_db) in enumerate([(8, 164, 180, 4.0), (2, 100, 128, 2.5)], start=1):
        wanted = []
        for cls in (construct.SPC, construct.R1):
            for fork in (0, 1):
                def passes_in(item, cls=cls, fork=fork):
                    return (item.status == decoder.CRC_OK and item.attempt >= 1
                            and item.retried_classes()[-1] == (cls, fork))
                passes_in.__name__ = f"pass_at_a_{cls}_step_{fork}"
                wanted.append(find(generator, k_size, e_size, list_size, passes_in, awgn(snr_db)))
        config = Config(list_size=list_size, flips=FLIPS_MAX, pm_gap_min=0)
        await env.configure(config)
        case = retry_search(generator, tag, k_size, wanted + [("hit", e_size)], config)
        cases.append(case)
        await env.search(case)
    await env.finish()
    require_hit_attempts(env, {0})
    assert len([a for a in hit_attempts(env).values() if a >= 1]) >= 8, \
        f"fewer than eight hits after a retry: {hit_attempts(env)}"


@cocotb.test()
async def early_terminated_attempts_retried(dut):
    """early_stop = 1 at L = 4 and 8: attempts that early termination ends are retried, and a later attempt passes
    or is stopped again."""
    env, generator = await start_env(dut, 807)

    def stopped_then_pass(item):
        return item.status == decoder.CRC_OK and item.attempt >= 1 and item.first_status == decoder.EARLY_TERMINATED

    def stopped_every_time(item):
        return item.status == decoder.EARLY_TERMINATED and item.attempt == FLIPS_MAX

    for tag, (list_size, k_size, e_size, snr_db) in enumerate([(4, 64, 108, 1.0), (8, 64, 216, -1.5),
                                                                (8, 140, 240, 1.5)], start=1):
        config = Config(list_size=list_size, early_stop=True, flips=FLIPS_MAX)
        found = [find(generator, k_size, e_size, list_size, want, awgn(snr_db + offset), early_stop=True,
                      first_status=True)
                 for want, offset in ((stopped_then_pass, 0.0), (stopped_then_pass, 0.5), (stopped_every_time, -2.0))]
        await env.configure(config)
        await env.search(retry_search(generator, tag, k_size, found + [("noise", e_size), ("hit", e_size)], config))
    await env.finish()
    require_hit_attempts(env, {0}, some=range(1, 9))


@cocotb.test()
async def tied_metrics_at_retry_steps(dut):
    """Noise-free LLRs with a few wrong signs give equal PMs everywhere, so retry steps with a gap of 0 split
    children of equal PM by child index alone, at L = 1, 4 and 8."""
    env, generator = await start_env(dut, 808)

    def tied_pass(item):
        return item.status == decoder.CRC_OK and item.attempt >= 1 and item.retried()[-1][0] == 0

    def tied_fail(item):
        return item.status != decoder.CRC_OK and item.attempt >= 1 and \
            sum(gap == 0 for gap, _ in item.retried()) >= 3

    for tag, (list_size, k_size, e_size, probability) in enumerate(
            [(1, 64, 108, 0.08), (4, 64, 216, 0.12), (8, 100, 216, 0.12)], start=1):
        config = Config(list_size=list_size, flips=FLIPS_MAX)
        found = [find(generator, k_size, e_size, list_size, want, sign_errors(probability))
                 for want in (tied_pass, tied_pass, tied_fail)]
        await env.configure(config)
        await env.search(retry_search(generator, tag, k_size, found + [("hit", e_size)], config))
    await env.finish()


@cocotb.test()
async def saturated_discarded_children(dut):
    """A fork step whose best discarded child is saturated at 1023 while its worst kept child is not records no
    candidate. Repeated LLRs with wrong signs saturate the alternative children of repetition leaves. Each job here
    has such a step, fails at attempt 0 and is retried. At L = 1, 2 and 4 the gap that the kept side alone would
    give that step is below the gap of the job's last retry step, so recording it would change a retry. At L = 8
    the model gave no such input in a short search, so that job only has the step."""
    env, generator = await start_env(dut, 809)

    def saturated(item):
        return item.saturated_gap is not None and item.attempt >= 1

    def sensitive(item):
        return saturated(item) and item.saturated_gap < item.retried()[-1][0]

    def sensitive_pass(item):
        return sensitive(item) and item.status == decoder.CRC_OK

    plans = [(1, 64, 2048, 0.35, sensitive_pass), (1, 100, 4096, 0.4, sensitive), (2, 64, 2048, 0.4, sensitive_pass),
             (2, 36, 8192, 0.44, sensitive), (4, 36, 8192, 0.44, sensitive), (8, 64, 2048, 0.35, saturated)]
    for tag, (list_size, k_size, e_size, probability, want) in enumerate(plans, start=1):
        found = find(generator, k_size, e_size, list_size, want, sign_errors(probability), saturation=True, batch=32,
                     tries=100)
        config = Config(list_size=list_size, flips=FLIPS_MAX)
        await env.configure(config)
        await env.search(retry_search(generator, tag, k_size, [found], config))
    await env.finish()


@cocotb.test()
async def retry_beside_held_result_and_prepared_job(dut):
    """With the reader stopped, sixteen hits fill the result queue, and hits and retrying jobs alternate behind
    them. A core must retry a job while the hit it decoded just before cannot leave (its message rows are held),
    and a core must take its next token, whose preparation then runs, before a retrying job's last attempt."""
    env, generator = await start_env(dut, 810)
    watch = AttemptWatch(env)
    config = Config(list_size=4, flips=4)
    await env.configure(config)
    failing = [find(generator, 64, 108, 4, never, awgn(0.0)) for _ in range(3)]
    items = [("hit", 108)] * RESULT_QUEUE
    for item in failing:
        items += [("hit", 108), item, item]
    items += [("hit", 108)] * 2
    env.pause_reader()
    case = retry_search(generator, 1, 64, items, config)
    entry = await env.search(case)
    entry.bound_check = False
    await env.cycles(8_000)
    resumed = env.cycle
    env.resume_reader()
    await env.finish()
    watch.stop()

    # spans are back to back, so candidates are dispatched in index order
    held, prepared = [], []
    for core, runs in enumerate(watch.decodes(tagged_attempts([case]))):
        for before, retrying, after in zip(runs, runs[1:], runs[2:]):
            starts = retrying[3]
            if len(starts) < 2:
                continue
            if before[2] >= RESULT_QUEUE and items[before[2]] == ("hit", 108) and starts[1] < resumed:
                held.append((core, before[2], retrying[2]))
            if after[0] < starts[-1]:
                prepared.append((core, retrying[2], after[2]))
    cocotb.log.info(f"retries beside a held hit (core, hit, retrying): {held}; retries with the next token taken "
                    f"(core, retrying, next): {prepared}; both: {[h for h in held if h[::2] in [p[:2] for p in prepared]]}")
    assert held, "no core retried a job while it held the hit before it"
    assert prepared, "no core took its next token before a retrying job's last attempt"


@cocotb.test()
async def cfg_and_next_search_during_retry(dut):
    """While a core retries a search's candidate, CFG is written with another list size, early_stop and flips and
    the next search is submitted and sent. The running search keeps its own settings, so its late hit shows
    attempt 4 or more, which flips = 3 would not reach."""
    env, generator = await start_env(dut, 811)
    watch = AttemptWatch(env)
    first_config = Config(list_size=8, flips=FLIPS_MAX)

    def late(item):
        return item.status == decoder.CRC_OK and item.attempt >= 4

    slow = find(generator, 64, 432, 8, late, awgn(-4.0))
    await env.configure(first_config)
    first_case = retry_search(generator, 1, 64, [slow], first_config)
    await env.search(first_case)
    await watch.wait_starts(2)
    second_config = Config(list_size=2, early_stop=True, flips=3, pm_gap_min=4)
    await env.configure(second_config)
    found = [find(generator, 40, 216, 2, want, awgn(-3.0), flips=3, early_stop=True) for want in (once, later)]
    second_case = retry_search(generator, 2, 40, found + [("hit", 216), ("noise", 108)], second_config)
    await env.search(second_case)
    submitted = env.cycle
    await env.finish()
    watch.stop()

    runs = watch.decodes(tagged_attempts([first_case, second_case]))
    slow_run = [run for core in runs for run in core if run[1:3] == (1, 0)]
    assert slow_run and len(slow_run[0][3]) == slow.attempt + 1, f"attempt starts of the slow candidate: {slow_run}"
    assert submitted < slow_run[0][3][-1], \
        f"the next search was submitted at cycle {submitted}, after the last retry started at {slow_run[0][3][-1]}"
    require_hit_attempts(env, {slow.attempt})


@cocotb.test()
async def both_cores_retrying(dut):
    """The first two candidates never pass at flips = 8, one on each core, so both cores retry at once. Hits and
    retries follow on both."""
    env, generator = await start_env(dut, 812)
    watch = AttemptWatch(env)
    config = Config(list_size=8, flips=FLIPS_MAX)
    await env.configure(config)
    failing = [find(generator, 64, 216, 8, never, awgn(-2.5)) for _ in range(2)]
    passing = [find(generator, 64, 216, 8, want, awgn(-1.0)) for want in (once, later)]
    case = retry_search(generator, 1, 64, failing + [("hit", 216)] + passing + [("hit", 216)], config)
    await env.search(case)
    await env.finish()
    watch.stop()

    runs = watch.decodes(tagged_attempts([case]))
    windows = []
    for core in runs:
        for _, tag, cand, starts in core:
            if cand in (0, 1) and len(starts) > 1:
                windows.append((starts[1], starts[-1]))
    assert len(windows) == 2 and max(w[0] for w in windows) < min(w[1] for w in windows), \
        f"the two failing candidates did not retry at once on both cores: {runs}"
    require_hit_attempts(env, {0})


async def reset_in_retry(env, watch, starts, delay):
    """Resets the block delay cycles after a core's attempt start number starts, and reads STATUS in the first
    cycle after reset."""
    await watch.wait_starts(starts)
    await env.cycles(delay)
    await env.reset(settle=False)
    data, response = await env.read(REGS.LMT_STATUS, delay=0)
    assert (data, response) == (0, OKAY), f"STATUS in the first cycle after a reset in a retry: {data:#x}, {response}"
    watch.forget()


@cocotb.test()
async def reset_mid_retry(dut):
    """Reset in a retry, once inside an attempt and once in the first cycle of a retry, each with a STATUS read in
    the first cycle after reset. Searches with retries then decode as if nothing came before."""
    env, generator = await start_env(dut, 813)
    watch = AttemptWatch(env)
    config = Config(list_size=8, flips=FLIPS_MAX)
    failing = find(generator, 64, 216, 8, never, awgn(-2.5))
    for tag, (starts, delay) in enumerate([(3, 120), (4, 0)], start=1):
        await env.configure(config)
        await env.search(retry_search(generator, tag, 64, [failing, failing], config))
        await reset_in_retry(env, watch, starts, delay)
        env.start_reader()

    config = Config(list_size=4, early_stop=True, flips=5)
    await env.configure(config)
    found = [find(generator, 64, 108, 4, want, awgn(1.0), flips=5, early_stop=True) for want in (once, later)]
    await env.search(retry_search(generator, 9, 64, found + [failing, ("hit", 216)], config))
    await env.finish()
    assert [entry.case.descriptor.tag for entry in env.done] == [9], "a search from before a reset reported"
    require_hit_attempts(env, {1})


@cocotb.test()
async def flips_above_8(dut):
    """A search submitted with CFG.flips of 9 to 15 has an invalid header: it decodes nothing, its packet is
    consumed and its summary carries HEADER_INVALID. Searches with flips = 8 around it decode."""
    env, generator = await start_env(dut, 814)
    good = [find(generator, 64, 108, 2, want, awgn(1.5)) for want in (once, never)]
    for tag, flips in enumerate((9, 12, 15), start=1):
        bad_config = Config(list_size=2, flips=flips)
        await env.configure(bad_config)
        await env.search(retry_search(generator, 10 + tag, 64, good + [("hit", 108)], bad_config))
        config = Config(list_size=2, flips=FLIPS_MAX)
        await env.configure(config)
        await env.search(retry_search(generator, 20 + tag, 64, good + [("hit", 108)], config))
    await env.finish()
    for entry in env.done:
        summary = entry.observed[-1]
        invalid = bool(summary[0] & REGS.LMT_DL_REC_HEADER_INVALID)
        assert invalid == (entry.case.descriptor.tag < 20), \
            f"search {entry.case.descriptor.tag}: summary {summary[0]:#010x}, HEADER_INVALID {invalid}"
        assert len(entry.observed) == 1 or not invalid, f"search {entry.case.descriptor.tag}: hits beside HEADER_INVALID"
    require_hit_attempts(env, {0, 1})


# random searches near the decoding threshold
def random_retry_search(generator, tag):
    k_size = int(generator.choice([36, 48, 64, 64, 100, 140, 164]))
    config = Config(list_size=int(generator.choice([1, 2, 4, 8])), early_stop=bool(generator.integers(2)),
                    pm_gap_min=int(generator.choice([0, 0, 4, 24])), flips=int(generator.choice([0, 1, 2, 4, 8, 8])))
    count = int(generator.integers(2, 11))
    spans, offset = [], 0
    for _ in range(count):
        if spans and generator.random() < 0.2:
            spans.append(spans[-1])
            continue
        e_size = max(k_size, int(generator.choice([108, 108, 216, 216, 432])) + int(generator.integers(-4, 5)))
        spans.append((e_size, offset))
        offset += e_size
    sent = []
    for index, (e_size, _) in enumerate(spans):
        draw = generator.random()
        if draw < 0.7:
            # around the threshold, where first decodes fail and retries pass, and below the clean SNR of 6 dB
            edge = 10 * np.log10(k_size / e_size) + 4.0
            sent.append(Transmission(index, RNTI, min(5.5, float(generator.uniform(edge - 2.0, edge + 0.0)))))
        elif draw < 0.8:
            sent.append(Transmission(index, RNTI, None))
        elif draw < 0.9:
            sent.append(Transmission(index, OTHER_RNTI, HIGH_SNR))
        else:
            sent.append(Transmission(index, None))
    return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent, config=config)


async def random_retries(dut, seed, searches):
    env, generator = await start_env(dut, seed, axil_gaps=20, stream_gaps=30)
    cases = [random_retry_search(generator, tag) for tag in range(1, searches + 1)]
    pauses = np.random.default_rng(seed + 1)
    for case in cases:
        await env.configure(case.descriptor.config)
        await env.search(case)
        if pauses.random() < 0.25:
            env.pause_reader()
            await env.cycles(int(pauses.integers(500, 3000)))
            env.resume_reader()
    await env.finish()
    outcomes = [outcome for case in cases for outcome in model_outcomes(case).values()]
    passed_late = sum(status == decoder.CRC_OK and attempt >= 1 for status, attempt in outcomes)
    failed_late = sum(status != decoder.CRC_OK and attempt >= 1 for status, attempt in outcomes)
    cocotb.log.info(f"{len(outcomes)} decoded candidates, {passed_late} passing after a retry, {failed_late} failing "
                    f"after retries")
    assert passed_late >= 3 and failed_late >= 3, "too few retries in the random searches"


@cocotb.test()
async def random_seed_821(dut):
    await random_retries(dut, 821, 14)


@cocotb.test()
async def random_seed_822(dut):
    await random_retries(dut, 822, 14)


CASES = [
    "fail_once_then_pass_list_size_8",
    "sc_flip_list_size_1",
    "list_sizes_2_and_4",
    "fewer_candidates_than_flips",
    "retry_steps_in_spc_and_r1_leaves",
    "early_terminated_attempts_retried",
    "tied_metrics_at_retry_steps",
    "saturated_discarded_children",
    "retry_beside_held_result_and_prepared_job",
    "cfg_and_next_search_during_retry",
    "both_cores_retrying",
    "reset_mid_retry",
    "flips_above_8",
    "random_seed_821",
    "random_seed_822",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_retry(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
