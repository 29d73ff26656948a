"""Child sorters and survivor selection against the total key order of the decoding rules.

A retry step keeps the L worst valid children instead of the L best. The PM unit's lanes complement the PM
and child index of every child before the sorters, and the harness does the same to its stimulus here, while
the reference below works on the children as they are.
"""

import itertools
import os
import random
from collections import Counter
from pathlib import Path

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

L_MAX = 8
PM_W = 10
PM_MAX = (1 << PM_W) - 1
SLOT_W = 3
CHILD_W = 1 + PM_W + 1 + SLOT_W

# latency from the harness input, in cycles
SORT_LATENCY = 1
SET_LATENCY = 2
OUT_LATENCY = 3


# lmt_child_t = {valid, pm, alt, parent}, most significant first
def pack_child(child):
    valid, pm, alt, parent = child
    return (valid << (PM_W + 1 + SLOT_W)) | (pm << (1 + SLOT_W)) | (alt << SLOT_W) | parent


def unpack_child(word):
    return ((word >> (PM_W + 1 + SLOT_W)) & 1, (word >> (1 + SLOT_W)) & PM_MAX, (word >> SLOT_W) & 1,
            word & ((1 << SLOT_W) - 1))


def pack_list(children):
    return sum(pack_child(child) << (CHILD_W * index) for index, child in enumerate(children))


def unpack_list(word):
    return [unpack_child((word >> (CHILD_W * index)) & ((1 << CHILD_W) - 1)) for index in range(L_MAX)]


# reference
def key(child):
    valid, pm, alt, parent = child
    return (pm, alt, parent)


def reference_sort(children):
    return sorted((child for child in children if child[0]), key=key)


def reference_survivors(kept, alt, list_size, retry=False):
    """The first L children by key, or in a retry step the last L valid ones, renormalized to the first."""
    ordered = reference_sort(list(kept) + list(alt))
    chosen = ordered[-list_size:] if retry else ordered[:list_size]
    best = chosen[0][1] if chosen else 0
    return chosen, [(1, pm - best, kind, parent) for _, pm, kind, parent in chosen]


def reference_candidate(kept, alt, list_size, retry=False):
    """A step with more than L valid children is a retry candidate with the gap PM(rank L) - PM(rank L - 1),
    unless PM(rank L) is saturated. A retry step records nothing."""
    ordered = reference_sort(list(kept) + list(alt))
    if retry or len(ordered) <= list_size or ordered[list_size][1] == PM_MAX:
        return None
    return ordered[list_size][1] - ordered[list_size - 1][1]


def complement(child):
    """A child as a lane hands it to the sorters in a retry step: PM and index complemented, valid flag kept."""
    valid, pm, alt, parent = child
    return (valid, pm ^ PM_MAX, alt ^ 1, parent ^ (L_MAX - 1))


class Stimulus:
    def __init__(self, list_log2, kept, alt, retry=False):
        self.list_log2 = list_log2
        self.kept = kept
        self.alt = alt
        self.retry = retry
        self.drive_kept = [complement(child) for child in kept] if retry else kept
        self.drive_alt = [complement(child) for child in alt] if retry else alt
        self.chosen, self.out = reference_survivors(kept, alt, 1 << list_log2, retry)
        self.gap = reference_candidate(kept, alt, 1 << list_log2, retry)

    def describe(self):
        mode = "retry" if self.retry else "normal"
        return f"{mode} at L = {1 << self.list_log2}: kept {self.kept}, alt {self.alt}"


def junk(rng):
    """An invalid child: its other fields are don't care."""
    return (0, rng.randrange(PM_MAX + 1), rng.randrange(2), rng.randrange(L_MAX))


def make_stimulus(rng, list_log2, kept_pm, alt_pm, retry=False):
    """kept_pm and alt_pm per parent position, None for an invalid child; entries shuffled."""
    kept = [junk(rng) for _ in range(L_MAX)]
    alt = [junk(rng) for _ in range(L_MAX)]
    for parent, (kept_value, alt_value) in enumerate(zip(kept_pm, alt_pm)):
        if kept_value is not None:
            kept[parent] = (1, kept_value, 0, parent)
        if alt_value is not None:
            alt[parent] = (1, alt_value, 1, parent)
    rng.shuffle(kept)
    rng.shuffle(alt)
    return Stimulus(list_log2, kept, alt, retry)


def exhaustive(rng, list_log2, alphabet=(0, 1, 2), retry=False):
    """Every kept and alternative PM over the alphabet, or invalid, at every parent position. A retry step
    always has at least L valid children, because it was a candidate in the first attempt."""
    states = [None] + list(alphabet)
    list_size = 1 << list_log2
    for values in itertools.product(states, repeat=2 * list_size):
        if retry and sum(value is not None for value in values) < list_size:
            continue
        yield make_stimulus(rng, list_log2, values[:list_size], values[list_size:], retry)


def random_pm(rng, style):
    if style == "small":
        return rng.randrange(4)
    if style == "top":
        return PM_MAX - rng.randrange(4)
    return rng.randrange(PM_MAX + 1)


def random_stimulus(rng, list_log2):
    list_size = 1 << list_log2
    style = rng.choice(["small", "wide", "top", "mixed"])
    prefix = rng.random() < 0.5
    count = rng.randrange(1, list_size + 1)
    kept_pm, alt_pm = [], []
    for parent in range(list_size):
        valid = parent < count if prefix else rng.random() < 0.8
        pm = random_pm(rng, rng.choice(["small", "wide", "top"]) if style == "mixed" else style)
        if rng.random() < 0.7:
            penalty = random_pm(rng, rng.choice(["small", "wide"]))
            other = min(pm + penalty, PM_MAX)
        else:
            other = random_pm(rng, style if style != "mixed" else "wide")
        kept_pm.append(pm if valid else None)
        alt_pm.append(other if (valid if prefix else rng.random() < 0.8) else None)
    return make_stimulus(rng, list_log2, kept_pm, alt_pm)


def random_retry_stimulus(rng, list_log2):
    """A retry step: p parents with both children valid and 2p > L, so p < L when some parents were dropped,
    or at L = 1 the one parent; or, less often, valid children anywhere with at least L of them."""
    list_size = 1 << list_log2
    style = rng.choice(["small", "wide", "top", "mixed"])
    if rng.random() < 0.75:
        count = rng.randrange(list_size // 2 + 1, list_size + 1)
        parents = set(rng.sample(range(list_size), count))
        kept_pm, alt_pm = [], []
        for parent in range(list_size):
            pm = random_pm(rng, rng.choice(["small", "wide", "top"]) if style == "mixed" else style)
            other = min(pm + random_pm(rng, rng.choice(["small", "wide"])), PM_MAX)
            kept_pm.append(pm if parent in parents else None)
            alt_pm.append(other if parent in parents else None)
        return make_stimulus(rng, list_log2, kept_pm, alt_pm, retry=True)
    while True:
        kept_pm = [random_pm(rng, style if style != "mixed" else "wide") if rng.random() < 0.7 else None
                   for _ in range(list_size)]
        alt_pm = [random_pm(rng, style if style != "mixed" else "small") if rng.random() < 0.7 else None
                  for _ in range(list_size)]
        if sum(value is not None for value in kept_pm + alt_pm) >= list_size:
            return make_stimulus(rng, list_log2, kept_pm, alt_pm, retry=True)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sent = {}
        self.errors = []
        self.checked = Counter()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_retry.value = 0
        dut.list_log2.value = 0
        dut.in_kept.value = 0
        dut.in_alt.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def check(self):
        """Outputs seen in the middle of the current cycle against what was sent before."""
        dut = self.dut
        sort_expected = self.sent.get(self.cycle - SORT_LATENCY)
        set_expected = self.sent.get(self.cycle - SET_LATENCY)
        out_expected = self.sent.get(self.cycle - OUT_LATENCY)

        sort_valid = int(dut.sort_valid.value)
        if int(dut.sort_alt_valid.value) != sort_valid:
            self.error("the two sorters disagree on out_valid")
        if sort_valid != (sort_expected is not None):
            self.error(f"sort out_valid {sort_valid}, expected {int(sort_expected is not None)}")
        elif sort_expected is not None:
            for name, signal, children in (("kept", dut.sort_kept, sort_expected.drive_kept),
                                           ("alt", dut.sort_alt, sort_expected.drive_alt)):
                got = unpack_list(int(signal.value))
                want = reference_sort(children)
                if got[: len(want)] != want or any(child[0] for child in got[len(want):]):
                    self.error(f"{name} sort: in {children}, got {got}, expected {want} then invalid")
            self.checked["sort"] += 1

        set_valid = int(dut.set_valid.value)
        if set_valid != (set_expected is not None):
            self.error(f"set_valid {set_valid}, expected {int(set_expected is not None)}")
        elif set_expected is not None:
            children = unpack_list(int(dut.set_child.value))
            ranks = [(int(dut.set_rank.value) >> (SLOT_W * index)) & (L_MAX - 1) for index in range(L_MAX)]
            got = Counter(child for child in children if child[0])
            if got != Counter(set_expected.chosen):
                self.error(f"set_child, {set_expected.describe()}: got {sorted(got)}, "
                           f"expected {sorted(set_expected.chosen)}")
            elif sorted(ranks) != list(range(L_MAX)):
                self.error(f"set_rank not a permutation, {set_expected.describe()}: {ranks}")
            else:
                for child, rank in zip(children, ranks):
                    if child[0] and (rank >= len(set_expected.chosen) or set_expected.chosen[rank] != child):
                        self.error(f"set_rank {rank} of {child}, {set_expected.describe()}: "
                                   f"expected order {set_expected.chosen}")
            cand = int(dut.set_cand.value)
            if cand != (set_expected.gap is not None):
                self.error(f"set_cand {cand}, {set_expected.describe()}: expected gap {set_expected.gap}")
            elif cand and int(dut.set_gap.value) != set_expected.gap:
                self.error(f"set_gap {int(dut.set_gap.value)}, {set_expected.describe()}: "
                           f"expected {set_expected.gap}")
            self.checked["set"] += 1

        out_valid = int(dut.out_valid.value)
        if out_valid != (out_expected is not None):
            self.error(f"out_valid {out_valid}, expected {int(out_expected is not None)}")
        elif out_expected is not None:
            got = unpack_list(int(dut.out_child.value))
            want = out_expected.out
            if got[: len(want)] != want or any(child[0] for child in got[len(want):]):
                self.error(f"out_child, {out_expected.describe()}: got {got}, expected {want} then invalid")
            self.checked["out"] += 1

    async def run(self, stimuli, idle_share=0.0, seed=0):
        """Drives one stimulus a cycle, with idle cycles at the given share, and checks every output."""
        dut = self.dut
        rng = random.Random(seed)
        pending = iter(stimuli)
        item = next(pending, None)
        drained = 0
        while drained <= OUT_LATENCY:
            self.check()
            if item is not None and rng.random() >= idle_share:
                dut.list_log2.value = item.list_log2
                dut.in_kept.value = pack_list(item.drive_kept)
                dut.in_alt.value = pack_list(item.drive_alt)
                dut.in_retry.value = int(item.retry)
                dut.in_valid.value = 1
                self.sent[self.cycle] = item
                item = next(pending, None)
            else:
                dut.in_valid.value = 0
                dut.in_retry.value = rng.randrange(2)
                if item is None:
                    drained += 1
            self.sent.pop(self.cycle - OUT_LATENCY - 1, None)
            await FallingEdge(dut.clk)
            self.cycle += 1
            if len(self.errors) >= 20:
                break
        dut.in_valid.value = 0

    def finish(self, expected_count):
        assert not self.errors, "\n".join(self.errors)
        assert self.checked["out"] == expected_count, self.checked


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test()
async def exhaustive_small_lists(dut):
    """Every input over PMs 0 .. 2 and invalid children at L = 1, 2 and 4, one a cycle."""
    rng = random.Random(1)
    bench = await start(dut)
    total = 0
    for list_log2 in (0, 1, 2):
        stimuli = list(exhaustive(rng, list_log2))
        await bench.run(stimuli, seed=list_log2)
        total += len(stimuli)
        dut._log.info(f"L = {1 << list_log2}: {len(stimuli)} inputs")
    bench.finish(total)


@cocotb.test()
async def random_lists(dut):
    """Random children at L = 8, and at L = 2 and 4 with the full PM range, back to back and with gaps."""
    rng = random.Random(2)
    bench = await start(dut)
    total = 0
    for list_log2, count, idle_share in ((3, 20000, 0.0), (3, 5000, 0.4), (2, 5000, 0.0), (1, 3000, 0.2)):
        stimuli = [random_stimulus(rng, list_log2) for _ in range(count)]
        await bench.run(stimuli, idle_share=idle_share, seed=count)
        total += count
    bench.finish(total)


@cocotb.test()
async def exhaustive_retry(dut):
    """Retry steps over PMs 0 .. 2 and invalid children at L = 1, 2 and 4, with at least L valid children,
    and over PMs 0, 1 and 1023 at L = 1 and 2, where the complement meets saturated metrics."""
    rng = random.Random(4)
    bench = await start(dut)
    total = 0
    for list_log2, alphabet in ((0, (0, 1, 2)), (1, (0, 1, 2)), (2, (0, 1, 2)), (0, (0, 1, PM_MAX)),
                                (1, (0, 1, PM_MAX))):
        stimuli = list(exhaustive(rng, list_log2, alphabet, retry=True))
        await bench.run(stimuli, seed=10 + list_log2)
        total += len(stimuli)
        dut._log.info(f"retry at L = {1 << list_log2} over {alphabet}: {len(stimuli)} inputs")
    bench.finish(total)


@cocotb.test()
async def random_retry(dut):
    """Random retry steps at L = 8, 4, 2 and 1 with p < L, ties and saturated metrics, mixed back to back
    with ordinary steps so that neither mode leaks into its neighbours."""
    rng = random.Random(5)
    bench = await start(dut)
    total = 0
    for list_log2, count, idle_share in ((3, 12000, 0.0), (3, 3000, 0.3), (2, 6000, 0.0), (1, 3000, 0.2),
                                         (0, 2000, 0.1)):
        stimuli = [random_retry_stimulus(rng, list_log2) if rng.random() < 0.5 else random_stimulus(rng, list_log2)
                   for _ in range(count)]
        await bench.run(stimuli, idle_share=idle_share, seed=count + 1)
        total += count
    bench.finish(total)


@cocotb.test()
async def retry_after_drop(dut):
    """The reviewed case at L = 4: one path dropped, kept PMs 10, 20, 30 and alternative PMs 15, 25, 35.
    The retry keeps 20, 25, 30 and 35 in that order."""
    rng = random.Random(6)
    bench = await start(dut)
    stimulus = make_stimulus(rng, 2, [10, 20, 30, None], [15, 25, 35, None], retry=True)
    assert [child[1] for child in stimulus.out] == [0, 5, 10, 15]
    assert [(child[2], child[1]) for child in stimulus.chosen] == [(0, 20), (1, 25), (0, 30), (1, 35)]
    ordinary = make_stimulus(rng, 2, [10, 20, 30, None], [15, 25, 35, None])
    assert ordinary.gap == 5
    await bench.run([stimulus, ordinary, stimulus])
    bench.finish(3)


@cocotb.test()
async def reset_mid_stream(dut):
    """A reset while children are in flight leaves no output valid, and the next inputs are exact."""
    rng = random.Random(3)
    bench = await start(dut)
    for _ in range(2):
        dut.list_log2.value = 3
        dut.in_kept.value = pack_list(random_stimulus(rng, 3).kept)
        dut.in_alt.value = pack_list(random_stimulus(rng, 3).alt)
        dut.in_retry.value = 1
        dut.in_valid.value = 1
        await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        flags = [int(dut.sort_valid.value), int(dut.set_valid.value), int(dut.out_valid.value)]
        assert flags == [0, 0, 0], f"valid in reset: {flags}"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    bench.cycle = 0
    bench.sent = {}
    stimuli = [random_stimulus(rng, 3) for _ in range(200)]
    await bench.run(stimuli)
    bench.finish(len(stimuli))


# pytest entry; LMT_RTL_ROOT points the build at a copy of the tree, for example a mutant
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))


def _run(testcase):
    from cocotb_tools.runner import get_results

    import build

    rtl = RTL_ROOT / "rtl"
    sources = [rtl / "lmt_pkg.sv", rtl / "lmt_child_sort.sv", rtl / "lmt_survivor_sel.sv",
               rtl / "chk" / "lmt_child_sort_chk.sv", rtl / "chk" / "lmt_survivor_sel_chk.sv",
               HERE / "lmt_survivor_sel_tb.sv"]
    missing = [str(source) for source in sources if not source.is_file()]
    assert not missing, f"sources missing: {missing}"
    work_dir = ROOT / "build" / ("unit_survivor_sel" if RTL_ROOT == ROOT else "unit_survivor_sel_copy") / testcase
    work_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_survivor_sel_tb",
        sources,
        build_args=build.UNIT_ARGS + ["-O2", "-y", str(rtl), str(build.WAIVERS)],
    )
    results = runner.test(
        hdl_toplevel="lmt_survivor_sel_tb",
        test_module="test_survivor_sel",
        testcase=testcase,
        build_dir=runner.build_dir,
        test_dir=work_dir,
        results_xml=str(work_dir / "results.xml"),
        plusargs=build.init_plusargs(testcase),
        extra_env={"PYTHONPATH": str(HERE)},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{testcase}: {failed} of {total} failed"


CASES = ["exhaustive_small_lists", "random_lists", "exhaustive_retry", "random_retry", "retry_after_drop",
         "reset_mid_stream"]


@pytest.mark.parametrize("testcase", CASES)
def test_survivor_sel(testcase):
    _run(testcase)
