"""Partial-sum unit testbench: leaf commits of every class and size, paths moving between slots, and
the left partial sums that every G step reads, against partial sums computed from each path's bits."""

import os
import random
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "rate_recovery"))

import lmt_structs as fields  # noqa: E402
from lmt_model import construct, encode  # noqa: E402

N_MAX = 1024
L_MAX = 8
LEAF_MAX = 32
PE_PER_GROUP = 8
SLOT_ORDER = [0, 4, 2, 6, 1, 5, 3, 7]
CLASSES = {construct.R0: 0, construct.BIT: 1, construct.REP: 2, construct.SPC: 3, construct.R1: 4}

DEC = [
    ("slot_valid", L_MAX), ("src_slot", 3 * L_MAX), ("bits", LEAF_MAX * L_MAX),
    ("info_mask", LEAF_MAX), ("first_info", 10), ("first_bit", 10), ("last", 1),
]


def join(values, size):
    return sum(int(value) << (size * index) for index, value in enumerate(values))


class Codeword:
    """Paths of one job: every slot holds its path's message bits so far."""

    def __init__(self, rng, link, k_size, e_size, list_size):
        self.code = construct.build(link, k_size, e_size)
        self.list_size = list_size
        self.schedule = self.code.schedule("special")
        self.rng = rng

    def run_plan(self):
        """Leaves in order, each with the slot map after it and every slot's message bits."""
        rng = self.rng
        code = self.code
        n_size = code.n_size
        paths = {0: np.zeros(n_size, dtype=np.uint8)}
        plan = []
        for index, (cls, first, size) in enumerate(self.schedule):
            frozen = code.frozen[first : first + size]
            src = list(range(L_MAX))
            if cls != construct.R0:
                # every slot in use after the leaf continues a random path of before it
                count = min(self.list_size, 2 * len(paths))
                after = SLOT_ORDER[: max(count, 1)]
                before = sorted(paths)
                moved = {}
                for slot in after:
                    src[slot] = rng.choice(before)
                    moved[slot] = paths[src[slot]].copy()
                paths = moved
            words = {}
            for slot, bits in paths.items():
                word = np.zeros(size, dtype=np.uint8)
                if cls != construct.R0:
                    word = np.array([0 if f else rng.randrange(2) for f in frozen], dtype=np.uint8)
                bits[first : first + size] = word
                words[slot] = word
            plan.append((cls, first, size, src, dict(words), {s: p.copy() for s, p in paths.items()},
                         index == len(self.schedule) - 1))
        return plan


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("seq_dp_start", "seq_dp_step_valid_s1", "seq_dp_step_g_s1", "pm_dp_commit_valid",
                 "pm_dp_commit_fork", "rw_psum_log_rd_en", "rw_psum_blk_rd_en", "rw_psum_msg_release",
                 "seq_dp_attempt"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def check_left(dut, plan_paths, first, n_log, errors, label):
    """The G step above the leaf at first reads the left sibling's partial sums of every slot."""
    if first == 0:
        return
    top = min((first & -first).bit_length() - 1, n_log - 1)
    width = 1 << top
    slots = sorted(plan_paths)
    chunks = max(1, width // PE_PER_GROUP)
    for chunk in range(chunks):
        await FallingEdge(dut.clk)
        dut.seq_dp_step_valid_s1.value = 1
        dut.seq_dp_step_g_s1.value = 1
        dut.seq_dp_step_stage_s1.value = top + 1
        groups = [slots[g % len(slots)] for g in range(L_MAX)]
        dut.seq_dp_grp_valid_s1.value = (1 << L_MAX) - 1
        dut.seq_dp_grp_slot_s1.value = join(groups, 3)
        dut.seq_dp_grp_chunk_s1.value = join([chunk] * L_MAX, 6)
        await ReadOnly()
        beta = int(dut.psum_pe_beta.value)
        for g, slot in enumerate(groups):
            left = encode.polar_transform(plan_paths[slot][first - width : first])
            for lane in range(PE_PER_GROUP):
                bit = chunk * PE_PER_GROUP + lane
                if bit >= width:
                    continue
                got = beta >> (g * PE_PER_GROUP + lane) & 1
                if got != left[bit]:
                    errors.append(f"{label}: G step above bit {first}, slot {slot}, left bit {bit}: "
                                  f"{got}, expected {left[bit]}")
                    return
    await FallingEdge(dut.clk)
    dut.seq_dp_step_valid_s1.value = 0
    dut.seq_dp_step_g_s1.value = 0


async def run_codeword(dut, word, label, half):
    code = word.code
    plan = word.run_plan()
    errors = []
    await FallingEdge(dut.clk)
    dut.seq_dp_prep.value = fields.pack(fields.PREP, {"code": {"n_log2": code.n_log}, "msg_half": half})
    dut.seq_dp_start.value = 1
    await FallingEdge(dut.clk)
    dut.seq_dp_start.value = 0
    paths_before = {0: np.zeros(code.n_size, dtype=np.uint8)}
    # An R0 leaf wider than the size field can carry goes in pieces of the largest size.
    largest = 1 << ((1 << len(dut.pm_dp_commit_size_log2)) - 1)
    pieces = []
    for cls, first, size, src, words, paths_after, last in plan:
        if cls == construct.R0 and size > largest:
            for offset in range(0, size, largest):
                piece = {slot: word[offset : offset + largest] for slot, word in words.items()}
                pieces.append((cls, first + offset, largest, src, piece, paths_after,
                               last and offset + largest == size))
        else:
            pieces.append((cls, first, size, src, words, paths_after, last))
    for cls, first, size, src, words, paths_after, last in pieces:
        await check_left(dut, paths_before, first, code.n_log, errors, label)
        if errors:
            break
        await FallingEdge(dut.clk)
        bits = [0] * L_MAX
        valid = 0
        for slot, leaf in words.items():
            bits[slot] = join(leaf, 1)
            valid |= 1 << slot
        info = join([0 if f else 1 for f in code.frozen[first : first + size]], 1) if cls != construct.R0 else 0
        dut.pm_dp_commit_valid.value = 1
        dut.pm_dp_commit_fork.value = int(cls != construct.R0)
        dut.pm_dp_commit_size_log2.value = size.bit_length() - 1
        dut.pm_dp_commit.value = fields.pack(DEC, {
            "slot_valid": valid, "src_slot": join(src, 3), "bits": join(bits, LEAF_MAX) if size <= LEAF_MAX else 0,
            "info_mask": info, "first_info": 0, "first_bit": first, "last": int(last)})
        await FallingEdge(dut.clk)
        dut.pm_dp_commit_valid.value = 0
        dut.pm_dp_commit_fork.value = 0
        paths_before = paths_after
    # hand the half back, as the result writer would
    await FallingEdge(dut.clk)
    dut.rw_psum_msg_release.value = 1
    dut.rw_psum_msg_release_half.value = half
    await FallingEdge(dut.clk)
    dut.rw_psum_msg_release.value = 0
    assert not errors, "\n".join(errors[:4])
    return sum(1 for item in plan if item[0] == construct.R0 and item[2] > LEAF_MAX)


@cocotb.test()
async def commits_and_left_sums(dut):
    """Special-leaf schedules at L = 1, 2, 4 and 8, R0 leaves up to 512 bits, random parent maps."""
    await start(dut)
    rng = random.Random(31)
    cases = [("ul", 120, 1600), ("ul", 512, 1060), ("ul", 370, 1600), ("ul", 40, 200), ("ul", 32, 32),
             ("ul", 31, 32), ("dl", 64, 432), ("dl", 140, 864), ("dl", 36, 48), ("ul", 18, 1000)]
    wide = 0
    half = 0
    for list_size in (1, 2, 4, 8):
        for link, k_size, e_size in cases:
            word = Codeword(rng, link, k_size, e_size, list_size)
            wide += await run_codeword(dut, word, f"L={list_size} {link} K={k_size} E={e_size}", half)
            half ^= 1
    dut._log.info(f"R0 leaves above 32 bits committed: {wide}")
    assert wide > 0, "no R0 leaf above 32 bits"


def test_psum():
    from cocotb_tools.runner import get_results

    import build

    sources = [
        ROOT / "rtl" / "lmt_pkg.sv",
        ROOT / "rtl" / "lmt_ram_1p.sv",
        ROOT / "rtl" / "lmt_psum_slot.sv",
        ROOT / "rtl" / "lmt_msg_rows.sv",
        ROOT / "rtl" / "lmt_psum_ptr.sv",
        ROOT / "rtl" / "lmt_psum_log.sv",
        ROOT / "rtl" / "lmt_psum.sv",
        ROOT / "rtl" / "chk" / "lmt_psum_chk.sv",
    ]
    build_dir = ROOT / "build" / "unit_psum"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_psum",
        sources,
        parameters={"N_MAX": N_MAX},
        build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
    )
    python_path = os.pathsep.join([str(HERE), str(ROOT / "dv" / "model"),
                                   str(ROOT / "dv" / "unit" / "rate_recovery"),
                                   os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        hdl_toplevel="lmt_psum",
        test_module="test_psum",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        plusargs=build.init_plusargs("psum"),
        extra_env={"PYTHONPATH": python_path},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} partial-sum tests failed"
