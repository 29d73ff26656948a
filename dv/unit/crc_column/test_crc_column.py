"""CRC unit syndromes against the model: the running column of the uplink build and a table smoke case."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# LMT_RTL_ROOT points the build at a copy of the tree, for example a mutant
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "rate_recovery"))

import lmt_structs as fields  # noqa: E402
from lmt_model import construct, crc  # noqa: E402

L_MAX = 8
SLOT_ORDER = [0, 4, 2, 6, 1, 5, 3, 7]
LEAF_MAX = 32
CRC_MAX = 24
PM_MAX = 1023
POS_MAX = 1023
RES_OK, RES_FAIL = 0, 1
CRC_CODE = {6: 0, 11: 1, 24: 2}
# uplink payload sizes by CRC, as the uplink front end accepts them
UL_A = {6: range(12, 20), 11: range(20, 1013)}

DEC = [
    ("slot_valid", L_MAX), ("src_slot", 3 * L_MAX), ("bits", LEAF_MAX * L_MAX),
    ("info_mask", LEAF_MAX), ("first_info", 10), ("first_bit", 10), ("last", 1),
]
FINAL = [("status", 2), ("winner", 3), ("pm_gap", 10), ("cycles", 16), ("attempt", 4)]
COL_W = CRC_MAX + 1 + 5


def join(values, size):
    return sum(int(value) << (size * index) for index, value in enumerate(values))


def leaf_mask(rng, count):
    """count information positions among the 32 of a leaf: spread, packed low or packed high."""
    shape = rng.random()
    if shape < 0.2:
        return (1 << count) - 1
    if shape < 0.3:
        return ((1 << count) - 1) << (LEAF_MAX - count)
    return sum(1 << p for p in rng.sample(range(LEAF_MAX), count))


class Job:
    """Decisions of one job and what the model expects of them.

    truths holds the bits that each slot's path decides, by rank. With forks,
    slots join and leave at random and copy from random valid parents, and every
    slot but 0 decides its bits with random errors. Without forks every slot
    keeps its own path after the first decision. Every slot's syndrome is the
    model's: the XOR of the columns of its decided information bits, copied with
    the path. No decision runs past a rank in ends.
    """

    def __init__(self, seq, rng, k_size, length, columns, truths, init=0, mask=0, crc_ilv=0,
                 list_size=8, counts=(1, 8, 9, 31, 32), empty_rate=0.0, noise=0.1, forks=True, ends=()):
        self.seq = seq
        self.k_size = k_size
        self.length = length
        allowed = SLOT_ORDER[:list_size]
        every = sum(1 << slot for slot in allowed)
        syndromes = [init] * L_MAX
        # decided information bits of each slot's path, bit j for rank j
        paths = [0] * L_MAX
        valid = 1
        first = 0
        position = 0
        stops = sorted(set(ends) | {k_size})
        self.decisions = []
        self.expected = []
        # syndromes and paths after the last decision that ends at a rank
        self.at_rank = {}
        while first < k_size:
            stop = next(rank for rank in stops if rank > first)
            count = 0 if rng.random() < empty_rate else min(stop - first, rng.choice(counts))
            info_mask = leaf_mask(rng, count) if count else 0
            lanes = [p for p in range(LEAF_MAX) if info_mask >> p & 1]

            # slots join and leave, every valid slot has a valid parent
            new_valid = valid
            if not forks:
                new_valid = every
            elif list_size > 1 and rng.random() < 0.7:
                for slot in allowed[1:]:
                    if rng.random() < 0.4:
                        new_valid ^= 1 << slot
            parents = [s for s in range(L_MAX) if valid >> s & 1]
            src = [rng.randrange(L_MAX) for _ in range(L_MAX)]
            words = [rng.getrandbits(LEAF_MAX) for _ in range(L_MAX)]
            for slot in range(L_MAX):
                if not new_valid >> slot & 1:
                    continue
                if not forks:
                    src[slot] = slot if valid >> slot & 1 else 0
                else:
                    src[slot] = 0 if slot == 0 else rng.choice(parents)
                word = words[slot] & ~info_mask
                for offset, lane in enumerate(lanes):
                    bit = truths[slot][first + offset]
                    if forks and slot != 0 and rng.random() < noise:
                        bit ^= 1
                    word |= bit << lane
                words[slot] = word

            # model: copy from the parent, then add the columns of the decided ones
            current = [syndromes[src[slot]] for slot in range(L_MAX)]
            paths = [paths[src[slot]] for slot in range(L_MAX)]
            for slot in range(L_MAX):
                for offset, lane in enumerate(lanes):
                    if words[slot] >> lane & 1:
                        current[slot] ^= columns[first + offset]
                        paths[slot] |= 1 << (first + offset)
            syndromes = current

            position = min(POS_MAX, position + rng.randint(1, 40))
            self.decisions.append(fields.pack(DEC, {
                "slot_valid": new_valid, "src_slot": join(src, 3), "bits": join(words, LEAF_MAX),
                "info_mask": info_mask, "first_info": first, "first_bit": position,
                "last": int(first + count == k_size)}))
            self.expected.append((position, new_valid, list(syndromes)))
            valid = new_valid
            first += count
            self.at_rank[first] = (list(syndromes), list(paths))

        self.syndromes = syndromes
        self.slot_valid = valid

        # end of job and the final choice
        live = [s for s in range(L_MAX) if valid >> s & 1]
        order = list(live)
        rng.shuffle(order)
        self.list_pos = [0] * L_MAX
        for index, slot in enumerate(order):
            self.list_pos[slot] = index
        self.pm = [rng.choice([0, 0, 5, 17, rng.randrange(PM_MAX + 1), PM_MAX]) for _ in range(L_MAX)]
        self.cycles = rng.randrange(1 << 16)
        matches = [s for s in live if syndromes[s] == mask]
        if matches:
            winner = min(matches, key=lambda s: (self.pm[s], self.list_pos[s]))
            others = [self.pm[s] for s in live if s != winner]
            gap = PM_MAX if not others else max(0, min(others) - self.pm[winner])
            self.final = {"status": RES_OK, "winner": winner, "pm_gap": gap, "cycles": self.cycles, "attempt": 0}
        else:
            self.final = {"status": RES_FAIL, "winner": order[0], "pm_gap": 0, "cycles": self.cycles, "attempt": 0}
        self.prep = fields.pack(fields.PREP, {
            "job": {"id": seq % 16, "tag": seq % 256, "k": k_size, "crc": CRC_CODE[length],
                    "crc_ilv": crc_ilv, "list_log2": list_size.bit_length() - 1},
            "code": {"crc_init": init, "crc_mask": mask, "a_len": k_size - length},
            "tbl_half": seq % 2, "msg_half": seq % 2})


def uplink_codeword(rng, k_size, length, flip=None):
    """Payload and CRC bits in CRC order, which is the decoding order on the uplink."""
    payload = [rng.randrange(2) for _ in range(k_size - length)]
    parity = crc.crc_bits([payload], length)[0]
    codeword = payload + [int(bit) for bit in parity]
    if flip is not None:
        codeword[flip] ^= 1
    return codeword


def check_model_zero(job, slot, k_size, flipped):
    """The model's syndrome of a path at rank K is zero exactly when the CRC register over the
    path's K bits is; with flipped given, exactly when the path is the codeword sent."""
    syndromes, paths = job.at_rank[k_size]
    bits = [paths[slot] >> j & 1 for j in range(k_size)]
    zero = syndromes[slot] == 0
    assert zero == (crc.crc_register(bits, job.length) == 0), \
        f"K={k_size} slot {slot}: model syndrome {syndromes[slot]:#x} disagrees with the CRC register"
    if flipped is not None:
        assert zero != flipped, f"K={k_size} slot {slot}: model syndrome {syndromes[slot]:#x}, flipped {flipped}"


def uplink_job(seq, rng, a_size, length, flip=None, **options):
    """An uplink job: the codeword sent (one bit flipped in some jobs) on slot 0, with random
    errors on the other slots."""
    k_size = a_size + length
    codeword = uplink_codeword(rng, k_size, length, flip)
    job = Job(seq, rng, k_size, length, crc.inverse_columns(k_size, length), [codeword] * L_MAX, **options)
    for slot in range(L_MAX):
        if job.slot_valid >> slot & 1:
            check_model_zero(job, slot, k_size, (flip is not None) if slot == 0 else None)
    return job


def uplink_sweep_job(seq, rng, k_sizes, length, counts):
    """Up to eight uplink K in one job: slot s decides a codeword of K = k_sizes[s], one bit
    flipped in some, and random bits after it. A decision ends at every K, so the trace shows
    each slot's syndrome at its own K."""
    k_size = max(k_sizes)
    truths, flipped = [], []
    for slot in range(L_MAX):
        if slot < len(k_sizes):
            flip = rng.randrange(k_sizes[slot]) if rng.random() < 0.15 else None
            tail = [rng.randrange(2) for _ in range(k_size - k_sizes[slot])]
            truths.append(uplink_codeword(rng, k_sizes[slot], length, flip) + tail)
            flipped.append(flip is not None)
        else:
            truths.append([rng.randrange(2) for _ in range(k_size)])
    job = Job(seq, rng, k_size, length, crc.inverse_columns(k_size, length), truths, counts=counts,
              forks=False, ends=k_sizes)
    for slot, size in enumerate(k_sizes):
        check_model_zero(job, slot, size, flipped[slot])
    job.zeros = flipped.count(False)
    return job


def downlink_job(seq, rng, k_size, e_size, **options):
    """A downlink job with its table of columns (check bits included) from code construction."""
    code = construct.build("dl", k_size, e_size)
    rnti = rng.randrange(1, 1 << 16)
    mask = construct.rnti_mask(rnti, 24)
    payload = [rng.randrange(2) for _ in range(code.a_size)]
    parity = crc.crc_bits([payload], 24, prefix_ones=24)[0] ^ crc.int_to_bits(mask, 24)
    codeword = payload + [int(bit) for bit in parity]
    truth = [codeword[index] for index in code.crc_order]
    columns = [int(column) for column in code.columns]
    job = Job(seq, rng, k_size, 24, columns, [truth] * L_MAX, init=int(code.init_syndrome), mask=mask,
              crc_ilv=1, **options)
    job.table = []
    for index, column in enumerate(columns):
        final = int(code.final_mask[index])
        single = final != 0 and final & (final - 1) == 0
        job.table.append(column << 6 | int(single) << 5 | (final.bit_length() - 1 if single else 0))
    return job


class Bench:
    def __init__(self, dut, rng, jobs, dec_rate=0.9, ready_rate=0.8, serial=False):
        self.dut = dut
        self.rng = rng
        self.jobs = deque(jobs)
        self.total = len(jobs)
        self.dec_rate = dec_rate
        self.ready_rate = ready_rate
        self.serial = serial
        self.traces = deque()
        self.finals = deque()
        self.started = 0
        self.done = 0
        self.checked = 0
        self.errors = []
        self.cycle = 0
        unit = dut.u_crc_unit
        self.trace = {name: getattr(unit, f"trace_{name}")
                      for name in ("valid", "first_bit", "slot_valid", "syndrome", "failed")}

    def check_trace(self):
        if not self.traces:
            self.errors.append(f"cycle {self.cycle}: trace with no decision")
            return
        seq, index, (first_bit, slot_valid, syndromes) = self.traces.popleft()
        trace = self.trace
        got_first = int(trace["first_bit"].value)
        got_valid = int(trace["slot_valid"].value)
        got = fields.lanes(int(trace["syndrome"].value), L_MAX, CRC_MAX)
        failed = int(trace["failed"].value)
        where = f"cycle {self.cycle}, job {seq} decision {index}"
        if (got_first, got_valid) != (first_bit, slot_valid):
            self.errors.append(f"{where}: first bit, slot valid {got_first}, {got_valid:#04x}, "
                               f"expected {first_bit}, {slot_valid:#04x}")
        for slot in range(L_MAX):
            if slot_valid >> slot & 1 and got[slot] != syndromes[slot]:
                self.errors.append(f"{where}: slot {slot} syndrome {got[slot]:#08x}, "
                                   f"expected {syndromes[slot]:#08x}")
        if failed:
            self.errors.append(f"{where}: failed marks {failed:#04x} without early termination")
        self.checked += 1

    def check_final(self):
        dut = self.dut
        job = self.finals.popleft()
        final = fields.unpack(FINAL, int(dut.crc_rw_final.value))
        if final != job.final:
            self.errors.append(f"job {job.seq} (K={job.k_size}): final {final}, expected {job.final}")
        if int(dut.crc_rw_prep.value) != job.prep:
            self.errors.append(f"job {job.seq}: prep token changed")
        self.done += 1

    async def load_table(self, job):
        """Writes the job's columns into the harness table before its start (CRC_ILV)."""
        dut = self.dut
        for rank, entry in enumerate(job.table):
            await FallingEdge(dut.clk)
            dut.tb_cols_wr_en.value = 1
            dut.tb_cols_wr_addr.value = rank
            dut.tb_cols_wr_col.value = entry
        await FallingEdge(dut.clk)
        dut.tb_cols_wr_en.value = 0

    async def run(self, crc_ilv, max_cycles):
        dut = self.dut
        rng = self.rng
        phase, job, index, wait = "next", None, 0, 0
        holding = False
        while self.done < self.total:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.seq_crc_start.value = 0
            dut.seq_crc_end.value = 0
            dut.pm_crc_dec_valid.value = 0
            if phase == "next" and self.jobs:
                # The result queue holds two jobs, so at most one finished job waits
                # when another starts. A serial job starts only on an idle unit.
                limit = 0 if self.serial else 1
                if self.started - self.done <= limit:
                    job = self.jobs.popleft()
                    if crc_ilv:
                        await self.load_table(job)
                    dut.seq_crc_start.value = 1
                    dut.seq_crc_prep.value = job.prep
                    self.started += 1
                    self.finals.append(job)
                    phase, index = "decs", 0
            elif phase == "decs":
                if index == len(job.decisions):
                    phase, wait = "end", rng.randint(1, 3)
                elif holding or rng.random() < self.dec_rate:
                    dut.pm_crc_dec_valid.value = 1
                    if not holding:
                        dut.pm_crc_dec.value = job.decisions[index]
                        if not crc_ilv:
                            dut.tb_cols_noise.value = rng.getrandbits(8 * COL_W)
                    holding = True
            elif phase == "end":
                wait -= 1
                if wait <= 0:
                    dut.seq_crc_end.value = 1
                    dut.seq_crc_cycles.value = job.cycles
                    dut.pm_crc_slot_valid.value = job.slot_valid
                    dut.pm_crc_pm.value = join(job.pm, 10)
                    dut.pm_crc_list_pos.value = join(job.list_pos, 3)
                    phase = "next"
            ready = rng.random() < self.ready_rate
            dut.rw_crc_final_ready.value = int(ready)

            await ReadOnly()
            if holding and int(dut.crc_pm_dec_ready.value):
                self.traces.append((job.seq, index, job.expected[index]))
                holding = False
                index += 1
            if int(self.trace["valid"].value):
                self.check_trace()
            if ready and int(dut.crc_rw_final_valid.value):
                self.check_final()
            if crc_ilv == 0 and int(dut.crc_cols_rd_en.value):
                self.errors.append(f"cycle {self.cycle}: column table read without CRC_ILV")
            if int(dut.crc_seq_abort.value):
                self.errors.append(f"cycle {self.cycle}: abort without early termination")
            assert not self.errors, "\n".join(self.errors[:8])
            assert self.cycle < max_cycles, f"{self.done} of {self.total} jobs after {self.cycle} cycles"
        assert not self.traces, f"{len(self.traces)} decisions without a trace"
        dut._log.info(f"{self.total} jobs, {self.checked} decisions checked in {self.cycle} cycles")


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("seq_crc_start", "seq_crc_end", "pm_crc_dec_valid", "rw_crc_final_ready", "seq_crc_prep",
                 "pm_crc_dec", "seq_crc_cycles", "pm_crc_slot_valid", "pm_crc_pm", "pm_crc_list_pos",
                 "tb_cols_wr_en", "tb_cols_wr_addr", "tb_cols_wr_col", "tb_cols_noise"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


@cocotb.test()
async def crc6_every_k(dut):
    """CRC-6 at every uplink K (A = 12 to 19), four jobs each, leaves of 1 to 25 bits, L = 1 to 8."""
    await start(dut)
    rng = random.Random(61)
    jobs = []
    for a_size in UL_A[6]:
        for list_size in (1, 2, 4, 8):
            flip = rng.randrange(a_size + 6) if rng.random() < 0.3 else None
            jobs.append(uplink_job(len(jobs), rng, a_size, 6, list_size=list_size, flip=flip,
                                   counts=(1, 2, 3, 7, 8, 9, 16, 25), empty_rate=0.05))
    await Bench(dut, rng, jobs).run(0, 20_000)
    statuses = [job.final["status"] for job in jobs]
    assert statuses.count(RES_OK) and statuses.count(RES_FAIL), "a status was not covered"


@cocotb.test()
async def crc11_every_k(dut):
    """CRC-11 at every uplink K (A = 20 to 1012), eight K a job on eight slots, mostly 32-bit leaves."""
    await start(dut)
    rng = random.Random(62)
    k_sizes = [a_size + 11 for a_size in UL_A[11]]
    jobs = [uplink_sweep_job(seq, rng, k_sizes[first : first + L_MAX], 11, (32, 32, 32, 31, 24, 9, 8, 1))
            for seq, first in enumerate(range(0, len(k_sizes), L_MAX))]
    await Bench(dut, rng, jobs, dec_rate=0.95, ready_rate=0.9).run(0, 100_000)
    zeros = sum(job.zeros for job in jobs)
    statuses = [job.final["status"] for job in jobs]
    dut._log.info(f"{len(k_sizes)} K, {zeros} of them decided as codewords, final ok/fail: "
                  f"{statuses.count(RES_OK)}/{statuses.count(RES_FAIL)}")
    assert statuses.count(RES_OK) and statuses.count(RES_FAIL), "a status was not covered"


@cocotb.test()
async def crc11_leaf_patterns(dut):
    """A handful of K with many decisions: every leaf size from 1 to 32 bits, decisions without
    information bits, slots joining and leaving at L = 8, jobs back to back and one at a time."""
    await start(dut)
    rng = random.Random(63)
    jobs = []
    for a_size in (20, 21, 22, 28, 29, 53, 100, 245, 501, 1001, 1012):
        for _ in range(2):
            flip = rng.randrange(a_size + 11) if rng.random() < 0.3 else None
            jobs.append(uplink_job(len(jobs), rng, a_size, 11, list_size=8, flip=flip,
                                   counts=tuple(range(1, 33)), empty_rate=0.1, noise=0.2))
    await Bench(dut, rng, jobs, dec_rate=0.7, ready_rate=0.5).run(0, 100_000)
    serial = [uplink_job(seq, rng, a_size, 11, list_size=8, counts=(1, 8, 9, 31, 32))
              for seq, a_size in enumerate((20, 117, 1012))]
    await Bench(dut, rng, serial, dec_rate=1.0, ready_rate=1.0, serial=True).run(0, 10_000)


@cocotb.test()
async def crc24_running_column(dut):
    """CRC-24 with the running column, which no uplink job uses but the unit supports."""
    await start(dut)
    rng = random.Random(65)
    jobs = [uplink_job(seq, rng, k_size - 24, 24, list_size=8, flip=rng.choice([None, 3]),
                       counts=tuple(range(1, 33)), empty_rate=0.05)
            for seq, k_size in enumerate((25, 40, 64, 164, 164, 300, 1023))]
    await Bench(dut, rng, jobs).run(0, 10_000)


@cocotb.test()
async def table_smoke(dut):
    """CRC_ILV = 1: downlink columns, check bits and initial syndrome from a table in the harness."""
    await start(dut)
    rng = random.Random(64)
    jobs = [downlink_job(seq, rng, k_size, e_size, list_size=list_size, counts=(1, 8, 9, 31, 32))
            for seq, (k_size, e_size, list_size) in enumerate(
                [(64, 216, 8), (164, 432, 4), (40, 108, 1), (164, 432, 8)])]
    await Bench(dut, rng, jobs, serial=True).run(1, 10_000)
    assert all(job.final["status"] == RES_OK for job in jobs), "the transmitted path did not match"


CASES = [("crc6_every_k", 0), ("crc11_every_k", 0), ("crc11_leaf_patterns", 0), ("crc24_running_column", 0),
         ("table_smoke", 1)]


@pytest.mark.parametrize("case,crc_ilv", CASES)
def test_crc_column(case, crc_ilv):
    import build

    rtl = RTL_ROOT / "rtl"
    sources = [rtl / "lmt_pkg.sv", rtl / "gen" / "lmt_tables_pkg.sv", rtl / "lmt_fifo.sv", rtl / "lmt_crc_min_tree.sv",
               rtl / "lmt_crc_unit.sv", rtl / "chk" / "lmt_fifo_chk.sv", rtl / "chk" / "lmt_crc_unit_chk.sv",
               HERE / "lmt_crc_column_harness.sv"]
    missing = [str(source) for source in sources if not source.is_file()]
    assert not missing, f"sources missing: {missing}"
    runner = build.build_unit("lmt_crc_column_harness", sources, parameters={"CRC_ILV": crc_ilv},
                              build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)],
                              timescale=build.TIMESCALE)
    python_path = os.pathsep.join([str(HERE), str(ROOT / "dv" / "unit" / "rate_recovery")] +
                                  [str(path) for path in build.PYTHON_PATHS] + [os.environ.get("PYTHONPATH", "")])
    name = f"unit_crc_column/ilv{crc_ilv}" + ("" if RTL_ROOT == ROOT else "_copy")
    build.run(runner, "lmt_crc_column_harness", name, "test_crc_column", case,
              extra_env={"PYTHONPATH": python_path, "OPENBLAS_NUM_THREADS": "1"})
