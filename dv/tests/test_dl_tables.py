"""lmt_dl top level: the CRC column and payload-bit tables that the jobs of one K share."""

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from lmt_model import construct
from lmt_model.search import Config

import build
from core_trace import print_report
from dl_env import DlEnv, ScoreboardError
from dl_stimulus import Transmission, make_search, mother_length
from regs import REGS, get_field

TOP = "lmt_dl"
BUILD = "tb_dl_tables"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0x6B3C
OTHER_RNTI = 0x1234
HIGH_SNR = 8.0
WIDE_LEAF = construct.SPECIAL_MAX

HIT, OTHER, NOISE = "hit", "other", "noise"

SUMMARY_DECODED_MASK = 0x7F
SUMMARY_TERMINATED_MASK = 0x7F << 8


def transmission(index, outcome, k_size, e_size):
    """A DCI to the search's RNTI, one to another RNTI, or noise only. Codes above rate one half get noise-free
    LLRs, so that their outcome is certain."""
    snr_db = None if 2 * k_size > e_size else HIGH_SNR
    if outcome == HIT:
        return Transmission(index, RNTI, snr_db)
    if outcome == OTHER:
        return Transmission(index, OTHER_RNTI, snr_db)
    return Transmission(index, None)


def planned_search(generator, tag, k_size, plan, config):
    """plan: (E, outcome) per candidate, on spans back to back, so candidates dispatch in plan order."""
    spans, offset = [], 0
    for e_size, _ in plan:
        spans.append((e_size, offset))
        offset += e_size
    sent = [transmission(index, outcome, k_size, e_size) for index, (e_size, outcome) in enumerate(plan)]
    return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent, config=config)


def swapped(plan):
    """The same codes with the outcomes turned round, so every code both passes and fails."""
    turn = {HIT: OTHER, OTHER: HIT, NOISE: HIT}
    return [(e_size, turn[outcome]) for e_size, outcome in plan]


def summary_count(entry, mask):
    return get_field(entry.expected[-1][3], mask)


# summary times from the irq port
class SummaryIrq:
    """Cycle in which each summary record is queued, from irq with only IRQ_ENABLE.SUMMARY set.

    We clear IRQ_STATUS.SUMMARY after each one. Two summaries closer together than the clear would be counted
    once, and the count is checked against the searches, so that cannot pass silently.
    """

    CLEAR_CYCLES = 8

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.task = None

    async def start(self):
        await self.env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        irq = self.env.dut.irq
        while True:
            await ReadOnly()
            if not int(irq.value):
                await RisingEdge(irq)
            self.cycles.append(self.env.cycle)
            await RisingEdge(self.env.clock)
            await self.env.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_SUMMARY)
            for _ in range(self.CLEAR_CYCLES):
                await ReadOnly()
                if not int(irq.value):
                    break
                await RisingEdge(self.env.clock)
            await RisingEdge(self.env.clock)

    def check(self, entries):
        if len(self.cycles) != len(entries):
            raise ScoreboardError(f"irq: {len(self.cycles)} summary interrupts for {len(entries)} searches")
        for cycle, entry in zip(self.cycles, entries):
            if cycle > entry.summary_cycle:
                raise ScoreboardError(f"irq: summary interrupt at cycle {cycle}, after the reader took the summary "
                                      f"of search {entry.case.descriptor.tag} at cycle {entry.summary_cycle}")


async def wait_first_record(env, entry, timeout=300_000):
    """Waits until the reader has taken a record of entry, which shows that its search is decoding."""
    start = env.cycle
    while not entry.observed:
        if env.cycle - start > timeout:
            raise ScoreboardError(f"search {entry.case.descriptor.tag}: no record after {timeout} cycles")
        await env.cycles(8)


async def submit_during_decode(env, running, case, config):
    """Writes the next descriptor through AXI4-Lite while running still decodes, with its packet right behind."""
    await wait_first_record(env, running)
    if running.summary_cycle is not None:
        raise ScoreboardError(f"search {running.case.descriptor.tag} ended before search "
                              f"{case.descriptor.tag} could be submitted")
    await env.configure(config)
    return await env.search(case)


def check_overlaps(dut, env, irq, pairs):
    """pairs: (index of the running search, index of the one submitted during it) in env.done."""
    irq.check(env.done)
    for running, following in pairs:
        first, second = env.done[running], env.done[following]
        queued = irq.cycles[running]
        margin = queued - second.submit_cycle
        dut._log.info("search %d (K = %d) submitted at cycle %d, %d cycles before search %d (K = %d) queued its "
                      "summary at cycle %d", second.case.descriptor.tag, second.case.descriptor.k_size,
                      second.submit_cycle, margin, first.case.descriptor.tag, first.case.descriptor.k_size, queued)
        assert margin > 0, (f"search {second.case.descriptor.tag} was submitted at cycle {second.submit_cycle}, "
                            f"after search {first.case.descriptor.tag} queued its summary at cycle {queued}")
        assert first.case.descriptor.k_size != second.case.descriptor.k_size


def check_trace_followed(env):
    """The monitor must have followed every decode of the model, early-terminated ones included."""
    decoded = sum(summary_count(entry, SUMMARY_DECODED_MASK) for entry in env.done)
    terminated = sum(summary_count(entry, SUMMARY_TERMINATED_MASK) for entry in env.done)
    counts = env.trace.counts
    assert not env.trace.skipped, f"trace: decodes not followed {env.trace.skipped}"
    assert counts["followed"] == decoded, f"trace followed {counts['followed']} decodes, the model has {decoded}"
    assert counts["early-terminated"] == terminated, \
        f"trace saw {counts['early-terminated']} early terminations, the model has {terminated}"


# K changes between searches that overlap
PLAN_64 = [(108, HIT), (216, OTHER), (432, HIT), (864, NOISE), (216, HIT), (1728, HIT), (432, HIT)]
PLAN_140 = [(432, HIT), (216, HIT), (864, OTHER), (1728, HIT)]
PLAN_164 = [(216, HIT), (432, OTHER), (164, HIT), (180, HIT), (864, NOISE), (257, HIT), (1728, HIT)]
PLAN_36 = [(216, HIT), (108, HIT), (36, OTHER), (432, HIT), (108, NOISE), (1728, HIT)]


async def overlapping_searches(dut, seed, plans):
    """plans: (K, plan, config) per search. Each search after the first is submitted while the one before it
    decodes, so the tables must change K between the last job of one and the first of the next."""
    env = DlEnv(dut, seed=seed)
    await env.start()
    irq = SummaryIrq(env)
    await irq.start()
    generator = np.random.default_rng(seed)
    entries = []
    for tag, (k_size, plan, config) in enumerate(plans, start=1):
        case = planned_search(generator, tag, k_size, plan, config)
        if entries:
            entries.append(await submit_during_decode(env, entries[-1], case, config))
        else:
            await env.configure(config)
            entries.append(await env.search(case))
    await env.finish()
    check_overlaps(dut, env, irq, [(index, index + 1) for index in range(len(plans) - 1)])
    check_trace_followed(env)
    for entry in env.done:
        hits = len(entry.expected) - 1
        assert hits, f"search {entry.case.descriptor.tag}: the model has no hit, so no payload map was read"


@cocotb.test()
async def k_change_64_to_140(dut):
    """K = 64 then K = 140 at L = 1, and the first code of the second search has the E of the last of the first."""
    config = Config(list_size=1)
    await overlapping_searches(dut, 31, [(64, PLAN_64, config), (140, PLAN_140, config)])


@cocotb.test()
async def k_change_164_to_36(dut):
    """K = 164 then K = 36 at L = 8 with early_stop = 1, from the largest payload to the smallest."""
    config = Config(list_size=8, early_stop=True, pm_gap_min=16)
    await overlapping_searches(dut, 32, [(164, PLAN_164, config), (36, PLAN_36, config)])


@cocotb.test()
async def k_change_and_back(dut):
    """K = 140, 64 and 140 again, each submitted while the one before decodes, at L = 4 with early_stop = 1."""
    config = Config(list_size=4, early_stop=True, pm_gap_min=8)
    await overlapping_searches(dut, 33, [(140, PLAN_140 + [(432, HIT)], config), (64, PLAN_64, config),
                                         (140, PLAN_140, config)])


# the largest and the smallest K with early termination
# K = 164: SPC and R1 leaves of 32 bits at N = 256 (E = 164, 174, 180, 216) and N = 512 (E = 257, 432)
PLAN_164_EDGE = [(216, HIT), (432, OTHER), (864, HIT), (1728, NOISE), (164, HIT), (174, OTHER), (180, HIT),
                 (257, NOISE)]
# K = 36: N = 64 (E = 36), 128 (E = 108), 256 (E = 216) and 512 (E = 432 and up)
PLAN_36_EDGE = [(108, HIT), (108, OTHER), (216, NOISE), (432, HIT), (864, OTHER), (1728, HIT), (36, HIT),
                (216, OTHER)]


def wide_leaves(k_size, e_size):
    """Counts of SPC and R1 leaves of 32 bits in the model's leaf schedule of the code."""
    schedule = construct.build("dl", k_size, e_size).schedule("special")
    return tuple(sum(cls == kind and size == WIDE_LEAF for cls, _, size in schedule)
                 for kind in (construct.SPC, construct.R1))


async def edge_k_searches(dut, seed, config):
    env = DlEnv(dut, seed=seed)
    await env.start()
    await env.configure(config)
    generator = np.random.default_rng(seed)
    plans = [(164, PLAN_164_EDGE), (36, PLAN_36_EDGE), (164, swapped(PLAN_164_EDGE)), (36, swapped(PLAN_36_EDGE))]
    for tag, (k_size, plan) in enumerate(plans, start=1):
        await env.search(planned_search(generator, tag, k_size, plan, config))
    await env.finish()
    check_trace_followed(env)

    # the case must still hold what it was written for
    lengths = set()
    outcomes = {}
    for entry in env.done:
        descriptor = entry.case.descriptor
        hits = {words[0] & REGS.LMT_DL_REC_CAND_MASK for words in entry.expected[:-1]}
        terminated = summary_count(entry, SUMMARY_TERMINATED_MASK)
        dut._log.info("search %d (K = %d): %d hits, %d early-terminated of %d", descriptor.tag, descriptor.k_size,
                      len(hits), terminated, descriptor.count)
        assert terminated and len(hits) + terminated == descriptor.count, \
            f"search {descriptor.tag}: not every candidate either hits or early-terminates in the model"
        for index, cand in enumerate(descriptor.candidates):
            lengths.add(mother_length(descriptor.k_size, cand.e_size))
            outcomes.setdefault((descriptor.k_size, cand.e_size), set()).add(index in hits)
    assert {128, 256, 512} <= lengths, f"mother code lengths {sorted(lengths)}"
    for key, seen in sorted(outcomes.items()):
        assert seen == {False, True}, f"(K, E) = {key}: only {'hits' if True in seen else 'misses'}"
    wide = [wide_leaves(164, e_size) for e_size, _ in PLAN_164_EDGE]
    assert any(spc for spc, _ in wide) and any(r1 for _, r1 in wide), f"32-bit (SPC, R1) leaves: {wide}"


@cocotb.test()
async def edge_k_early_stop_list_size_1(dut):
    """K = 164 and K = 36 alternating at L = 1 with early_stop = 1, hits and early-terminated candidates."""
    await edge_k_searches(dut, 34, Config(list_size=1, early_stop=True))


@cocotb.test()
async def edge_k_early_stop_list_size_8(dut):
    """The same searches at L = 8."""
    await edge_k_searches(dut, 35, Config(list_size=8, early_stop=True, pm_gap_min=16))


CASES = [
    "k_change_64_to_140",
    "k_change_164_to_36",
    "k_change_and_back",
    "edge_k_early_stop_list_size_1",
    "edge_k_early_stop_list_size_8",
]


@pytest.mark.parametrize("case", CASES)
def test_dl_tables(top_runner, case):
    try:
        build.run(top_runner, TOP, BUILD, MODULE, case)
    finally:
        print_report(BUILD, case)
