"""Code construction unit testbench: the frozen map, the tokens, both leaf schedules and, with the interleaved CRC, the column table behind the request port, against the model and py3gpp."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))

from py3gpp import helper  # noqa: E402
from py3gpp.nrCRCEncode import nrCRCEncode  # noqa: E402
from lmt_model import construct  # noqa: E402
from watchdog import Watchdog  # noqa: E402

N_MAX = int(os.environ.get("N_MAX", "1024"))
CRC_ILV = bool(int(os.environ.get("CRC_ILV", "0")))
N_MAX_LOG = N_MAX.bit_length() - 1
CLOCK_PS = 10_000
WATCHDOG_CYCLES = 100_000
LANES = 8
COL_W = 30
PAY_W = 8
CRC_CODES = {6: 0, 11: 1, 24: 2}
CRC_NAMES = {6: "6", 11: "11", 24: "24C"}
MODES = {construct.REPETITION: 0, construct.PUNCTURING: 1, construct.SHORTENING: 2}
LEAF_CLASSES = {0: construct.R0, 1: construct.BIT, 2: construct.REP, 3: construct.SPC, 4: construct.R1}
LEAF = [("cls", 3), ("size_log2", 4), ("first_bit", 10), ("last", 1)]
BUILD_SLACK = 4

# the variant's n_max applies to every job of this build
construct.N_MAX_LOG["dl"] = N_MAX_LOG
construct.N_MAX_LOG["ul"] = N_MAX_LOG

# field name and width, most significant first, as declared in lmt_pkg
JOB = [("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("e", 14), ("llr_base", 13),
       ("crc", 2), ("crc_ilv", 1), ("rnti", 16), ("list_log2", 2), ("early_stop", 1),
       ("pm_gap_min", 10), ("bit_ilv", 1), ("share_llr", 1), ("flips", 4)]
CODE = [("n_log2", 4), ("mode", 2), ("fill", 11), ("crc_init", 24), ("crc_mask", 24),
        ("a_len", 10)]
PREP = [("job", JOB), ("code", CODE), ("tbl_half", 1), ("ch_half", 1), ("msg_half", 1)]


def width(fields):
    return sum(width(kind) if isinstance(kind, list) else kind for _, kind in fields)


def pack(fields, values):
    word = 0
    for name, kind in fields:
        if isinstance(kind, list):
            word = (word << width(kind)) | pack(kind, values.get(name, {}))
        else:
            word = (word << kind) | values.get(name, 0)
    return word


def unpack(fields, word):
    values = {}
    for name, kind in reversed(fields):
        size = width(kind) if isinstance(kind, list) else kind
        part = word & ((1 << size) - 1)
        values[name] = unpack(kind, part) if isinstance(kind, list) else part
        word >>= size
    return values


def lanes(word, size):
    return [(word >> (lane * size)) & ((1 << size) - 1) for lane in range(LANES)]


class Case:
    """One job and the tables the model expects for it."""

    def __init__(self, k_size, e_size, crc_length, ilv, rnti=0):
        self.k_size = k_size
        self.e_size = e_size
        self.crc_length = crc_length
        self.ilv = ilv
        self.rnti = rnti
        self.code = construct.build("dl" if ilv else "ul", k_size, e_size, crc_length)

    def job(self, seq):
        return {"id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": self.k_size,
                "e": self.e_size, "llr_base": (seq * 37) % 8192, "crc": CRC_CODES[self.crc_length],
                "crc_ilv": int(self.ilv), "rnti": self.rnti, "list_log2": seq % 4}

    def same_tables(self, other):
        return other is not None and (self.k_size, self.e_size, self.crc_length, self.ilv) == (
            other.k_size, other.e_size, other.crc_length, other.ilv)

    def __repr__(self):
        return f"(K={self.k_size}, E={self.e_size}, crc={self.crc_length}, ilv={int(self.ilv)})"


def crc_case(k_size, e_size, ilv, rnti=0):
    if ilv:
        return Case(k_size, e_size, 24, True, rnti)
    return Case(k_size, e_size, 11 if k_size - 11 >= 20 else 6, False)


def valid(k_size, e_size, ilv):
    try:
        crc_case(k_size, e_size, ilv)
    except ValueError:
        return False
    return True


def sweep(seed):
    """Required points, boundaries around every N and a fixed-seed random spread, all of the variant's link."""
    points = []

    # downlink aggregation levels and the named points
    for k_size in (36, 64, 100, 164):
        for level in (1, 2, 4, 8, 16):
            if k_size <= 108 * level:
                points.append((k_size, 108 * level, True))
    points += [(80, 216, True), (36, 108, True), (36, 108, False), (80, 216, False)]

    # E just below, at and above every N, in puncturing and shortening
    for n_log in range(6, N_MAX_LOG + 1):
        n_size = 1 << n_log
        for e_size in (n_size - 1, n_size, n_size + 1):
            points.append((max(12, e_size // 4), e_size, False))
            points.append((min(1023, (e_size * 3) // 4), e_size, False))
            if e_size // 4 <= 164 and e_size // 4 >= 36:
                points.append((e_size // 4, e_size, True))
            if (e_size * 3) // 8 <= 164:
                points.append((max(36, (e_size * 3) // 8), e_size, True))

    # every N class from 32 up with each mode
    points += [(12, 20, False), (12, 30, False), (12, 32, False), (12, 40, False), (20, 24, False),
               (25, 60, False), (30, 64, False), (40, 100, False), (60, 120, False)]

    # K near N, down to a rate-1 or single-parity-check root at N = 32
    for n_log in range(5, N_MAX_LOG + 1):
        n_size = 1 << n_log
        for k_size in (n_size, n_size - 1, n_size - 2, n_size - 8):
            for e_size in (n_size - 1, n_size, n_size + 1):
                if 12 <= k_size <= min(1023, e_size):
                    points.append((k_size, e_size, False))
                    if 36 <= k_size <= 164:
                        points.append((k_size, e_size, True))

    # K near N and the largest uplink K
    points += [(N_MAX - 1, N_MAX, False), (N_MAX - 1, N_MAX + 200, False), (N_MAX - 24, N_MAX - 1, False),
               (1023, 8192, False), (1023, 1100, False), (500, 520, False), (164, 170, True)]
    points = [point for point in points if point[2] == CRC_ILV]

    generator = random.Random(seed)
    while len(points) < 120:
        k_size = generator.randint(36, 164) if CRC_ILV else generator.randint(12, 1023)
        e_size = generator.randint(k_size, min(8192, 8 * k_size + 64))
        points.append((k_size, e_size, CRC_ILV))

    cases = []
    for k_size, e_size, ilv in points:
        if k_size > 1023 or e_size < k_size:
            continue
        if valid(k_size, e_size, ilv):
            cases.append(crc_case(k_size, e_size, ilv, rnti=generator.getrandbits(16) if ilv else 0))
    return cases


class Bench:
    """Drives lmt_code_ctor: tokens with backpressure, table reads and delayed releases."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.tokens = {"rr": deque(), "seq": deque()}
        self.releases = deque()
        self.cols_releases = deque()
        self.grants = deque()
        self.cycle = 0
        self.token_cycle = {}
        self.ready_rate = 0.6
        self.schedule_cycles = []
        self.rr_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.watchdog = Watchdog(CLOCK_PS, WATCHDOG_CYCLES)
        for name in ("build_start", "build_special", "build_n_log2", "build_half",
                     "fe_ctor_job_valid", "rr_ctor_prep_ready", "seq_ctor_prep_ready",
                     "seq_ctor_frz_rd_en", "rw_ctor_frz_rd_en", "crc_cols_rd_en", "rw_cols_pay_rd_en",
                     "rw_ctor_tbl_release", "rw_cols_release", "seq_ctor_frz_half", "rw_ctor_frz_half",
                     "rw_ctor_tbl_release_half", "seq_ctor_frz_addr", "rw_ctor_frz_addr",
                     "crc_cols_rd_addr", "rw_cols_pay_addr"):
            getattr(dut, name).value = 0
        dut.fe_ctor_job.value = 0
        await self.reset()
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.accept("rr", dut.ctor_rr_prep_valid, dut.rr_ctor_prep_ready, dut.ctor_rr_prep))
        cocotb.start_soon(self.accept("seq", dut.ctor_seq_prep_valid, dut.seq_ctor_prep_ready, dut.ctor_seq_prep))
        cocotb.start_soon(self.release_loop())
        cocotb.start_soon(self.watch_requests())

    async def reset(self):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def accept(self, name, valid, ready, data):
        while True:
            await RisingEdge(self.dut.clk)
            ready.value = int(self.random.random() < self.ready_rate)
            await ReadOnly()
            if int(valid.value):
                self.token_cycle.setdefault(name, self.cycle)
                if int(ready.value):
                    self.tokens[name].append((unpack(PREP, int(data.value)), self.token_cycle.pop(name)))

    async def watch_requests(self):
        """Cycles each column table request is held, one entry per grant."""
        dut = self.dut
        held = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                held = 0
            elif int(dut.ctor_cols_req_valid.value):
                assert CRC_ILV, "column table request without the interleaved CRC"
                held += 1
                if int(dut.cols_ctor_req_ready.value):
                    self.grants.append(held)
                    held = 0

    async def release_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.rw_ctor_tbl_release.value = 0
            dut.rw_cols_release.value = 0
            if self.releases and self.releases[0][0] <= self.cycle:
                _, half = self.releases.popleft()
                dut.rw_ctor_tbl_release.value = 1
                dut.rw_ctor_tbl_release_half.value = half
            if self.cols_releases and self.cols_releases[0] <= self.cycle:
                self.cols_releases.popleft()
                dut.rw_cols_release.value = 1

    def release(self, half, delay, frozen=True, cols=True):
        """Releases the frozen-map half and the column table user of a job after delay cycles."""
        if frozen:
            due = max([self.cycle + delay] + [time + 1 for time, _ in self.releases])
            self.releases.append((due, half))
        if cols and CRC_ILV:
            due = max([self.cycle + delay] + [time + 1 for time in self.cols_releases])
            self.cols_releases.append(due)

    async def submit(self, case, seq):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.fe_ctor_job_valid.value = 1
        dut.fe_ctor_job.value = pack(JOB, case.job(seq))
        while True:
            await ReadOnly()
            if int(dut.ctor_fe_job_ready.value):
                accepted = self.cycle
                break
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.fe_ctor_job_valid.value = 0
        while not (self.tokens["rr"] and self.tokens["seq"]):
            await RisingEdge(dut.clk)
        (rr_token, rr_cycle), (seq_token, seq_cycle) = self.tokens["rr"].popleft(), self.tokens["seq"].popleft()

        # rate recovery's token comes first and leaves the CRC start value out
        rr_token["code"]["crc_init"] = seq_token["code"]["crc_init"]
        assert rr_token == seq_token, f"{case}: rate recovery and sequencer tokens differ"
        assert rr_cycle <= seq_cycle, f"{case}: rate recovery token after the sequencer's"
        self.rr_cycles.append(rr_cycle - accepted)

        # exactly one column table request a job, granted before the sequencer's token
        if CRC_ILV:
            assert len(self.grants) == 1, f"{case}: {len(self.grants)} column table grants"
            seq_token["request_cycles"] = self.grants.popleft()
        return seq_token, seq_cycle - accepted

    async def read(self, ports, addresses):
        """Reads one word per address on every port in the same cycles, pipelined, and returns them.

        A port is (enable, half, address, data, half value), half None for a port without one.
        """
        dut = self.dut
        words = [[] for _ in ports]
        for index in range(len(addresses) + 2):
            await RisingEdge(dut.clk)
            for enable, half, addr, _, half_value in ports:
                enable.value = int(index < len(addresses))
                if index < len(addresses):
                    if half is not None:
                        half.value = half_value
                    addr.value = addresses[index]
            await ReadOnly()
            for port, (_, _, _, data, _) in enumerate(ports):
                if 0 < index <= len(addresses):
                    words[port].append(int(data.value))
                elif index > len(addresses):
                    assert int(data.value) == words[port][-1], "read data changed without a read"
        return words

    def seq_frz(self, half):
        dut = self.dut
        return (dut.seq_ctor_frz_rd_en, dut.seq_ctor_frz_half, dut.seq_ctor_frz_addr, dut.ctor_seq_frz_data, half)

    def rw_frz(self, half):
        dut = self.dut
        return (dut.rw_ctor_frz_rd_en, dut.rw_ctor_frz_half, dut.rw_ctor_frz_addr, dut.ctor_rw_frz_data, half)

    def check_frozen(self, case, words, tag):
        n_size = case.code.n_size
        frozen = np.ones(max(64, n_size), dtype=bool)
        frozen[:n_size] = case.code.frozen
        for index, word in enumerate(words):
            expect = sum(int(bit) << b for b, bit in enumerate(frozen[index * 64:(index + 1) * 64]))
            assert word == expect, f"{tag}: frozen word {index} {word:016x} != {expect:016x}"

    async def check_tables(self, case, token, other=None):
        """Checks the job's tables; other is a held earlier job in the other half, read during the schedules."""
        dut = self.dut
        code = case.code
        half = token["tbl_half"]
        n_size, k_size = code.n_size, case.k_size
        tag = f"{case}"

        # code parameters
        got = token["code"]
        assert token["job"]["k"] == k_size and token["job"]["e"] == case.e_size, tag
        assert got["n_log2"] == code.n_log, f"{tag}: n_log2 {got['n_log2']} != {code.n_log}"
        assert got["mode"] == MODES[code.mode], f"{tag}: mode {got['mode']} != {code.mode}"
        fill = {construct.PUNCTURING: n_size - case.e_size, construct.SHORTENING: case.e_size,
                construct.REPETITION: 0}[code.mode]
        assert got["fill"] == fill, f"{tag}: fill {got['fill']} != {fill}"
        assert got["a_len"] == code.a_size, tag
        init = int(code.init_syndrome) if CRC_ILV else 0
        assert got["crc_init"] == init, f"{tag}: init {got['crc_init']:06x} != {init:06x}"
        assert got["crc_mask"] == construct.rnti_mask(case.rnti if case.ilv else 0, case.crc_length), tag

        # frozen map through both read ports in the same cycles, bits above N read as frozen
        addresses = list(range(max(1, n_size // 64)))
        seq_words, rw_words = await self.read([self.seq_frz(half), self.rw_frz(half)], addresses)
        self.check_frozen(case, seq_words, f"{tag} sequencer port")
        self.check_frozen(case, rw_words, f"{tag} result writer port")

        if CRC_ILV:
            await self.check_cols(case, token)

        # all-frozen summary per word
        await RisingEdge(dut.clk)
        await ReadOnly()
        summary = int(dut.ctor_seq_frz_full.value) >> (half * max(1, N_MAX // 64))
        for index in range(n_size // 64):
            expect = int(code.frozen[index * 64:(index + 1) * 64].all())
            assert (summary >> index) & 1 == expect, f"{tag}: summary bit {index} != {expect}"
        await RisingEdge(dut.clk)

        # both leaf schedules, one leaf a cycle, while the result writer reads a held half
        for leaves in ("special", "bit"):
            held_half, held_case = other if other is not None else (half, case)
            addresses = list(range(max(1, held_case.code.n_size // 64)))
            reader = cocotb.start_soon(self.read([self.rw_frz(held_half)], addresses * 3))
            await self.check_schedule(case, half, leaves)
            words, = await reader
            self.check_frozen(held_case, words[:len(addresses)], f"{tag} result writer port, half {held_half} "
                              f"of {held_case} during the {leaves} schedule")
            assert words == words[:len(addresses)] * 3, f"{tag}: result writer port reads differ"

    async def check_cols(self, case, token):
        """Column table of the job's K, read as the CRC unit and the result writer read it."""
        dut = self.dut
        code = case.code
        k_size = case.k_size
        tag = f"{case}"

        # syndrome columns from a random first rank, then every eight
        start = self.random.randrange(LANES)
        addresses = [start + LANES * i for i in range(-(-(k_size - start) // LANES))]
        if start:
            addresses = [0] + addresses
        columns, check_bits = {}, {}
        reads, = await self.read([(dut.crc_cols_rd_en, None, dut.crc_cols_rd_addr, dut.cols_crc_col, 0)], addresses)
        for address, word in zip(addresses, reads):
            for lane, entry in enumerate(lanes(word, COL_W)):
                rank = address + lane
                if rank < k_size:
                    columns[rank] = entry >> 6
                    check_bits[rank] = (entry >> 5) & 1, entry & 31
        for rank in range(k_size):
            assert columns[rank] == int(code.columns[rank]), \
                f"{tag}: column {rank} {columns[rank]:06x} != {int(code.columns[rank]):06x}"
            final = int(code.final_mask[rank])
            expect = (1, final.bit_length() - 1) if final else (0, None)
            assert final & (final - 1) == 0, f"{tag}: two syndrome bits final at rank {rank}"
            assert check_bits[rank][0] == expect[0], f"{tag}: check flag at rank {rank}"
            if final:
                assert check_bits[rank][1] == expect[1], f"{tag}: check bit at rank {rank}"

        # payload index of every rank
        start = self.random.randrange(LANES)
        addresses = sorted({0} | {start + LANES * i for i in range(-(-(k_size - start) // LANES))})
        reads, = await self.read([(dut.rw_cols_pay_rd_en, None, dut.rw_cols_pay_addr, dut.cols_rw_pay, 0)],
                                 addresses)
        payload = {}
        for address, word in zip(addresses, reads):
            for lane, index in enumerate(lanes(word, PAY_W)):
                payload.setdefault(address + lane, index)
        for rank in range(k_size):
            expect = int(code.crc_order[rank])
            assert payload[rank] == expect, f"{tag}: payload index of rank {rank} {payload[rank]} != {expect}"

        # columns against py3gpp's CRC on random payloads
        order = helper.polar_precode_interleave(k_size)
        a_size = code.a_size
        for _ in range(3):
            bits = np.array([self.random.getrandbits(1) for _ in range(a_size)], dtype=int)
            coded = np.asarray(nrCRCEncode(np.concatenate([np.ones(24, dtype=int), bits]), CRC_NAMES[24]))
            parity = coded.reshape(-1)[-24:]
            reference = int("".join(str(int(bit)) for bit in parity), 2)
            syndrome = token["code"]["crc_init"]
            message = np.concatenate([bits, parity])
            full = syndrome
            for rank in range(k_size):
                if message[order[rank]]:
                    full ^= columns[rank]
                    if order[rank] < a_size:
                        syndrome ^= columns[rank]
            assert syndrome == reference, f"{tag}: payload syndrome {syndrome:x} != py3gpp CRC {reference:x}"
            assert full == 0, f"{tag}: codeword syndrome {full:x} is not zero"

    async def check_schedule(self, case, half, leaves):
        """Runs one builder on the job's half and compares its leaves with the model's schedule."""
        dut = self.dut
        code = case.code
        expect = code.schedule(leaves)
        tag = f"{case} {leaves}"
        await RisingEdge(dut.clk)
        dut.build_start.value = 1
        dut.build_special.value = int(leaves == "special")
        dut.build_n_log2.value = code.n_log
        dut.build_half.value = half
        start = self.cycle
        await RisingEdge(dut.clk)
        dut.build_start.value = 0
        got, cycles = [], []
        while True:
            await ReadOnly()
            if int(dut.build_leaf_valid.value):
                leaf = unpack(LEAF, int(dut.build_leaf.value))
                got.append((LEAF_CLASSES[leaf["cls"]], leaf["first_bit"], 1 << leaf["size_log2"]))
                cycles.append(self.cycle - start)
                assert leaf["last"] == int(len(got) == len(expect)), f"{tag}: last flag at leaf {len(got) - 1}"
                if leaf["last"]:
                    break
            assert len(got) < len(expect) + 1 and self.cycle - start < 4 * code.n_size + 64, f"{tag}: runs on"
            await RisingEdge(dut.clk)
        for index, (mine, model) in enumerate(zip(got, expect)):
            assert mine == model, f"{tag}: leaf {index} {mine} != model {model}"
        assert len(got) == len(expect), f"{tag}: {len(got)} leaves, model {len(expect)}"

        # one leaf a cycle after the first, within the stated bound
        gaps = sum(later - earlier - 1 for earlier, later in zip(cycles, cycles[1:]))
        bound = max(1, code.n_size // 64) + len(expect)
        assert gaps == 0, f"{tag}: {gaps} idle cycles between leaves"
        assert cycles[-1] <= len(expect) + BUILD_SLACK and cycles[-1] <= bound + BUILD_SLACK, \
            f"{tag}: last leaf after {cycles[-1]} cycles"
        self.schedule_cycles.append((case, leaves, len(expect), cycles[0], cycles[-1]))
        await RisingEdge(dut.clk)


async def run_cases(dut, cases, seed, hold_previous=True):
    bench = Bench(dut, seed)
    await bench.start()
    previous = None
    deferred = None
    build_cycles = []
    for seq, case in enumerate(cases):
        token, cycles = await bench.submit(case, seq)
        if case.same_tables(previous):
            assert token["tbl_half"] == previous_half, f"{case}: no reuse of the previous half"
        elif previous is not None:
            assert token["tbl_half"] != previous_half, f"{case}: rebuilt the previous job's half"
        if CRC_ILV and previous is not None and case.k_size == previous.k_size:
            assert token["request_cycles"] == 1, \
                f"{case}: request for the table's K held {token['request_cycles']} cycles"
        build_cycles.append((case, cycles, case.same_tables(previous)))

        # a deferred job still holds the other half, which the result writer then reads
        other = deferred if deferred is not None and deferred[0] != token["tbl_half"] else None
        await bench.check_tables(case, token, other)
        if deferred is not None:
            bench.release(deferred[0], 0, cols=False)
            deferred = None

        # The release comes late at times, so the next build may wait for it. At
        # times the half is held until after the next job's checks, while the
        # column table user goes at once.
        delay = bench.random.choice([0, 0, 5, 40, 200]) if hold_previous else 0
        if hold_previous and bench.random.random() < 0.3:
            deferred = (token["tbl_half"], case)
            bench.release(token["tbl_half"], delay, frozen=False)
        else:
            bench.release(token["tbl_half"], delay)
        previous, previous_half = case, token["tbl_half"]
    if deferred is not None:
        bench.release(deferred[0], 0, cols=False)
    while bench.releases or bench.cols_releases:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 4)
    return build_cycles


def report(dut, build_cycles):
    for case, cycles, reused in build_cycles:
        code = case.code
        dut._log.info("prep %s N=%d %s: %d cycles%s", case, code.n_size, code.mode, cycles,
                      " (reuse)" if reused else "")


@cocotb.test()
async def sweep_tables(dut):
    """Every N class and mode of the variant, the downlink aggregation levels and random (K, E)."""
    cases = sweep(seed=N_MAX + 7 * CRC_ILV)
    classes = {(case.code.n_size, case.code.mode) for case in cases}
    for n_log in range(6 if CRC_ILV else 5, N_MAX_LOG + 1):
        assert any(n == 1 << n_log for n, _ in classes), f"no case with N = {1 << n_log}"
    for mode in MODES:
        assert any(m == mode for _, m in classes), f"no case in {mode}"
    leaf_classes = {cls for case in cases for cls, _, _ in case.code.schedule("special")}
    assert leaf_classes == set(LEAF_CLASSES.values()), f"leaf classes covered: {leaf_classes}"
    if not CRC_ILV:
        roots = {case.code.schedule("special")[0][0] for case in cases if len(case.code.schedule("special")) == 1}
        assert roots == {construct.R1, construct.SPC}, f"root leaves covered: {roots}"
    build_cycles = await run_cases(dut, cases, seed=N_MAX + 1)
    report(dut, [entry for entry in build_cycles if not entry[2]][:40])


@cocotb.test()
async def reuse_chain(dut):
    """Search-like runs of equal codes share a half; the counts hold until the last release."""
    if CRC_ILV:
        rnti = [0x4A21, 0x0001, 0xFFFF, 0x1234, 0x8000, 0x0F0F, 0x2222, 0x3333]
        plan = [(64, 108)] * 3 + [(64, 216)] * 2 + [(64, 108)] + [(100, 432)] * 2
        cases = [crc_case(k, e, True, rnti=rnti[i]) for i, (k, e) in enumerate(plan)]
    else:
        plan = [(200, 600)] * 3 + [(200, 700)] * 2 + [(200, 600)] + [(370, 1600)] * 2
        cases = [crc_case(k, e, False) for k, e in plan]
    build_cycles = await run_cases(dut, cases, seed=7)
    for case, cycles, reused in build_cycles:
        if reused:
            assert cycles <= 4, f"{case}: reuse took {cycles} cycles"
    report(dut, build_cycles)


@cocotb.test()
async def reset_mid_build(dut):
    """A reset during a build leaves the unit idle; the next job builds from scratch."""
    bench = Bench(dut, 11)
    await bench.start()
    if CRC_ILV:
        first, plan = crc_case(164, 1728, True, 0x4A21), [crc_case(164, 1728, True, 0x4A21),
                                                           crc_case(64, 432, True, 0x1234)]
    else:
        first, plan = crc_case(512, 1060, False), [crc_case(512, 1060, False), crc_case(120, 1600, False)]
    dut.fe_ctor_job_valid.value = 1
    dut.fe_ctor_job.value = pack(JOB, first.job(0))
    await ClockCycles(dut.clk, 20)
    dut.fe_ctor_job_valid.value = 0
    await bench.reset()
    await ReadOnly()
    assert int(dut.ctor_rr_prep_valid.value) == 0 and int(dut.ctor_seq_prep_valid.value) == 0
    assert int(dut.ctor_fe_job_ready.value) == 1
    assert int(dut.ctor_cols_req_valid.value) == 0
    bench.tokens["rr"].clear()
    bench.tokens["seq"].clear()
    bench.grants.clear()
    for seq, case in enumerate(plan):
        token, _ = await bench.submit(case, seq)
        await bench.check_tables(case, token)
        bench.release(token["tbl_half"], 0)


@cocotb.test()
async def build_time(dut):
    """Cycles from job acceptance to the prepared token when the target half and the column table are free."""
    if CRC_ILV:
        plan = [(64, 108, True), (64, 432, True), (164, 1728, True), (164, 864, True), (36, 108, True),
                (100, 432, True), (120, 1600, True)]
    else:
        plan = [(120, 1600, False), (370, 1600, False), (512, 1060, False), (1023, 1100, False),
                (200, 900, False), (60, 120, False)]
    bench = Bench(dut, 5)
    bench.ready_rate = 1.0
    await bench.start()
    previous = None
    for seq, (k_size, e_size, ilv) in enumerate(plan):
        if not valid(k_size, e_size, ilv):
            continue
        case = crc_case(k_size, e_size, ilv, rnti=0x4A21)
        token, cycles = await bench.submit(case, seq)
        await bench.check_tables(case, token)
        bench.release(token["tbl_half"], 0)
        while bench.releases or bench.cols_releases:
            await RisingEdge(dut.clk)
        code = case.code
        budget = code.n_size // 8 + k_size // 8
        table = ""
        if CRC_ILV:
            table = ", table granted at once" if token["request_cycles"] == 1 else \
                f", table rebuilt in {token['request_cycles']} cycles"
            if previous == k_size:
                assert token["request_cycles"] == 1, f"{case}: table of an unchanged K not granted at once"
        dut._log.info("build %s N=%d %s: %d cycles (N/8 + K/8 = %d)%s, rate recovery token after %d",
                      case, code.n_size, code.mode, cycles, budget, table, bench.rr_cycles[-1])
        assert bench.rr_cycles[-1] <= 3, f"{case}: rate recovery token after {bench.rr_cycles[-1]} cycles"
        previous = k_size
    for case, leaves, count, first, last in bench.schedule_cycles:
        dut._log.info("schedule %s %s: %d leaves, first after %d, last after %d cycles",
                      case, leaves, count, first, last)
