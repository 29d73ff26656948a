"""lmt_core_dispatch against a reference model of its dispatch, reuse and merge rules."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
for folder in (ROOT / "dv" / "tb",):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

CORES = int(os.environ.get("LMT_DISPATCH_CORES", "2"))
ROUTE_DEPTH = int(os.environ.get("LMT_DISPATCH_ROUTE_DEPTH", "12"))
RES_DATA_W = 64

# lmt_job_t and lmt_res_hdr_t, first field at the top
JOB = [("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("e", 14), ("llr_base", 13), ("crc", 2), ("crc_ilv", 1),
       ("rnti", 16), ("list_log2", 2), ("early_stop", 1), ("pm_gap_min", 10), ("bit_ilv", 1), ("share_llr", 1),
       ("flips", 4)]
HDR = [("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("a_len", 10), ("status", 2), ("pm_gap", 10), ("cycles", 16),
       ("attempt", 4)]
FLIPS_MAX = 8
JOB_W = sum(size for _, size in JOB)
HDR_W = sum(size for _, size in HDR)


def pack(fields, values):
    word = 0
    for name, size in fields:
        word = (word << size) | (values[name] & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def lane(word, index, size):
    return (word >> (index * size)) & ((1 << size) - 1)


class Token:
    def __init__(self, serial, fields):
        self.serial = serial
        self.fields = fields
        self.core = None
        self.share = None
        self.offered = None
        self.beats = []
        self.done = False

    @property
    def span(self):
        return (self.fields["llr_base"], self.fields["e"])


class CoreModel:
    """A core's intake and result writer: in-order results after a random latency."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.clear()

    def clear(self):
        self.jobs = []
        self.wait = 0
        self.beat = 0
        self.gap = False

    def capacity(self):
        return self.bench.capacity[self.index]

    def take(self, token):
        if not self.jobs:
            self.wait = self.bench.latency(token)
        self.jobs.append(token)

    def ready(self):
        forced = self.bench.job_ready_force[self.index]
        if forced is not None:
            return forced
        return int(len(self.jobs) < self.capacity() and self.bench.rng.random() < self.bench.job_ready_rate)

    def result(self):
        """Beat presented this cycle, or None."""
        if not self.jobs or self.wait > 0 or self.gap:
            return None
        token = self.jobs[0]
        return token, self.beat

    def advance(self, passed):
        # a presented beat stays until it passes, like any valid/ready source
        if self.result() is not None and not passed:
            return
        if passed:
            token = self.jobs[0]
            self.beat += 1
            if self.beat == len(token.beats):
                self.jobs.pop(0)
                self.beat = 0
                if self.jobs:
                    self.wait = self.bench.latency(self.jobs[0])
        elif self.wait > 0:
            self.wait -= 1
        self.gap = self.bench.rng.random() < self.bench.beat_gap_rate and bool(self.jobs) and self.wait == 0


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.serial = 0
        self.job_valid_rate = 0.6
        self.job_ready_rate = 0.7
        self.res_ready_rate = 0.7
        self.start_rate = 0.02
        self.beat_gap_rate = 0.1
        self.capacity = [self.rng.randint(1, 4) for _ in range(CORES)]
        self.latency_range = (0, 30)
        self.latency_override = {}
        self.beats_override = {}
        self.job_ready_force = [None] * CORES
        self.res_ready_force = None
        self.start_force = None
        self.directed = []
        self.job_source_random = True
        self.cores = [CoreModel(self, index) for index in range(CORES)]
        self.clear()
        self.max_outstanding = 0
        self.full_stalls = 0
        self.choices_checked = 0
        self.shares = 0
        self.starts_with_token = 0
        self.order_waits = 0
        self.accept_misses = 0

    def clear(self):
        self.fe_token = None
        self.accepted = []
        self.pending = [[] for _ in range(CORES)]
        self.offered = [None] * CORES
        self.last_span = [None] * CORES
        self.prev_ready = [0] * CORES
        self.prev_took = [0] * CORES
        self.free = [False] * CORES
        self.out_token = None
        self.out_beat = None
        self.out_hold = None
        for core in self.cores:
            core.clear()

    def latency(self, token):
        if token.serial in self.latency_override:
            return self.latency_override[token.serial]
        return self.rng.randint(*self.latency_range)

    # stimulus

    def new_token(self, span=None, **forced):
        rng = self.rng
        self.serial += 1
        if span is None:
            span = self.random_span()
        fields = {name: rng.getrandbits(size) for name, size in JOB}
        fields["crc"] = rng.randrange(3)
        # a front end never sends more retries than a core runs
        fields["flips"] = rng.randint(0, FLIPS_MAX)
        fields["id"] = self.serial % 16
        fields["rnti"] = self.serial & 0xFFFF
        fields["llr_base"], fields["e"] = span
        fields.update(forced)
        token = Token(self.serial, fields)
        count = self.beats_override.get(self.serial, rng.randint(1, 4))
        header = {name: rng.getrandbits(size) for name, size in HDR}
        header["id"] = fields["id"]
        header["attempt"] = rng.randint(0, fields["flips"])
        token.beats = [(pack(HDR, header), rng.getrandbits(RES_DATA_W), int(index == count - 1))
                       for index in range(count)]
        return token

    def random_span(self):
        rng = self.rng
        if not hasattr(self, "spans") or rng.random() < 0.05:
            base = rng.getrandbits(13)
            e = rng.getrandbits(14)
            # near misses share one of the two fields
            self.spans = [(base, e), (base, e ^ 1), (base ^ 8, e), (rng.getrandbits(13), rng.getrandbits(14))]
            self.span = self.spans[0]
        if rng.random() < 0.4:
            self.span = rng.choice(self.spans)
        return self.span

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.check_reset_outputs()
        await FallingEdge(dut.clk)
        self.clear()
        dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.fe_disp_search_start.value = 0
        dut.fe_disp_job_valid.value = 0
        dut.fe_disp_job.value = 0
        dut.core_disp_job_ready.value = 0
        dut.core_disp_res_valid.value = 0
        dut.core_disp_res_hdr.value = 0
        dut.core_disp_res_data.value = 0
        dut.core_disp_res_last.value = 0
        dut.fe_disp_res_ready.value = 0

    def check_reset_outputs(self):
        dut = self.dut
        assert int(dut.disp_core_job_valid.value) == 0, f"cycle {self.cycle}: core job valid high in reset"
        assert int(dut.disp_fe_res_valid.value) == 0, f"cycle {self.cycle}: merged result valid high in reset"

    # one clock cycle: drive at the falling edge, settle, check and update the model

    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1

        if self.fe_token is None:
            if self.directed:
                self.fe_token = self.directed.pop(0)
            elif self.job_source_random and rng.random() < self.job_valid_rate:
                self.fe_token = self.new_token()
        start = self.start_force if self.start_force is not None else int(rng.random() < self.start_rate)
        self.start_force = None
        job_ready = [core.ready() for core in self.cores]
        results = [core.result() for core in self.cores]
        res_ready = self.res_ready_force if self.res_ready_force is not None else int(
            rng.random() < self.res_ready_rate)

        dut.fe_disp_search_start.value = start
        dut.fe_disp_job_valid.value = int(self.fe_token is not None)
        if self.fe_token is not None:
            dut.fe_disp_job.value = pack(JOB, self.fe_token.fields)
        else:
            dut.fe_disp_job.value = rng.getrandbits(JOB_W)
        valid = hdr = data = last = 0
        for index, result in enumerate(results):
            if result is None:
                beat = (rng.getrandbits(HDR_W), rng.getrandbits(RES_DATA_W), rng.randrange(2))
            else:
                valid |= 1 << index
                beat = result[0].beats[result[1]]
            hdr |= beat[0] << (index * HDR_W)
            data |= beat[1] << (index * RES_DATA_W)
            last |= beat[2] << index
        dut.core_disp_res_valid.value = valid
        dut.core_disp_res_hdr.value = hdr
        dut.core_disp_res_data.value = data
        dut.core_disp_res_last.value = last
        dut.fe_disp_res_ready.value = res_ready

        # valid and data towards the cores must not follow their ready in the same cycle
        ready_word = sum(bit << index for index, bit in enumerate(job_ready))
        dut.core_disp_job_ready.value = ready_word ^ ((1 << CORES) - 1)
        await Timer(1, "ns")
        probe = (int(dut.disp_core_job_valid.value), int(dut.disp_core_job.value))
        dut.core_disp_job_ready.value = ready_word
        await Timer(1, "ns")
        await ReadOnly()
        seen = (int(dut.disp_core_job_valid.value), int(dut.disp_core_job.value))
        assert probe == seen, (f"cycle {self.cycle}: core job valid or data changed with the cores' ready "
                               f"in the same cycle (ready {ready_word ^ ((1 << CORES) - 1):b} gave valid "
                               f"{probe[0]:b}, ready {ready_word:b} gave valid {seen[0]:b})")

        self.check_cycle(start, job_ready, results, res_ready)

    def check_cycle(self, start, job_ready, results, res_ready):
        dut = self.dut
        cycle = self.cycle
        core_valid = int(dut.disp_core_job_valid.value)
        core_job = int(dut.disp_core_job.value)
        fe_ready = int(dut.disp_fe_job_ready.value)
        core_res_ready = int(dut.disp_core_res_ready.value)
        out_valid = int(dut.disp_fe_res_valid.value)
        out_beat = (int(dut.disp_fe_res_hdr.value), int(dut.disp_fe_res_data.value),
                    int(dut.disp_fe_res_last.value))

        # offers to the cores, rules 1 and 2
        for index in range(CORES):
            valid = (core_valid >> index) & 1
            fields = unpack(JOB, lane(core_job, index, JOB_W))
            if self.offered[index] is not None:
                token = self.offered[index]
                assert valid, f"cycle {cycle}: core {index} valid dropped before its ready (token {token.serial})"
                assert fields == token.offered, f"cycle {cycle}: core {index} token changed while stalled"
            elif valid:
                assert self.pending[index], (
                    f"cycle {cycle}: core {index} offered a token that the model did not send it "
                    f"(rnti {fields['rnti']:#x}, expected cores {[t.core for t in self.accepted if t.offered is None]})")
                token = self.pending[index].pop(0)
                want = dict(token.fields, share_llr=token.share)
                got_fields = dict(fields)
                assert got_fields == want, (
                    f"cycle {cycle}: core {index} offered {got_fields}, expected token {token.serial} {want}")
                token.offered = fields
                self.offered[index] = token
            if valid and job_ready[index]:
                self.cores[index].take(self.offered[index])
                self.offered[index] = None

        # merged results, rule 5
        waiting = [token for token in self.accepted if not token.done]
        head = waiting[0] if waiting else None
        for index in range(CORES):
            got = (core_res_ready >> index) & 1
            if head is not None and head.core == index:
                assert got == res_ready or head.offered is None, (f"cycle {cycle}: core {index} holds the next result "
                                          f"but its res_ready is {got}, fe ready {res_ready}")
            else:
                assert got == 0, f"cycle {cycle}: core {index} res_ready high while its result is not next"
                if results[index] is not None:
                    self.order_waits += 1
        if self.out_hold is not None:
            assert out_valid and out_beat == self.out_hold, f"cycle {cycle}: merged result changed while stalled"
        if out_valid:
            assert head is not None, f"cycle {cycle}: merged result with no token outstanding"
            core_result = results[head.core]
            assert core_result is not None and core_result[0] is head, (
                f"cycle {cycle}: merged valid while the core of token {head.serial} presents no beat of it")
            want = head.beats[core_result[1]]
            assert out_beat == want, (f"cycle {cycle}: merged beat {core_result[1]} of token {head.serial} "
                                      f"is {out_beat}, expected {want}")
        elif head is not None and head.offered is not None and results[head.core] is not None and \
                results[head.core][0] is head:
            assert False, f"cycle {cycle}: head result of token {head.serial} is presented but not passed"
        passed = [False] * CORES
        if out_valid and res_ready:
            passed[head.core] = True
            if out_beat[2]:
                head.done = True
            self.out_hold = None
        else:
            self.out_hold = out_beat if out_valid else None
        for index, core in enumerate(self.cores):
            core.advance(passed[index])

        # acceptance and choice, rules 3, 4 and 6
        outstanding = len(waiting)
        self.max_outstanding = max(self.max_outstanding, outstanding)
        free = [not ((core_valid >> index) & 1) and self.prev_ready[index] and not self.prev_took[index]
                for index in range(CORES)]
        self.free = free
        if start:
            self.last_span = [None] * CORES
        if outstanding >= ROUTE_DEPTH:
            assert not fe_ready, f"cycle {cycle}: job ready with {outstanding} tokens outstanding"
            if self.fe_token is not None and any(free):
                self.full_stalls += 1
        elif self.fe_token is not None and any(free) and not fe_ready:
            self.accept_misses += 1
        if self.fe_token is not None and fe_ready:
            token = self.fe_token
            assert any(free), (f"cycle {cycle}: token {token.serial} accepted with no core free "
                               f"(slots {core_valid:b}, ready last cycle {self.prev_ready})")
            if all(free) and CORES > 1:
                matches = [index for index in range(CORES) if self.last_span[index] == token.span]
                token.core = matches[0] if matches else 0
                self.choices_checked += 1
            else:
                token.core = free.index(True)
            token.share = int(self.last_span[token.core] == token.span)
            self.shares += token.share
            self.starts_with_token += start
            self.last_span[token.core] = token.span
            self.pending[token.core].append(token)
            self.accepted.append(token)
            self.fe_token = None
        self.prev_ready = list(job_ready)
        self.prev_took = [((core_valid >> index) & 1) and job_ready[index] for index in range(CORES)]
        self.accepted = [token for token in self.accepted if not token.done]
        self.completed = getattr(self, "completed", 0) + sum(1 for t in waiting if t.done)

    async def drain(self, limit=5000):
        for _ in range(limit):
            if not self.accepted and self.fe_token is None and not self.directed:
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: {len(self.accepted)} tokens never completed")


async def setup(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, seed)
    await bench.reset()
    await bench.step()
    bench.check_reset_outputs()
    return bench


async def random_run(dut, seed, tokens):
    bench = await setup(dut, seed)
    while bench.serial < tokens:
        if bench.cycle % 500 == 0:
            bench.capacity = [bench.rng.randint(1, 4) for _ in range(CORES)]
            bench.res_ready_rate = bench.rng.choice((0.3, 0.7, 1.0))
            bench.job_ready_rate = bench.rng.choice((0.4, 0.8, 1.0))
        await bench.step()
    bench.job_source_random = False
    await bench.drain()
    dut._log.info(f"{bench.completed} results in {bench.cycle} cycles, {bench.choices_checked} choices with "
                  f"both cores free, {bench.shares} shares, {bench.starts_with_token} starts with a token, "
                  f"{bench.order_waits} order waits, {bench.full_stalls} route-full stalls, "
                  f"largest outstanding {bench.max_outstanding}, {bench.accept_misses} cycles a free core "
                  f"and room did not accept")
    assert bench.completed == tokens
    return bench


@cocotb.test()
async def random_seed_1(dut):
    bench = await random_run(dut, 1, 3000)
    if CORES > 1:
        assert bench.choices_checked > 20 and bench.shares > 20 and bench.order_waits > 0


@cocotb.test()
async def random_seed_2(dut):
    await random_run(dut, 2, 2000)


async def send(bench, token, ready=None, start=0):
    """Waits until both cores are free (or as forced), then offers one token and returns it once offered."""
    bench.job_ready_force = list(ready) if ready is not None else [1] * CORES
    for _ in range(3):
        await bench.step()
    while [int(bool(free)) for free in bench.free] != bench.job_ready_force:
        await bench.step()
        assert bench.cycle < 100000
    bench.directed.append(token)
    if start:
        bench.start_force = 1
    while token.offered is None:
        await bench.step()
        assert bench.cycle < 100000
    return token


@cocotb.test()
async def directed_reuse(dut):
    bench = await setup(dut, 3)
    bench.job_source_random = False
    bench.start_rate = 0
    bench.res_ready_rate = 1.0
    bench.capacity = [8] * CORES
    span_a, span_b = (0x100, 432), (0x300, 216)
    await send(bench, bench.new_token(), start=1)
    await bench.drain()

    first = await send(bench, bench.new_token(span_a), ready=[0, 1] if CORES > 1 else None)
    assert (first.core, first.share) == (CORES - 1, 0), "only core 1 free: token goes to core 1 without reuse"
    same = await send(bench, bench.new_token(span_a))
    assert same.core == CORES - 1 and same.share == 1, "same span with both free goes to that core and reuses"
    new = await send(bench, bench.new_token(span_b))
    assert (new.core, new.share) == (0, 0), "new span with both free goes to core 0 without reuse"
    again = await send(bench, bench.new_token(span_b))
    assert (again.core, again.share) == (0, 1)
    near = await send(bench, bench.new_token((span_b[0], span_b[1] + 1)))
    assert (near.core, near.share) == (0, 0), "equal llr_base with another e is no reuse"
    await send(bench, bench.new_token(span_b))

    bench.start_force = 1
    await bench.step()
    cleared = await send(bench, bench.new_token(span_b))
    assert cleared.share == 0, "a search start between two same-span tokens clears reuse"
    starts = bench.starts_with_token
    together = await send(bench, bench.new_token(span_b), start=1)
    assert bench.starts_with_token == starts + 1, "the start did not fall in the accepting cycle"
    assert together.share == 0, "a start in the accepting cycle forgets before it records"
    after = await send(bench, bench.new_token(span_b))
    assert after.share == 1, "the token accepted with the start is recorded"
    await bench.drain()


@cocotb.test()
async def out_of_order_finish(dut):
    if CORES < 2:
        return
    bench = await setup(dut, 4)
    bench.job_source_random = False
    bench.start_rate = 0
    bench.res_ready_rate = 1.0
    bench.beat_gap_rate = 0
    bench.capacity = [4, 4]
    slow = bench.new_token((1, 100))
    fast = bench.new_token((2, 200))
    bench.latency_override = {slow.serial: 60, fast.serial: 0}
    slow.beats = [(slow.beats[0][0], index, int(index == 3)) for index in range(4)]
    fast.beats = [(fast.beats[0][0], 7, 1)]
    await send(bench, slow, ready=[1, 1])
    await send(bench, fast, ready=[0, 1])
    assert (slow.core, fast.core) == (0, 1)
    waits_before = bench.order_waits
    await bench.drain()
    assert bench.order_waits - waits_before > 30, "core 1's short result did not wait behind core 0's"


@cocotb.test()
async def route_fifo_full(dut):
    bench = await setup(dut, 5)
    bench.start_rate = 0
    bench.capacity = [ROUTE_DEPTH + 2] * CORES
    bench.latency_range = (0, 2)
    bench.job_valid_rate = 1.0
    bench.job_ready_rate = 1.0
    bench.res_ready_force = 0
    for _ in range(ROUTE_DEPTH * 4 + 20):
        await bench.step()
    assert bench.max_outstanding == ROUTE_DEPTH, f"largest outstanding {bench.max_outstanding}, not {ROUTE_DEPTH}"
    assert bench.full_stalls > 10
    bench.res_ready_force = None
    bench.job_source_random = False
    await bench.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await setup(dut, 6)
    for _ in range(400):
        await bench.step()
    # the reset falls on a cycle with tokens in flight
    for _ in range(2000):
        if bench.accepted:
            break
        await bench.step()
    assert bench.accepted, "no traffic in flight at the reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(1, "ns")
    bench.check_reset_outputs()
    await bench.reset()
    await bench.step()
    bench.check_reset_outputs()
    before = bench.serial
    while bench.serial < before + 300:
        await bench.step()
    bench.job_source_random = False
    await bench.drain()


def _run(testcase, cores=2):
    from cocotb_tools.runner import get_results

    import build

    names = ["lmt_pkg.sv", "lmt_fifo.sv", "lmt_core_dispatch.sv", "chk/lmt_core_dispatch_chk.sv"]
    sources = [ROOT / "rtl" / name for name in names]
    name = "unit_core_dispatch"
    build_dir = ROOT / "build" / name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_core_dispatch",
        sources,
        parameters={"CORES": cores, "ROUTE_DEPTH": ROUTE_DEPTH},
        build_args=build.UNIT_ARGS + [str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
    )
    log = f"{testcase}_{cores}"
    results = runner.test(
        hdl_toplevel="lmt_core_dispatch",
        test_module="test_core_dispatch",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        test_filter=rf"^test_core_dispatch\.{testcase}$",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
                   "LMT_DISPATCH_CORES": str(cores), "LMT_DISPATCH_ROUTE_DEPTH": str(ROUTE_DEPTH)},
        plusargs=build.init_plusargs(f"core_dispatch_{log}"),
        results_xml=str(build_dir / f"{log}.xml"),
        log_file=build_dir / f"{log}.log",
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase} at CORES = {cores} failed, log in build/{name}/{log}.log"


@pytest.mark.parametrize("testcase", ["random_seed_1", "random_seed_2", "directed_reuse", "out_of_order_finish",
                                      "route_fifo_full", "reset_in_traffic"])
def test_core_dispatch(testcase):
    _run(testcase)


@pytest.mark.parametrize("testcase", ["random_seed_1", "directed_reuse", "reset_in_traffic"])
def test_core_dispatch_one_core(testcase):
    _run(testcase, cores=1)
