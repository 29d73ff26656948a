"""Bring-up test of the lmt_dl front end (registers, ingest, search control)
with a stand-in core that answers from the LLRs of each job's span."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "tb"))

from regs import REGS, get_field, put_field  # noqa: E402

ID, VERSION, CAPS, STATUS, ERR, IRQ_STATUS, IRQ_ENABLE = 0x0, 0x4, 0x8, 0xC, 0x10, 0x14, 0x18
CFG, PKT_TIMEOUT, DROP_COUNT = 0x1C, 0x20, 0x24
RES_WORD, RES_POP = 0x40, 0x60
SD_ID, SD_CODE, SD_SUBMIT, SD_CAND = 0x80, 0x84, 0x88, 0x100
OKAY, SLVERR = 0, 2


class Bus:
    def __init__(self, dut):
        self.dut = dut
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0

    async def write(self, addr, data, strb=0xF, data_first=False):
        dut = self.dut
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strb
        if data_first:
            dut.s_axil_wvalid.value = 1
            await self._wait(dut.s_axil_wready)
            dut.s_axil_wvalid.value = 0
            dut.s_axil_awvalid.value = 1
            await self._wait(dut.s_axil_awready)
            dut.s_axil_awvalid.value = 0
        else:
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            aw_done = w_done = False
            while not (aw_done and w_done):
                await RisingEdge(dut.clk)
                if dut.s_axil_awvalid.value and dut.s_axil_awready.value:
                    aw_done = True
                if dut.s_axil_wvalid.value and dut.s_axil_wready.value:
                    w_done = True
                dut.s_axil_awvalid.value = 0 if aw_done else 1
                dut.s_axil_wvalid.value = 0 if w_done else 1
        dut.s_axil_bready.value = 1
        await self._wait(dut.s_axil_bvalid)
        resp = int(dut.s_axil_bresp.value)
        dut.s_axil_bready.value = 0
        return resp

    async def read(self, addr):
        dut = self.dut
        dut.s_axil_araddr.value = addr
        dut.s_axil_arvalid.value = 1
        await self._wait(dut.s_axil_arready)
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 1
        await self._wait(dut.s_axil_rvalid)
        value, resp = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
        dut.s_axil_rready.value = 0
        return value, resp

    async def rd(self, addr):
        value, resp = await self.read(addr)
        assert resp == OKAY, f"read of {addr:#x} answered {resp}"
        return value

    async def _wait(self, ready):
        while True:
            await RisingEdge(self.dut.clk)
            if ready.value:
                return

    async def send_packet(self, tag, llr_bytes, gap_every=0):
        dut = self.dut
        beats = [llr_bytes[i:i + 8] for i in range(0, len(llr_bytes), 8)]
        for index, beat in enumerate(beats):
            word = 0
            for lane, value in enumerate(beat):
                word |= (value & 0xFF) << (8 * lane)
            dut.s_axis_tdata.value = word
            dut.s_axis_tuser.value = tag if index == 0 else 0
            dut.s_axis_tlast.value = int(index == len(beats) - 1)
            dut.s_axis_tvalid.value = 1
            await self._wait(dut.s_axis_tready)
            dut.s_axis_tvalid.value = 0
            if gap_every and index % gap_every == 0:
                await ClockCycles(dut.clk, 3)


def sat(value):
    return max(-31, min(31, value))


DUP_TABLE = 8
A_MAX = 140


def dispatch_order(k, cands, length):
    """Valid candidates whose span is in the packet, in dispatch order, as (index, e, offset)."""
    valid = [(i, e, off) for i, (e, off) in enumerate(cands) if k <= e <= 8192 and off + e <= 8192]
    loaded = [c for c in valid if c[2] + c[1] <= length]
    return valid, sorted(loaded, key=lambda c: (c[2] + c[1], c[0]))


def expect_search(tag, k, cands, llr_bytes, gap_min, flips=0):
    """Records of one search as the stand-in core and the spec give them. The stand-in reports
    attempt |sum| mod (flips + 1), and the hit record carries it in word 1."""
    llrs = [sat(v) for v in llr_bytes]
    valid, loaded = dispatch_order(k, cands, len(llr_bytes))
    invalid = len(cands) - len(valid)
    span = len(valid) - len(loaded)
    records = []
    hits = duplicates = early = 0
    table = []
    for index, e, off in loaded:
        total = sum(llrs[off:off + e])
        gap = min(abs(total), 1023)
        early += llrs[off] == 0
        if llrs[off] < 0 and gap >= gap_min:
            hits += 1
            a_len = k - 24
            beats = 1 if a_len <= 64 else 2 if a_len <= 128 else 3
            payload = 0
            for b in range(beats):
                data = (b << 48) | ((total & 0xFFFF) << 32) | (e << 16) | (llrs[off] & 0xFFFF)
                payload |= data << (64 * b)
            payload &= (1 << 160) - 1
            word0 = 0x80000000 | (tag << 16) | index
            if len(table) < DUP_TABLE:
                compared = payload & ((1 << A_MAX) - 1)
                earlier = [cand for cand, kept in table if kept == compared]
                if earlier:
                    word0 |= (1 << 29) | (earlier[0] << 8)
                    duplicates += 1
                table.append((index, compared))
            else:
                word0 |= 1 << 28
            attempt = abs(total) % (flips + 1)
            words = [word0, k | (gap << 16) | put_field(attempt, REGS.LMT_DL_HIT_ATTEMPT_MASK), e]
            words += [(payload >> (32 * w)) & 0xFFFFFFFF for w in range(5)]
            records.append(words)
    summary = [0xC0000000 | (tag << 16), len(cands) | (hits << 8) | (invalid << 16) | (span << 24),
               None, len(loaded) | (early << 8) | (duplicates << 16), 0, 0, 0, 0]
    records.append(summary)
    return records


def expect_shares(k, cands, length):
    """share_llr of each job token of one search: the same span as the token before it."""
    _, loaded = dispatch_order(k, cands, length)
    return [(off, e, n > 0 and (off, e) == loaded[n - 1][2:0:-1]) for n, (_, e, off) in enumerate(loaded)]


# lmt_job_t fields from the least significant bit up
JOB_FIELDS = [("flips", 4), ("share_llr", 1), ("bit_ilv", 1), ("pm_gap_min", 10), ("early_stop", 1), ("list_log2", 2),
              ("rnti", 16), ("crc_ilv", 1), ("crc", 2), ("llr_base", 13), ("e", 14), ("k", 10), ("cand", 6),
              ("tag", 8), ("id", 4)]


def unpack_job(value):
    fields = {}
    for name, width in JOB_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


class TokenMonitor:
    """Job tokens that the search controller hands out, as (offset, e, share_llr), and the tokens
    each core takes, as (search, offset, e, share_llr), where search counts search starts. The
    flips of every token are kept apart, as (search, flips)."""

    def __init__(self, dut, cores=2):
        self.dut = dut
        self.tokens = []
        self.flips = []
        self.core_tokens = [[] for _ in range(cores)]
        self.core_flips = [[] for _ in range(cores)]
        self.searches = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        ctrl = dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value:
                continue
            if ctrl.fe_core_job_valid.value and ctrl.core_fe_job_ready.value:
                job = unpack_job(int(ctrl.fe_core_job.value))
                self.tokens.append((job["llr_base"], job["e"], bool(job["share_llr"])))
                self.flips.append((self.searches, job["flips"]))
            for index, tokens in enumerate(self.core_tokens):
                core = dut.g_core[index].u_core
                if core.fe_core_job_valid.value and core.core_fe_job_ready.value:
                    job = unpack_job(int(core.fe_core_job.value))
                    tokens.append((self.searches, job["llr_base"], job["e"], bool(job["share_llr"])))
                    self.core_flips[index].append((self.searches, job["flips"]))
            if ctrl.ctrl_disp_search_start.value:
                self.searches += 1

    def check_core_shares(self):
        """A core reuses LLRs exactly when its own token before, of the same search, had the span."""
        for index, tokens in enumerate(self.core_tokens):
            previous = None
            for search, base, e, share in tokens:
                want = previous == (search, base, e)
                assert share == want, f"core {index} token {(search, base, e)}: share_llr {share}, want {want}"
                previous = (search, base, e)


async def pop_record(bus, timeout=20000):
    for _ in range(timeout // 10):
        word0 = await bus.rd(RES_WORD)
        if word0 & 0x80000000:
            words = [word0] + [await bus.rd(RES_WORD + 4 * w) for w in range(1, 8)]
            assert await bus.write(RES_POP, 1) == OKAY
            return words
        await ClockCycles(bus.dut.clk, 10)
    raise AssertionError("no record within the timeout")


def check_records(got, expected):
    assert len(got) == len(expected)
    for index, (g, e) in enumerate(zip(got, expected)):
        for w in range(8):
            if e[w] is not None:
                assert g[w] == e[w], f"record {index} word {w}: {g[w]:#010x} != {e[w]:#010x}"


async def submit(bus, tag, rnti, k, cands, crc=24, count=None):
    await bus.write(SD_ID, tag | (rnti << 16))
    await bus.write(SD_CODE, k | (crc << 16) | ((len(cands) if count is None else count) << 24))
    for index, (e, off) in enumerate(cands):
        await bus.write(SD_CAND + 4 * index, e | (off << 16))
    return await bus.write(SD_SUBMIT, 1)


async def collect(bus, count):
    return [await pop_record(bus) for _ in range(count)]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bus = Bus(dut)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    assert not dut.s_axil_awready.value and not dut.s_axis_tready.value
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not dut.s_axil_awready.value and not dut.s_axil_arready.value
        assert not dut.s_axis_tready.value
    await RisingEdge(dut.clk)
    return bus


@cocotb.test()
async def test_registers(dut):
    bus = await start(dut)
    assert await bus.rd(ID) == 0x4C4D5444
    assert await bus.rd(VERSION) == REGS.LMT_VERSION_VALUE == 0x00010002
    assert await bus.rd(CAPS) == REGS.LMT_CAPS_DL == 0x00008489
    assert get_field(REGS.LMT_CAPS_DL, REGS.LMT_CAPS_FLIPS_MASK) == 8
    assert await bus.rd(CFG) == 0
    assert await bus.rd(PKT_TIMEOUT) == 0xFF
    assert await bus.read(0x028) == (0, SLVERR)
    assert await bus.write(0x300, 5) == SLVERR
    assert await bus.rd(ERR) == 0x2
    assert await bus.write(ERR, 0x2) == OKAY
    assert await bus.rd(ERR) == 0
    assert await bus.write(CFG, 0xFFFFFFFF, strb=0x4) == OKAY
    assert await bus.rd(CFG) == 0x00FF0000
    assert await bus.write(CFG, 0xFFFFFFFF, strb=0x2) == OKAY
    assert await bus.rd(CFG) == 0x00FF0000 | REGS.LMT_DL_CFG_FLIPS_MASK
    assert await bus.write(CFG, put_field(9, REGS.LMT_DL_CFG_FLIPS_MASK), strb=0x3) == OKAY
    assert await bus.rd(CFG) == 0x00FF0900
    assert await bus.write(SD_CAND + 4 * 63, 0x1234ABCD, data_first=True) == OKAY
    assert await bus.rd(SD_CAND + 4 * 63) == 0x1234ABCD & 0x1FFF3FFF
    assert await bus.rd(RES_WORD) == 0
    assert await bus.write(RES_POP, 1) == OKAY
    assert await bus.write(ID, 0) == OKAY


@cocotb.test()
async def test_search(dut):
    bus = await start(dut)
    rng = random.Random(1)
    await bus.write(CFG, 3 | (1 << 4) | (5 << 16))
    await bus.write(IRQ_ENABLE, 0x7)
    k = 64
    length = 8 * 120
    cands = [(108, 0), (216, 108), (108, 324), (40, 0), (108, 900), (432, 432), (108, 108),
             (216, 0), (108, 8100)]
    llr_bytes = [rng.randint(-60, 40) for _ in range(length)]
    llr_bytes[324] = llr_bytes[900] = 0
    assert await submit(bus, 7, 0x4A21, k, cands) == OKAY
    cocotb.start_soon(bus.send_packet(7, llr_bytes, gap_every=5))
    got = []
    while True:
        got.append(await pop_record(bus))
        if got[-1][0] & 0x40000000:
            break
    dut._log.info("records %s", [[hex(w) for w in r] for r in got])
    check_records(got, expect_search(7, k, cands, llr_bytes, 5))
    assert await bus.rd(STATUS) == 0
    assert dut.irq.value == 1


@cocotb.test()
async def test_errors(dut):
    bus = await start(dut)
    rng = random.Random(2)

    # orphan packet
    await bus.send_packet(9, [1] * 16)
    await ClockCycles(dut.clk, 4)
    assert await bus.rd(DROP_COUNT) == 1
    assert await bus.rd(ERR) == 0x4

    # invalid header consumes its packet
    assert await submit(bus, 3, 1, 64, [(108, 0)], crc=11) == OKAY
    await bus.send_packet(3, [1] * 32)
    (summary,) = await collect(bus, 1)
    assert summary[0] == 0xC0000000 | (3 << 16) | 0x2
    assert summary[1] == 1

    # full queue, then missing packet closed by a later one
    assert await submit(bus, 4, 1, 64, [(108, 0)]) == OKAY
    assert await submit(bus, 5, 1, 140, [(216, 0), (100, 0)]) == OKAY
    assert await submit(bus, 6, 1, 64, [(108, 0)]) == SLVERR
    assert await bus.rd(ERR) & 0x1
    llr_bytes = [rng.randint(-40, 40) for _ in range(216)]
    await bus.send_packet(5, llr_bytes)
    got = await collect(bus, 1)
    assert got[0][0] == 0xC0000000 | (4 << 16) | 0x8
    got = []
    while True:
        got.append(await pop_record(bus))
        if got[-1][0] & 0x40000000:
            break
    check_records(got, expect_search(5, 140, [(216, 0), (100, 0)], llr_bytes, 0))
    assert await bus.rd(ERR) & 0x10

    # timeout
    await bus.write(PKT_TIMEOUT, 0)
    assert await submit(bus, 8, 1, 64, [(108, 0)]) == OKAY
    (summary,) = await collect(bus, 1)
    assert summary[0] == 0xC0000000 | (8 << 16) | 0x8
    assert 256 <= summary[2] <= 256 + 64


@cocotb.test()
async def test_back_to_back(dut):
    """Two queued searches, the second packet waits for the buffer, the result
    queue fills up before software reads it, and the first packet overflows."""
    bus = await start(dut)
    rng = random.Random(3)
    searches = []
    for tag, length in ((1, 8 * 1030), (2, 8 * 64)):
        cands = [(rng.choice((108, 216, 432)), 8 * rng.randrange(0, 20)) for _ in range(12)]
        llr_bytes = [rng.randint(-50, 20) for _ in range(length)]
        assert await submit(bus, tag, 1, 64, cands) == OKAY
        searches.append((tag, cands, llr_bytes))

    async def stream():
        for tag, _, llr_bytes in searches:
            await bus.send_packet(tag, llr_bytes)

    cocotb.start_soon(stream())
    expected = []
    for tag, cands, llr_bytes in searches:
        records = expect_search(tag, 64, cands, llr_bytes[:8192], 0)
        if len(llr_bytes) > 8192:
            records[-1][0] |= 0x4
        expected += records
    for _ in range(400):
        await ClockCycles(dut.clk, 50)
        if (await bus.rd(STATUS)) & 0x3 == 0 or (await bus.rd(STATUS)) >> 8 & 0x1F == 16:
            break
    got = await collect(bus, len(expected))
    dut._log.info("records %s", [[hex(w) for w in r] for r in got])
    check_records(got, expected)
    assert await bus.rd(ERR) == 0x8


@cocotb.test()
async def test_reset_mid_packet(dut):
    bus = await start(dut)
    assert await submit(bus, 1, 1, 64, [(108, 0)]) == OKAY
    task = cocotb.start_soon(bus.send_packet(1, [-5] * 800))
    await ClockCycles(dut.clk, 40)
    task.cancel()
    dut.rst_n.value = 0
    dut.s_axis_tvalid.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    assert await bus.rd(STATUS) == 0
    assert await bus.rd(RES_WORD) == 0
    assert await submit(bus, 2, 1, 64, [(108, 8)]) == OKAY
    llr_bytes = [-3] * 8 + [-7] * 120
    await bus.send_packet(2, llr_bytes)
    got = await collect(bus, 2)
    check_records(got, expect_search(2, 64, [(108, 8)], llr_bytes, 0))


async def run_search(bus, tag, k, cands, llr_bytes, gap_min=0, flips=0):
    assert await submit(bus, tag, 1, k, cands) == OKAY
    cocotb.start_soon(bus.send_packet(tag, llr_bytes))
    got = []
    while True:
        got.append(await pop_record(bus))
        if got[-1][0] & 0x40000000:
            break
    dut = bus.dut
    dut._log.info("records %s", [[hex(w) for w in r] for r in got])
    check_records(got, expect_search(tag, k, cands, llr_bytes, gap_min, flips))
    return got


async def collect_search(bus):
    got = []
    while True:
        got.append(await pop_record(bus))
        if got[-1][0] & REGS.LMT_DL_REC_SUMMARY:
            return got


def flips_by_search(pairs):
    found = {}
    for search, flips in pairs:
        found.setdefault(search, set()).add(flips)
    return found


@cocotb.test()
async def test_flips_per_search(dut):
    """CFG.flips is stored with each search at submit: a CFG write between two submits and one
    after both change nothing in the searches already queued. Every token carries its search's
    flips, and every hit record the attempt of its result."""
    bus = await start(dut)
    monitor = TokenMonitor(dut)
    rng = random.Random(8)
    k = 64
    cands = [(108, 0), (216, 108), (108, 324), (108, 432), (216, 0), (108, 540)]
    searches = []
    for tag, flips in ((1, 3), (2, 8)):
        llr_bytes = [rng.randint(-40, 40) for _ in range(8 * 85)]
        for _, off in cands:
            llr_bytes[off] = -rng.randint(1, 31)
        searches.append((tag, flips, llr_bytes))
        await bus.write(CFG, put_field(flips, REGS.LMT_DL_CFG_FLIPS_MASK) | (1 << 16))
        assert await submit(bus, tag, 0x1234, k, cands) == OKAY
    await bus.write(CFG, put_field(5, REGS.LMT_DL_CFG_FLIPS_MASK))
    assert get_field(await bus.rd(CFG), REGS.LMT_DL_CFG_FLIPS_MASK) == 5

    async def stream():
        for tag, _, llr_bytes in searches:
            await bus.send_packet(tag, llr_bytes, gap_every=7)

    cocotb.start_soon(stream())
    attempts = []
    for tag, flips, llr_bytes in searches:
        got = await collect_search(bus)
        dut._log.info("records %s", [[hex(w) for w in r] for r in got])
        check_records(got, expect_search(tag, k, cands, llr_bytes, 1, flips))
        attempts += [get_field(r[1], REGS.LMT_DL_HIT_ATTEMPT_MASK) for r in got[:-1]]
    assert len(set(attempts)) > 2 and max(attempts) > 3, f"attempts {attempts} miss a case"
    await ClockCycles(dut.clk, 4)
    assert flips_by_search(monitor.flips) == {1: {3}, 2: {8}}
    assert len(monitor.flips) == 2 * len(cands)
    for index, core_flips in enumerate(monitor.core_flips):
        for search, flips in core_flips:
            assert flips == searches[search - 1][1], f"core {index} took flips {flips} in search {search}"


@cocotb.test()
async def test_flips_invalid_header(dut):
    """A search submitted with CFG.flips above 8 has an invalid header: it decodes nothing,
    consumes its packet and returns an error summary, alone, behind a decoding search, and when
    closed for a missing packet. Eight is valid."""
    bus = await start(dut)
    monitor = TokenMonitor(dut)
    rng = random.Random(9)
    k = 64
    cands = [(108, 0), (216, 0), (108, 216)]
    invalid = REGS.LMT_DL_REC_HEADER_INVALID

    def error_summary(tag, flags=0):
        return [0xC0000000 | (tag << 16) | invalid | flags, len(cands), None, 0, 0, 0, 0, 0]

    for tag, flips in ((3, 9), (4, 15)):
        await bus.write(CFG, put_field(flips, REGS.LMT_DL_CFG_FLIPS_MASK))
        assert await submit(bus, tag, 1, k, cands) == OKAY
        await bus.send_packet(tag, [-5] * 8 * 60)
        check_records(await collect(bus, 1), [error_summary(tag)])
    assert await bus.rd(DROP_COUNT) == 0
    assert await bus.rd(ERR) == 0

    # an invalid search queued behind a valid one, CFG written between the submits
    llr_bytes = [rng.randint(-30, 30) for _ in range(8 * 60)]
    for _, off in cands:
        llr_bytes[off] = -6
    await bus.write(CFG, put_field(2, REGS.LMT_DL_CFG_FLIPS_MASK))
    assert await submit(bus, 5, 1, k, cands) == OKAY
    await bus.write(CFG, put_field(9, REGS.LMT_DL_CFG_FLIPS_MASK))
    assert await submit(bus, 6, 1, k, cands) == OKAY

    async def stream():
        await bus.send_packet(5, llr_bytes)
        await bus.send_packet(6, llr_bytes)

    cocotb.start_soon(stream())
    check_records(await collect_search(bus), expect_search(5, k, cands, llr_bytes, 0, 2))
    check_records(await collect(bus, 1), [error_summary(6)])

    # closed without its packet
    await bus.write(PKT_TIMEOUT, 0)
    assert await submit(bus, 7, 1, k, cands) == OKAY
    check_records(await collect(bus, 1), [error_summary(7, REGS.LMT_DL_REC_MISSING)])
    await bus.write(PKT_TIMEOUT, 0xFF)

    # the largest valid value decodes
    await bus.write(CFG, put_field(8, REGS.LMT_DL_CFG_FLIPS_MASK))
    await run_search(bus, 8, k, cands, llr_bytes, flips=8)
    assert await bus.rd(DROP_COUNT) == 0
    await ClockCycles(dut.clk, 4)
    # searches with an invalid header dispatch no token
    assert [flips for _, flips in monitor.flips] == [2] * len(cands) + [8] * len(cands), f"tokens {monitor.flips}"


@cocotb.test()
async def test_duplicate_table(dut):
    """Twelve hits over five distinct spans: earliest match in dispatch order, DUP_UNCHECKED past
    eight hits, duplicates of duplicates, and a table that starts empty in the next search."""
    bus = await start(dut)
    rng = random.Random(4)
    llr_bytes = [rng.randint(-30, 30) for _ in range(8 * 200)]
    for off in (0, 108, 216, 432, 648, 864, 1080):
        llr_bytes[off] = -9
    cands = [(216, 216), (108, 324), (216, 0), (216, 216), (108, 108), (216, 216), (216, 0),
             (324, 0), (216, 216), (108, 324), (216, 0), (216, 648), (216, 864), (216, 216),
             (216, 1080)]
    # a payload that matches two kept hits names the earlier one
    llr_bytes[324:432] = llr_bytes[108:216]
    await bus.write(CFG, 1 << 4)
    records = await run_search(bus, 1, 64, cands, llr_bytes)
    flags = [(r[0] >> 28) & 3 for r in records[:-1]]
    assert flags.count(1) >= 3 and flags.count(2) >= 3, f"flags {flags} miss a case"
    assert (records[-1][3] >> 16) & 0x7F == flags.count(2)

    # the next search starts with an empty table
    await run_search(bus, 2, 64, [(216, 0), (216, 216), (216, 0)], llr_bytes[:432 * 2])


@cocotb.test()
async def test_llr_reuse_rule(dut):
    """share_llr on a search-controller token exactly when the token before it, of the same search,
    has its span, and on a core's token exactly when that core's token before it, of the same search,
    had the span."""
    bus = await start(dut)
    monitor = TokenMonitor(dut)
    rng = random.Random(5)
    llr_bytes = [rng.randint(-30, 30) for _ in range(8 * 120)]
    searches = [
        (1, [(216, 0), (108, 108), (216, 0), (216, 0), (432, 216), (432, 216), (108, 540), (432, 216),
             (40, 0), (432, 216)]),
        # the same tag and the same first span as the last token of the search before
        (1, [(432, 216), (432, 216), (108, 600)]),
        (2, [(432, 216), (108, 0), (108, 0), (108, 0)]),
    ]
    expected = []
    for tag, cands in searches:
        await run_search(bus, tag, 64, cands, llr_bytes)
        expected += expect_shares(64, cands, len(llr_bytes))
    await ClockCycles(dut.clk, 4)
    assert monitor.tokens == expected
    assert sum(map(len, monitor.core_tokens)) == len(expected)
    monitor.check_core_shares()


@cocotb.test()
async def test_summary_waits_for_room(dut):
    """Seventeen hits while software is away: sixteen fill the result queue and the last one and
    the summary wait for room, but the search cycles stop when the last result is back."""
    bus = await start(dut)
    rng = random.Random(6)
    cands = [(108, 108 * index) for index in range(17)]
    llr_bytes = [rng.randint(-30, 30) for _ in range(108 * 17 + 4)]
    for _, off in cands:
        llr_bytes[off] = -5
    assert await submit(bus, 3, 1, 64, cands) == OKAY
    await bus.send_packet(3, llr_bytes)
    stall = 6000
    await ClockCycles(dut.clk, stall)
    status = await bus.rd(STATUS)
    assert (status >> 8) & 0x1F == 16 and status & 0x3 == 1, f"STATUS {status:#x}"
    got = await collect(bus, 18)
    check_records(got, expect_search(3, 64, cands, llr_bytes, 0))
    assert got[-1][2] < stall // 2, f"search cycles {got[-1][2]} include the wait for room"



class CycleLog:
    """Cycles of first and last beats, of summaries entering the result queue (the job queue's pop) and of the
    last beat of each core result. Cycle n is the one that ends at the n-th rising edge after the log starts."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.first = []
        self.last = []
        self.summaries = []
        self.results = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        starting = True
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if dut.s_axis_tvalid.value and dut.s_axis_tready.value:
                if starting:
                    self.first.append(self.cycle)
                starting = bool(dut.s_axis_tlast.value)
                if starting:
                    self.last.append(self.cycle)
            if dut.csr_fe_jobq_pop.value:
                self.summaries.append(self.cycle)
            if dut.core_fe_res_valid.value and dut.fe_core_res_ready.value and dut.core_fe_res_last.value:
                self.results.append(self.cycle)


async def send_beats(dut, tag, beats, value, gap=0):
    """A packet of beats beats, every LLR value, with gap idle cycles after each beat."""
    word = sum((value & 0xFF) << (8 * lane) for lane in range(8))
    for index in range(beats):
        dut.s_axis_tdata.value = word
        dut.s_axis_tuser.value = tag if index == 0 else 0
        dut.s_axis_tlast.value = int(index == beats - 1)
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.s_axis_tready.value:
                break
        dut.s_axis_tvalid.value = 0
        if gap:
            await ClockCycles(dut.clk, gap)


async def summary_of(bus):
    while True:
        words = await pop_record(bus)
        if words[0] & 0x40000000:
            return words


@cocotb.test()
async def test_search_cycles(dut):
    """Search cycles end in the first cycle in which the search is the oldest and done. A packet has ended from
    the cycle after its last beat, a result that gives a hit has returned in the cycle after its last beat (its
    duplicate check), and one that gives none in its last beat."""
    bus = await start(dut)
    log = CycleLog(dut)

    async def alone(name, tag, k, cands, beats, value=5, gap=0, crc=24):
        results = len(log.results)
        assert await submit(bus, tag, 1, k, cands, crc=crc) == OKAY
        await send_beats(dut, tag, beats, value, gap)
        words = await summary_of(bus)
        return name, words[2], log.first[-1], max([log.last[-1] + 1] + log.results[results:])

    # searches that decode nothing, or whose results are in before the packet ends
    cases = []
    for beats in (1, 5, 20):
        cases.append(await alone(f"invalid header, {beats} beats", 0x30, 80, [(80, 0)], beats, crc=16))
    cases.append(await alone("invalid header with gaps", 0x30, 80, [(80, 0)], 6, gap=2, crc=16))
    cases.append(await alone("E below K", 0x31, 80, [(60, 0)], 5))
    cases.append(await alone("span past the packet", 0x32, 64, [(64, 8000)], 5))
    cases.append(await alone("span past a slow packet", 0x33, 64, [(64, 0), (64, 8000)], 20, gap=10))
    for name, cycles, first, done in cases:
        assert cycles == done - first, f"{name}: search cycles {cycles}, expected {done - first}"

    # results after the last beat
    for value, hit in ((-5, 1), (5, 0)):
        assert await submit(bus, 0x34, 1, 64, [(64, 0)]) == OKAY
        await send_beats(dut, 0x34, 8, value)
        words = await summary_of(bus)
        returned = log.results[-1] + hit
        assert log.last[-1] < log.results[-1], "the result came before the last beat"
        assert words[2] == returned - log.first[-1], \
            f"hit {hit}: search cycles {words[2]}, expected {returned - log.first[-1]}"

    # searches that decode nothing behind one that decodes past their last beat
    for name, k, cands, crc in (("invalid header", 80, [(80, 0)], 16), ("E below K", 80, [(60, 0)], 24),
                                ("span past the packet", 64, [(64, 8000)], 24)):
        assert await submit(bus, 0x40, 1, 64, [(64, 0), (64, 0), (64, 0)]) == OKAY
        assert await submit(bus, 0x41, 1, k, cands, crc=crc) == OKAY
        await send_beats(dut, 0x40, 8, 5)
        await send_beats(dut, 0x41, 2, 5)
        await summary_of(bus)
        words = await summary_of(bus)
        ahead = log.summaries[-2]
        assert log.last[-1] + 1 < ahead + 1, f"{name}: the summary ahead came before the last beat"
        assert words[2] == ahead + 1 - log.first[-1], \
            f"{name} behind a search: search cycles {words[2]}, expected {ahead + 1 - log.first[-1]}"

def test_dl_frontend():
    from cocotb_tools.runner import get_results

    import build

    sources = [ROOT / "rtl" / name for name in (
        "lmt_pkg.sv", "lmt_ram_1p.sv", "lmt_ram_2p.sv", "lmt_reset_sync.sv", "lmt_fifo.sv",
        "lmt_dl_pkg.sv", "lmt_llr_buffer.sv", "lmt_csr_dl.sv", "lmt_llr_ingest.sv",
        "lmt_search_cand.sv", "lmt_search_order.sv", "lmt_search_issue.sv", "lmt_search_rec.sv",
        "lmt_search_dup.sv",
        "lmt_search_ctrl.sv", "lmt_core_dispatch.sv", "lmt_llr_port.sv", "lmt_dl.sv",
        "chk/lmt_csr_dl_chk.sv", "chk/lmt_llr_ingest_chk.sv", "chk/lmt_search_ctrl_chk.sv",
        "chk/lmt_core_dispatch_chk.sv", "chk/lmt_llr_port_chk.sv", "chk/lmt_fifo_chk.sv", "chk/lmt_dl_chk.sv")]
    sources.insert(5, HERE / "lmt_core_stub.sv")
    build_dir = ROOT / "build" / "unit_dl_frontend"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit("lmt_dl", sources, build_args=build.UNIT_ARGS + ["-Wno-lint", "-Wno-style"],
                               public=build.PUBLIC + [HERE / "public_frontend.vlt"])
    results = runner.test(hdl_toplevel="lmt_dl", test_module="test_dl_frontend", test_dir=build_dir,
                          results_xml=str(build_dir / "results.xml"), build_dir=runner.build_dir,
                          plusargs=build.init_plusargs("dl_frontend"),
                          extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])})
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} downlink front-end tests failed"
