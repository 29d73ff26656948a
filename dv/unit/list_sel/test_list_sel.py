"""Child sorters and survivor selection against a key-order reference, one list a cycle.

Retry steps keep the L worst valid children. The harness input gets their PM and child index complemented, as
the PM unit's lanes hand them to the sorters; the reference works on the children as they are.
"""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

L_MAX = 8
PM_MAX = 1023
CHILD_W = 15  # valid, pm, alt, parent
LATENCY_SORT, LATENCY_SET, LATENCY_OUT = 1, 2, 3


def pack_child(child):
    valid, pm, alt, parent = child
    return (valid << 14) | (pm << 4) | (alt << 3) | parent


def unpack_child(word):
    return ((word >> 14) & 1, (word >> 4) & 0x3FF, (word >> 3) & 1, word & 7)


def pack_list(children):
    return sum(pack_child(child) << (CHILD_W * k) for k, child in enumerate(children))


def unpack_list(word):
    return [unpack_child((word >> (CHILD_W * k)) & ((1 << CHILD_W) - 1)) for k in range(L_MAX)]


def key(child):
    valid, pm, alt, parent = child
    return (0, pm, alt, parent) if valid else (1, 0, 0, 0)


def complement(child):
    valid, pm, alt, parent = child
    return (valid, pm ^ PM_MAX, alt ^ 1, parent ^ 7)


def reference(kept, alt, list_size, retry=False):
    """Sorted input lists as driven, the survivors by key (the first list_size children, or the last list_size
    valid ones in a retry step), their renormalized order and the candidate gap (None when there is none)."""
    driven_kept = [complement(c) for c in kept] if retry else kept
    driven_alt = [complement(c) for c in alt] if retry else alt
    sort_kept = sorted([c for c in driven_kept if c[0]], key=key)
    sort_alt = sorted([c for c in driven_alt if c[0]], key=key)
    ordered = sorted([c for c in kept + alt if c[0]], key=key)
    survivors = ordered[-list_size:] if retry else ordered[:list_size]
    best = survivors[0][1] if survivors else 0
    out = [(1, pm - best, kind, parent) for _, pm, kind, parent in survivors]
    out += [(0, 0, 0, 0)] * (L_MAX - len(out))
    # The gap is defined on the first L entries of each sorted list, the only ones the PM unit fills, so a
    # valid child further down a list is not a candidate for rank L.
    window = sorted(sort_kept[:list_size] + sort_alt[:list_size], key=key)
    gap = None
    if not retry and len(window) > list_size and window[list_size][1] != PM_MAX:
        gap = window[list_size][1] - window[list_size - 1][1]
    return sort_kept, sort_alt, survivors, out, gap


def realistic(rng, list_log2):
    """A list of a <= L paths, kept before alternative, with many equal metrics."""
    list_size = 1 << list_log2
    active = 1 << rng.randint(0, list_log2)
    spread = rng.choice([0, 1, 3, 40, 1023])
    kept, alt = [], []
    for position in range(L_MAX):
        if position < active:
            pm = rng.randint(0, spread)
            kept_pm = min(PM_MAX, pm + rng.choice([0, 0, rng.randint(0, spread + 1)]))
            alt_pm = min(PM_MAX, kept_pm + rng.choice([0, rng.randint(0, spread + 1), 2000]))
            kept.append((1, kept_pm, 0, position))
            alt.append((1, alt_pm, 1, position))
        else:
            kept.append((0, rng.randrange(1024), 0, position))
            alt.append((0, rng.randrange(1024), 1, position))
    assert active <= list_size
    return kept, alt


def holes(rng, list_log2):
    """Valid children anywhere in the lists, including past L, with random metrics."""
    kept, alt = [], []
    spread = rng.choice([2, 20, 1023])
    for position in range(L_MAX):
        kept.append((int(rng.random() < 0.6), rng.randint(0, spread), 0, position))
        alt.append((int(rng.random() < 0.6), rng.randint(0, spread), 1, position))
    return kept, alt


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.sent = []
        self.checked = 0

    async def drive(self, stimuli):
        dut = self.dut
        for list_log2, kept, alt, retry in stimuli:
            await FallingEdge(dut.clk)
            dut.list_log2.value = list_log2
            dut.in_valid.value = 1
            dut.in_retry.value = int(retry)
            dut.in_kept.value = pack_list([complement(c) for c in kept] if retry else kept)
            dut.in_alt.value = pack_list([complement(c) for c in alt] if retry else alt)
            self.sent.append((list_log2, kept, alt, retry))
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        dut.in_retry.value = 0

    async def check(self, total):
        dut = self.dut
        sort_seen = set_seen = out_seen = 0
        while out_seen < total:
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if int(dut.sort_valid.value):
                list_log2, kept, alt, retry = self.sent[sort_seen]
                want_kept, want_alt, _, _, _ = reference(kept, alt, 1 << list_log2, retry)
                got_kept = unpack_list(int(dut.sort_kept.value))
                got_alt = unpack_list(int(dut.sort_alt.value))
                for want, got, name in ((want_kept, got_kept, "kept"), (want_alt, got_alt, "alt")):
                    assert got[: len(want)] == want, f"list {sort_seen}: {name} sort {got} != {want}"
                    assert not any(c[0] for c in got[len(want):]), f"list {sort_seen}: {name} valid past the end"
                sort_seen += 1
            if int(dut.set_valid.value):
                list_log2, kept, alt, retry = self.sent[set_seen]
                _, _, survivors, _, gap = reference(kept, alt, 1 << list_log2, retry)
                got = unpack_list(int(dut.set_child.value))
                ranks = [(int(dut.set_rank.value) >> (3 * k)) & 7 for k in range(L_MAX)]
                assert sorted(ranks) == list(range(L_MAX)), f"list {set_seen}: ranks {ranks}"
                got_valid = [(c, r) for c, r in zip(got, ranks) if c[0]]
                assert sorted(c for c, _ in got_valid) == sorted(survivors), \
                    f"list {set_seen}: set {got} != {survivors}"
                for child, rank in got_valid:
                    assert survivors[rank] == child, f"list {set_seen}: rank {rank} of {child}"
                cand = int(dut.set_cand.value)
                assert cand == (gap is not None), f"list {set_seen}: candidate {cand}, expected gap {gap}"
                assert not cand or int(dut.set_gap.value) == gap, \
                    f"list {set_seen}: gap {int(dut.set_gap.value)} != {gap}"
                set_seen += 1
            if int(dut.out_valid.value):
                list_log2, kept, alt, retry = self.sent[out_seen]
                _, _, _, want, _ = reference(kept, alt, 1 << list_log2, retry)
                got = unpack_list(int(dut.out_child.value))
                assert got == want, f"list {out_seen} at L={1 << list_log2} retry {retry}: {got} != {want}"
                out_seen += 1
        self.checked = out_seen


@cocotb.test()
async def list_sel_random(dut):
    seed = int(os.environ.get("LIST_SEL_SEED", "7"))
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_retry.value = 0
    dut.list_log2.value = 0
    dut.in_kept.value = 0
    dut.in_alt.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)

    stimuli = []
    for index in range(4000):
        list_log2 = index % 4 if index < 400 else rng.randint(0, 3)
        kept, alt = realistic(rng, list_log2) if rng.random() < 0.7 else holes(rng, list_log2)
        rng.shuffle(kept)
        rng.shuffle(alt)
        # a retry step has at least L valid children, the first attempt's candidate
        valid = sum(c[0] for c in kept + alt)
        retry = valid >= (1 << list_log2) and rng.random() < 0.4
        stimuli.append((list_log2, kept, alt, retry))

    bench = Bench(dut)
    checker = cocotb.start_soon(bench.check(len(stimuli)))
    await bench.drive(stimuli)
    await checker
    dut._log.info(f"{bench.checked} lists checked at one list a cycle")


def test_list_sel():
    from cocotb_tools.runner import get_results

    import build

    sources = [
        ROOT / "rtl" / "lmt_pkg.sv",
        ROOT / "rtl" / "lmt_child_sort.sv",
        ROOT / "rtl" / "lmt_survivor_sel.sv",
        ROOT / "rtl" / "chk" / "lmt_child_sort_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_survivor_sel_chk.sv",
        HERE / "lmt_list_sel_harness.sv",
    ]
    build_dir = ROOT / "build" / "unit_list_sel"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_list_sel_harness",
        sources,
        build_args=build.UNIT_ARGS + ["-Wall", str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="lmt_list_sel_harness",
        test_module="test_list_sel",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        plusargs=build.init_plusargs("list_sel"),
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} list selection tests failed"
