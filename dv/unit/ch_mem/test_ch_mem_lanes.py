"""Channel memory unit testbench at 8 and 16 write lanes, driving the write port directly."""

import os
import random
import sys
from pathlib import Path

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (ROOT / "dv" / "model", ROOT / "dv" / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from lmt_model import tables  # noqa: E402

# LMT_RTL_ROOT points the build at a copy of the tree, as for the core testbench
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))
N_MAX = int(os.environ.get("LMT_N_MAX", "1024"))
WR_LANES = int(os.environ.get("LMT_WR_LANES", "8"))
ROW_LLRS = 64
ROWS = max(1, N_MAX // ROW_LLRS)
LLR_W = 8
POS_W = 10
LLR_MAX = 127
HALVES = 2
# a position comes back to its half no earlier than this many cycles later
SPACING = 4
# inputs change this long after the rising edge, and each probe waits this long
DRIVE_NS = 1
PROBE_PS = 100


def pack(values, size):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << size) - 1)) << (lane * size)
    return word


def unpack(word, count, size):
    out = []
    for lane in range(count):
        value = (word >> (lane * size)) & ((1 << size) - 1)
        if value >> (size - 1):
            value -= 1 << size
        out.append(value)
    return out


def saturate(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


class Write:
    """One cycle of the write port: lane -> (position, LLR) for the enabled lanes."""

    def __init__(self, half, accumulate, lanes):
        self.half = half
        self.accumulate = accumulate
        self.lanes = dict(lanes)

    def rows(self):
        return {position // ROW_LLRS for position, _ in self.lanes.values()}


class LaneBench:
    """Drives lmt_ch_mem one cycle at a time and keeps the stored values of every written position.

    The model is updated when a write is presented. A read is only issued for
    a half with no write presented or in flight, as the bound checker demands,
    so every legal read must already see every earlier write.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.store = [[None] * N_MAX for _ in range(HALVES)]
        # writes of the last cycles, newest first: (half, positions)
        self.history = []
        self.cycle = 0
        self.errors = []
        self.rows_compared = 0
        self.two_row_writes = 0
        self.full_writes = 0
        self.saturated = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_port()
        dut.dp_ch_rd_valid.value = 0
        dut.dp_ch_rd_half.value = 0
        dut.dp_ch_rd_row_a.value = 0
        dut.dp_ch_rd_row_b.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(DRIVE_NS, unit="ns")

    def idle_port(self):
        dut = self.dut
        dut.rr_ch_wr_en.value = 0
        dut.rr_ch_wr_half.value = self.rng.randrange(2)
        dut.rr_ch_wr_acc.value = self.rng.randrange(2)
        dut.rr_ch_wr_addr.value = self.rng.getrandbits(WR_LANES * POS_W)
        dut.rr_ch_wr_llr.value = self.rng.getrandbits(WR_LANES * LLR_W)

    def recent(self, half):
        """Positions of the half written in the last SPACING - 1 cycles."""
        out = set()
        for written_half, positions in self.history[: SPACING - 1]:
            if written_half == half:
                out |= positions
        return out

    def readable(self, half, write):
        """A half may be read with no write to it presented now or in the cycle before."""
        if write is not None and write.half == half:
            return False
        return not (self.history and self.history[0][0] == half)

    def present(self, write):
        """Drives the port for this cycle and updates the model. Disabled lanes carry random values."""
        dut = self.dut
        if write is None:
            self.idle_port()
            self.history.insert(0, (None, set()))
            del self.history[SPACING:]
            return
        addresses = [self.rng.randrange(1 << POS_W) for _ in range(WR_LANES)]
        llrs = [self.rng.randrange(-128, 128) for _ in range(WR_LANES)]
        enables = 0
        positions = set()
        for lane, (position, llr) in write.lanes.items():
            assert 0 <= lane < WR_LANES and 0 <= position < N_MAX and -LLR_MAX <= llr <= LLR_MAX
            assert position not in positions, "two lanes of one write name one position"
            positions.add(position)
            enables |= 1 << lane
            addresses[lane] = position
            llrs[lane] = llr
            if write.accumulate:
                old = self.store[write.half][position]
                assert old is not None, "accumulating onto a position never written"
                total = old + llr
                if abs(total) > LLR_MAX:
                    self.saturated += 1
                self.store[write.half][position] = saturate(total)
            else:
                self.store[write.half][position] = llr
        assert len(write.rows()) <= 2, "a write names more than two rows"
        assert not positions & self.recent(write.half), "a position comes back too early"
        if len(write.rows()) == 2:
            self.two_row_writes += 1
        if len(write.lanes) == WR_LANES:
            self.full_writes += 1
        dut.rr_ch_wr_en.value = enables
        dut.rr_ch_wr_half.value = write.half
        dut.rr_ch_wr_acc.value = int(write.accumulate)
        dut.rr_ch_wr_addr.value = pack(addresses, POS_W)
        dut.rr_ch_wr_llr.value = pack(llrs, LLR_W)
        self.history.insert(0, (write.half, positions))
        del self.history[SPACING:]

    async def probe(self, half, row_a, row_b):
        dut = self.dut
        dut.dp_ch_rd_valid.value = 1
        dut.dp_ch_rd_half.value = half
        dut.dp_ch_rd_row_a.value = row_a
        dut.dp_ch_rd_row_b.value = row_b
        await Timer(PROBE_PS, unit="ps")
        for row, signal in ((row_a, dut.ch_dp_row_a), (row_b, dut.ch_dp_row_b)):
            self.compare(half, row, unpack(int(signal.value), ROW_LLRS, LLR_W))

    def compare(self, half, row, values):
        self.rows_compared += 1
        for column, observed in enumerate(values):
            position = row * ROW_LLRS + column
            expected = self.store[half][position]
            if expected is not None and observed != expected:
                self.errors.append(f"cycle {self.cycle}: half {half} position {position} "
                                   f"expected {expected} observed {observed}")
                return

    async def step(self, write=None, reads=()):
        """One cycle: the write (or none), then probes of (half, row_a, row_b) or ("all", half) for every row."""
        dut = self.dut
        busy_expected = self.history and self.history[0][0] is not None
        if int(dut.ch_rr_wr_busy.value) != int(bool(busy_expected)):
            self.errors.append(f"cycle {self.cycle}: ch_rr_wr_busy {int(dut.ch_rr_wr_busy.value)}, "
                               f"expected {int(bool(busy_expected))}")
        for read in reads:
            half = read[1] if read[0] == "all" else read[0]
            assert self.readable(half, write), f"cycle {self.cycle}: the bench reads half {half} under a write"
        self.present(write)
        for read in reads:
            if read[0] == "all":
                for first in range(0, ROWS, 2):
                    await self.probe(read[1], first, min(first + 1, ROWS - 1))
            else:
                await self.probe(*read)
        if not reads:
            dut.dp_ch_rd_valid.value = 0
        await RisingEdge(dut.clk)
        await Timer(DRIVE_NS, unit="ns")
        dut.dp_ch_rd_valid.value = 0
        self.cycle += 1
        assert len(self.errors) < 20, "\n".join(self.errors)

    async def settle(self, halves=(0, 1)):
        """Two idle cycles, then every row of the halves is read back."""
        await self.step()
        await self.step()
        for half in halves:
            await self.step(reads=[("all", half)])

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])
        self.dut._log.info(f"{self.cycle} cycles, {self.rows_compared} rows compared, "
                           f"{self.two_row_writes} two-row writes, {self.full_writes} writes on all lanes, "
                           f"{self.saturated} saturated sums")

    # write builders
    def lane_order(self, count):
        return self.rng.sample(range(WR_LANES), count)

    def spread(self, half, accumulate, positions, llr=None):
        """A write of the positions on random lanes, with random LLRs unless given."""
        lanes = self.lane_order(len(positions))
        values = {}
        for lane, position in zip(lanes, positions):
            value = llr(position) if llr else self.rng.randint(-LLR_MAX, LLR_MAX)
            values[lane] = (position, value)
        return Write(half, accumulate, values)

    def two_rows(self, half, count):
        """count distinct positions, none recent, in two random rows (one for a single lane or a one-row half)."""
        blocked = self.recent(half)
        rows = self.rng.sample(range(ROWS), min(2, ROWS, count))
        pool = [row * ROW_LLRS + column for row in rows for column in range(ROW_LLRS)
                if row * ROW_LLRS + column not in blocked]
        while True:
            positions = self.rng.sample(pool, count)
            if {position // ROW_LLRS for position in positions} == set(rows):
                return positions

    async def fill(self, halves=(0, 1), value=None):
        """Stores every position of the halves, two rows' worth of lanes a cycle."""
        for half in halves:
            for base in range(0, N_MAX, WR_LANES):
                positions = list(range(base, base + WR_LANES))
                await self.step(self.spread(half, False, positions, value))


async def start(dut, seed):
    assert len(dut.rr_ch_wr_en) == WR_LANES, f"the build has {len(dut.rr_ch_wr_en)} write lanes, not {WR_LANES}"
    assert len(dut.ch_dp_row_a) == ROW_LLRS * LLR_W, "decoder row is not 64 LLRs"
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = LaneBench(dut, random.Random(seed * 100 + WR_LANES))
    await bench.reset()
    return bench


# cases
@cocotb.test()
async def two_row_writes(dut):
    """Writes that span two rows with lanes of both rows in random order, stores and combining writes."""
    bench = await start(dut, 31)
    await bench.fill()
    for _ in range(600):
        half = bench.rng.randrange(2)
        count = bench.rng.randint(2, WR_LANES)
        write = bench.spread(half, bench.rng.random() < 0.6, bench.two_rows(half, count))
        other = 1 - half
        reads = []
        if bench.readable(other, write) and bench.rng.random() < 0.5:
            reads = [(other, bench.rng.randrange(ROWS), bench.rng.randrange(ROWS))]
        await bench.step(write, reads)
    await bench.settle()
    bench.finish()
    if ROWS > 1:
        assert bench.two_row_writes > 500


@cocotb.test()
async def first_lane_in_second_row(dut):
    """The first enabled lane is in the higher row, and the lanes alternate between the rows."""
    bench = await start(dut, 32)
    await bench.fill()
    for index in range(200):
        half = bench.rng.randrange(2)
        rows = sorted(bench.rng.sample(range(ROWS), min(2, ROWS)), reverse=True)
        columns = bench.rng.sample(range(ROW_LLRS), WR_LANES)
        blocked = bench.recent(half)
        lanes = {}
        for lane in range(WR_LANES):
            position = rows[lane % len(rows)] * ROW_LLRS + columns[lane]
            if position not in blocked and (lane == 0 or bench.rng.random() < 0.9):
                lanes[lane] = (position, bench.rng.randint(-LLR_MAX, LLR_MAX))
        await bench.step(Write(half, index % 3 == 0, lanes) if lanes else None)
    await bench.settle()
    bench.finish()


def sweep_groups():
    """Every position once, in groups of one write: half the lanes in row r and half in row r + ROWS / 2."""
    if ROWS == 1:
        return [list(range(base, base + WR_LANES)) for base in range(0, ROW_LLRS, WR_LANES)]
    width = WR_LANES // 2
    groups = []
    for row in range(ROWS // 2):
        for column in range(0, ROW_LLRS, width):
            groups.append([low_row * ROW_LLRS + column + offset
                           for low_row in (row, row + ROWS // 2) for offset in range(width)])
    return groups


@cocotb.test()
async def accumulate_saturation(dut):
    """Combining writes on all lanes drive positions onto both rails and back, saturating after every addition."""
    bench = await start(dut, 33)
    await bench.fill(value=lambda position: 100 if position % 2 else -100)
    # odd positions take the step and even ones its negation
    for amount in [60, 60, 60, -127, -127, -127, -127, 90, 127, 127, -5, 5, -126, 1]:
        for half in (0, 1):
            for positions in sweep_groups():
                while set(positions) & bench.recent(half):
                    await bench.step()
                await bench.step(bench.spread(half, True, positions,
                                              lambda position: amount if position % 2 else -amount))
        await bench.settle()
    bench.finish()
    assert bench.saturated >= 4 * N_MAX, f"only {bench.saturated} saturated sums"


@cocotb.test()
async def all_lanes(dut):
    """Every lane enabled: one row, two rows at every split, lanes in order and shuffled, stores and combining."""
    bench = await start(dut, 34)
    await bench.fill()
    splits = list(range(WR_LANES + 1)) if ROWS > 1 else [WR_LANES]
    for repeat in range(6):
        for split in splits:
            for half in (0, 1):
                blocked = bench.recent(half)
                rows = bench.rng.sample(range(ROWS), min(2, ROWS))
                while True:
                    positions = ([rows[0] * ROW_LLRS + column for column in bench.rng.sample(range(ROW_LLRS), split)]
                                 + [rows[-1] * ROW_LLRS + column
                                    for column in bench.rng.sample(range(ROW_LLRS), WR_LANES - split)])
                    if len(set(positions)) == WR_LANES and not set(positions) & blocked:
                        break
                if repeat % 2:
                    bench.rng.shuffle(positions)
                values = {lane: (position, bench.rng.randint(-LLR_MAX, LLR_MAX))
                          for lane, position in enumerate(positions)}
                await bench.step(Write(half, repeat > 0 and bench.rng.random() < 0.7, values))
        await bench.settle()
    bench.finish()
    assert bench.full_writes >= 6 * len(splits) * 2


@cocotb.test()
async def visible_after_two(dut):
    """Each half is read in the second cycle after its last write, with back-to-back writes to one half."""
    bench = await start(dut, 35)
    await bench.fill()
    # write half 0, then write 1, write 1 and read 0, write 0, write 0 and read 1, and so on
    pattern = [(0, None)] + [(1, None), (1, 0), (0, None), (0, 1)] * 100
    for half, read in pattern:
        count = bench.rng.randint(1, WR_LANES)
        write = bench.spread(half, bench.rng.random() < 0.5, bench.two_rows(half, count))
        await bench.step(write, [("all", read)] if read is not None else [])
    await bench.settle()
    bench.finish()


@cocotb.test()
async def subblock_walk(dut):
    """The lanes follow consecutive indices through the sub-block interleaver, as the row gather writes them.

    The walk runs down from E - 1 with E = 3N + 5, stores the first copy of
    every position and combines the later ones, and a group ends where the
    first copies end.
    """
    bench = await start(dut, 36)
    sizes = [n_size for n_size in (32, 64, 128, 256, 512, 1024) if n_size <= N_MAX]
    if WR_LANES > 8 and N_MAX >= 512:
        # sixteen lanes only gather for N of 512 and more, where a group stays within two rows
        sizes = [n_size for n_size in sizes if n_size >= 512]
    for job, n_size in enumerate(sizes):
        half = job % 2
        jmap = [int(value) for value in tables.subblock_map(n_size)]
        seen = set()
        index = 3 * n_size + 4
        while index >= 0:
            positions = [jmap[(index - offset) % n_size] for offset in range(min(WR_LANES, index + 1))]
            fresh = [position not in seen for position in positions]
            if not all(fresh) and any(fresh):
                positions = positions[: fresh.index(not fresh[0])]
            rows = {position // ROW_LLRS for position in positions}
            assert len(rows) <= 2, f"N={n_size}: the group at index {index} touches rows {sorted(rows)}"
            while set(positions) & bench.recent(half):
                await bench.step()
            lanes = {lane: (position, bench.rng.randint(-40, 40)) for lane, position in enumerate(positions)}
            await bench.step(Write(half, not fresh[0], lanes))
            seen |= set(positions)
            index -= len(positions)
        await bench.settle(halves=(half,))
    bench.finish()


@cocotb.test()
async def random_traffic(dut):
    """Random writes to both halves with decoder reads of the other half whenever the checker allows them."""
    bench = await start(dut, 37)
    await bench.fill()
    for _ in range(3000):
        write = None
        if bench.rng.random() < 0.85:
            half = bench.rng.randrange(2)
            count = bench.rng.choice([1, WR_LANES, bench.rng.randint(1, WR_LANES)])
            write = bench.spread(half, bench.rng.random() < 0.5, bench.two_rows(half, count))
        readable = [half for half in (0, 1) if bench.readable(half, write)]
        reads = []
        if readable and bench.rng.random() < 0.7:
            reads = [(bench.rng.choice(readable), bench.rng.randrange(ROWS), bench.rng.randrange(ROWS))]
        await bench.step(write, reads)
    await bench.settle()
    bench.finish()


CASES = ["two_row_writes", "first_lane_in_second_row", "accumulate_saturation", "all_lanes", "visible_after_two",
         "subblock_walk", "random_traffic"]


# pytest entry
def sources():
    rtl = RTL_ROOT / "rtl"
    return [rtl / "lmt_pkg.sv", rtl / "lmt_ch_pack.sv", rtl / "lmt_ch_slice.sv", rtl / "lmt_ch_mem.sv",
            rtl / "chk" / "lmt_ch_mem_chk.sv"]


@pytest.mark.parametrize("lanes", [8, 16])
@pytest.mark.parametrize("n_max", [1024, 64])
@pytest.mark.parametrize("case", CASES)
def test_ch_mem_lanes(case, n_max, lanes):
    import build

    missing = [str(source) for source in sources() if not source.is_file()]
    assert not missing, f"sources missing: {missing}"
    runner = build.build_unit("lmt_ch_mem", sources(), parameters={"N_MAX": n_max, "WR_LANES": lanes},
                              build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)], timescale=build.TIMESCALE)
    name = f"unit_ch_mem_lanes/n{n_max}_l{lanes}" + ("" if RTL_ROOT == ROOT else "_copy")
    python_path = os.pathsep.join([str(HERE)] + [str(path) for path in build.PYTHON_PATHS] +
                                  [os.environ.get("PYTHONPATH", "")])
    build.run(runner, "lmt_ch_mem", name, "test_ch_mem_lanes", case,
              extra_env={"PYTHONPATH": python_path, "LMT_N_MAX": str(n_max), "LMT_WR_LANES": str(lanes)})
