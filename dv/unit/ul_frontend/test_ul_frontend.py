"""Bring-up test of the uplink front end: registers, ring walk, writeback and halts, with the core played by the testbench."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tb"))

from regs import REGS  # noqa: E402
from ul_layout import triangle_layout  # noqa: E402
from watchdog import Watchdog  # noqa: E402

CLOCK_PS = 10_000
WATCHDOG_CYCLES = 300_000

REG = dict(ID=0x000, VERSION=0x004, CAPS=0x008, STATUS=0x00C, ERR=0x010, IRQ_STATUS=0x014,
           IRQ_ENABLE=0x018, CTRL=0x01C, RING_BASE=0x020, RING_SIZE=0x024, PROD_IDX=0x028,
           CONS_IDX=0x02C)
OKAY, SLVERR = 0, 2

# lmt_job_t and lmt_res_hdr_t, most significant field first
JOB = [("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("e", 14), ("llr_base", 13), ("crc", 2),
       ("crc_ilv", 1), ("rnti", 16), ("list_log2", 2), ("early_stop", 1), ("pm_gap_min", 10),
       ("bit_ilv", 1), ("share_llr", 1), ("flips", 4)]
RES_HDR = [("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("a_len", 10), ("status", 2),
           ("pm_gap", 10), ("cycles", 16), ("attempt", 4)]
FLIPS_MAX = 8


def pack(fields, values):
    word = 0
    for name, size in fields:
        word = (word << size) | (values.get(name, 0) & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


BANK_DEPTH = 1152


def sat6(byte):
    value = byte - 256 if byte >= 128 else byte
    return max(-31, min(31, value))


class Memory:
    """Byte memory behind an AXI4 subordinate with random stalls, any ID order and error windows."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.data = {}
        self.read_errors = set()
        self.write_errors = set()
        self.writes = []
        self.reads = []
        self.stall = 0.3

    def word(self, address):
        return self.data.get(address & ~7, 0)

    def put_bytes(self, address, payload):
        for offset, byte in enumerate(payload):
            addr = address + offset
            word = self.word(addr)
            shift = 8 * (addr & 7)
            self.data[addr & ~7] = (word & ~(0xFF << shift)) | (byte << shift)

    def put_word(self, address, value):
        self.data[address & ~7] = value & ((1 << 64) - 1)

    def ready(self):
        return 0 if self.rng.random() < self.stall else 1

    async def run(self):
        dut = self.dut
        pending = {}
        aw_queue = deque()
        w_beats = []
        b_queue = deque()
        beat = None
        b_now = None
        while True:
            await FallingEdge(dut.clk)
            dut.m_axi_arready.value = self.ready()
            dut.m_axi_awready.value = self.ready()
            dut.m_axi_wready.value = self.ready()
            # read data, one burst at a time per ID, IDs in any order
            if beat is None:
                dut.m_axi_rvalid.value = 0
                heads = [ident for ident, queue in pending.items() if queue]
                if heads and self.rng.random() > self.stall:
                    ident = self.rng.choice(heads)
                    burst = pending[ident][0]
                    address = burst[0] + 8 * burst[2]
                    burst[2] += 1
                    last = burst[2] == burst[1]
                    if last:
                        pending[ident].popleft()
                    beat = True
                    dut.m_axi_rid.value = ident
                    dut.m_axi_rdata.value = self.word(address)
                    dut.m_axi_rresp.value = SLVERR if (address & ~7) in self.read_errors else OKAY
                    dut.m_axi_rlast.value = int(last)
                    dut.m_axi_rvalid.value = 1
            if b_now is None:
                dut.m_axi_bvalid.value = 0
                if b_queue and self.rng.random() > self.stall:
                    b_now = b_queue.popleft()
                    dut.m_axi_bid.value = 0
                    dut.m_axi_bresp.value = b_now
                    dut.m_axi_bvalid.value = 1
            await Timer(1, unit="ns")
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                ident = int(dut.m_axi_arid.value)
                address = int(dut.m_axi_araddr.value)
                length = int(dut.m_axi_arlen.value) + 1
                self.reads.append((ident, address, length))
                pending.setdefault(ident, deque()).append([address, length, 0])
            if beat is not None and int(dut.m_axi_rready.value):
                beat = None
            if b_now is not None and int(dut.m_axi_bready.value):
                b_now = None
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                aw_queue.append((int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value)))
            while aw_queue and any(last for _, last in w_beats):
                address, length = aw_queue.popleft()
                burst = w_beats[:length]
                del w_beats[:length]
                assert burst[-1][1] == 1 and all(not last for _, last in burst[:-1]), "wlast misplaced"
                error = any((address + 8 * i) in self.write_errors for i in range(length))
                if not error:
                    for i, (value, _) in enumerate(burst):
                        self.put_word(address + 8 * i, value)
                self.writes.append((address, [value for value, _ in burst], error))
                b_queue.append(SLVERR if error else OKAY)


class Core:
    """Stands in for lmt_core: takes tokens, reads the job's LLRs and returns a made-up result."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.results = deque()
        self.jobs = []
        self.tokens = []
        self.tails = []

    @staticmethod
    def outcome(job, llrs):
        seed = hash((job["k"], tuple(llrs))) & 0xFFFFFFFF
        local = random.Random(seed)
        a_len = job["k"] - (6 if job["crc"] == 0 else 11)
        words = [local.getrandbits(64) for _ in range((a_len + 63) // 64)]
        header = dict(id=job["id"], k=job["k"], a_len=a_len, status=local.randint(0, 1),
                      pm_gap=local.randint(0, 1023), cycles=local.randint(0, 65535),
                      attempt=local.randint(0, job["flips"]))
        return header, words

    async def run(self):
        dut = self.dut
        dut.core_fe_job_ready.value = 0
        dut.core_buf_rd_en.value = 0
        dut.core_fe_llr_done.value = 0
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < 0.3)
            dut.core_fe_job_ready.value = ready
            await Timer(1, unit="ns")
            if not (ready and int(dut.fe_core_job_valid.value)):
                continue
            await FallingEdge(dut.clk)
            dut.core_fe_job_ready.value = 0
            job = unpack(JOB, int(dut.fe_core_job.value))
            self.tokens.append(job)
            llrs = []
            if job["bit_ilv"]:
                places, words = triangle_layout(job["e"])
                assert words <= BANK_DEPTH
            else:
                words = (job["e"] + 7) // 8
            # the token comes at validation, the LLRs follow
            while int(dut.fe_core_llr_loaded.value) < job["e"]:
                await FallingEdge(dut.clk)
            # read data arrives one cycle after its address
            for address in range(words + 1):
                if address > 0:
                    word = int(dut.buf_core_rd_llr.value)
                    for bank in range(8):
                        value = (word >> (6 * bank)) & 0x3F
                        llrs.append(value - 64 if value >= 32 else value)
                if address < words:
                    dut.core_buf_rd_en.value = 0xFF
                    dut.core_buf_rd_addr.value = sum(address << (11 * b) for b in range(8))
                else:
                    dut.core_buf_rd_en.value = 0
                await FallingEdge(dut.clk)
            if job["bit_ilv"]:
                llrs = [llrs[8 * address + bank] for bank, address in places]
                self.tails.append([])
            else:
                self.tails.append(llrs[job["e"]:])
                llrs = llrs[: job["e"]]
            dut.core_fe_llr_done.value = 1
            dut.core_fe_llr_done_id.value = job["id"]
            await FallingEdge(dut.clk)
            dut.core_fe_llr_done.value = 0
            self.jobs.append((job, llrs))
            self.results.append(self.outcome(job, llrs))

    async def send(self):
        dut = self.dut
        dut.core_fe_res_valid.value = 0
        while True:
            await FallingEdge(dut.clk)
            if not self.results or self.rng.random() < 0.5:
                continue
            header, words = self.results.popleft()
            await ClockCycles(dut.clk, self.rng.randint(0, 30), rising=False)
            for index, word in enumerate(words):
                dut.core_fe_res_valid.value = 1
                dut.core_fe_res_hdr.value = pack(RES_HDR, header)
                dut.core_fe_res_data.value = word
                dut.core_fe_res_last.value = int(index == len(words) - 1)
                while True:
                    await Timer(1, unit="ns")
                    taken = int(dut.fe_core_res_ready.value)
                    await FallingEdge(dut.clk)
                    if taken:
                        break
            dut.core_fe_res_valid.value = 0


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory(dut, self.rng)
        self.core = Core(dut, self.rng)
        self.ring_base = 0x1000
        self.size = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.watchdog = Watchdog(CLOCK_PS, WATCHDOG_CYCLES)
        for name in ["s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid",
                     "s_axil_rready", "m_axi_arready", "m_axi_rvalid", "m_axi_awready",
                     "m_axi_wready", "m_axi_bvalid", "s_axil_awprot", "s_axil_arprot"]:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        self.launch()
        await ClockCycles(dut.clk, 4)

    def launch(self):
        self.tasks = [cocotb.start_soon(self.mem.run()), cocotb.start_soon(self.core.run()),
                      cocotb.start_soon(self.core.send())]

    async def reset(self):
        """Resets the block and its AXI peers in mid-traffic; the peers forget what was in flight."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for task in self.tasks:
            task.cancel()
        for name in ["m_axi_rvalid", "m_axi_bvalid", "core_fe_res_valid", "core_fe_job_ready",
                     "core_fe_llr_done", "core_buf_rd_en", "s_axil_awvalid", "s_axil_wvalid",
                     "s_axil_arvalid"]:
            getattr(dut, name).value = 0
        data = self.mem.data
        self.mem = Memory(dut, self.rng)
        self.mem.data = data
        self.core = Core(dut, self.rng)
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        self.launch()

    async def write(self, offset, value, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = offset
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = strobe
        aw, w = 1, 1
        dut.s_axil_awvalid.value = aw
        dut.s_axil_wvalid.value = w
        while aw or w:
            fire_aw = aw and int(dut.s_axil_awready.value)
            fire_w = w and int(dut.s_axil_wready.value)
            await FallingEdge(dut.clk)
            if fire_aw:
                aw = 0
            if fire_w:
                w = 0
            dut.s_axil_awvalid.value = aw
            dut.s_axil_wvalid.value = w
        dut.s_axil_bready.value = 1
        while True:
            valid = int(dut.s_axil_bvalid.value)
            response = int(dut.s_axil_bresp.value)
            await FallingEdge(dut.clk)
            if valid:
                break
        dut.s_axil_bready.value = 0
        return response

    async def read(self, offset, with_response=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_araddr.value = offset
        dut.s_axil_arvalid.value = 1
        while True:
            fire = int(dut.s_axil_arready.value)
            await FallingEdge(dut.clk)
            if fire:
                break
        dut.s_axil_arvalid.value = 0
        dut.s_axil_rready.value = 1
        while True:
            valid = int(dut.s_axil_rvalid.value)
            data = int(dut.s_axil_rdata.value)
            response = int(dut.s_axil_rresp.value)
            await FallingEdge(dut.clk)
            if valid:
                break
        dut.s_axil_rready.value = 0
        return (data, response) if with_response else data

    def descriptor(self, index, k, e, crc=11, ilv=0, list_log2=0, tag=None, llr_addr=None,
                   llr_errors=False, misalign=False, flips=0):
        """Writes descriptor index, its LLRs and returns what the job must produce."""
        tag = self.rng.getrandbits(16) if tag is None else tag
        llr_addr = 0x40000 + 0x4000 * index + 8 * self.rng.randint(0, 600) if llr_addr is None else llr_addr
        if misalign:
            llr_addr += 4
        result = 0x80000 + 0x2000 * index + 8 * self.rng.choice([0, 3, 500, 505, 510, 511])
        status = 0xC0000 + 16 * index
        base = self.ring_base + 32 * index
        self.mem.put_word(base, k | (e << 16) | (crc << 32) | (ilv << 36) | (list_log2 << 40) | (tag << 48)
                          | (flips << REGS.LMT_UL_DESC_FLIPS_SHIFT))
        self.mem.put_word(base + 8, llr_addr)
        self.mem.put_word(base + 16, result | self.rng.randint(0, 7))
        self.mem.put_word(base + 24, status | self.rng.randint(0, 7))
        llrs = bytes(self.rng.getrandbits(8) for _ in range(e))
        self.mem.put_bytes(llr_addr, llrs)
        if llr_errors:
            self.mem.read_errors.add((llr_addr + 8 * self.rng.randrange((e + 7) // 8)) & ~7)
        a_len = k - crc if crc in (6, 11) else 0
        valid = ((crc == 6 and 12 <= a_len <= 19) or (crc == 11 and 20 <= a_len <= 1012)) \
            and k <= e <= 8192 and flips <= FLIPS_MAX and not misalign
        if not valid:
            code = 0x10
        elif a_len >= 1013 or (a_len >= 360 and e >= 1088):
            code = 0x11
        elif llr_errors:
            code = 0x20
        else:
            code = None
        return dict(index=index, k=k, e=e, crc=crc, a_len=a_len, tag=tag, code=code,
                    llrs=[sat6(b) for b in llrs], result=result, status=status,
                    list_log2=list_log2, ilv=ilv, flips=flips, llr_addr=llr_addr)

    def check_job(self, job, results):
        """Compares result record and status word of one job with the expectation."""
        mem = self.mem
        if job["code"] is None:
            header, words = results[job["index"]]
            code = 0 if header["status"] == 0 else 1
            word0 = code | (header["pm_gap"] << 16) | (header["cycles"] << 32) | (job["a_len"] << 48) \
                | (header["attempt"] << REGS.LMT_UL_RES_ATTEMPT_SHIFT)
            assert mem.word(job["result"]) == word0, f"job {job['index']}: word 0 {mem.word(job['result']):#x} != {word0:#x}"
            for i, word in enumerate(words):
                bits = min(64, job["a_len"] - 64 * i)
                expected = word & ((1 << bits) - 1)
                got = mem.word(job["result"] + 8 * (i + 1))
                assert got == expected, f"job {job['index']}: payload word {i} {got:#x} != {expected:#x}"
        else:
            code = job["code"]
            assert mem.word(job["result"]) == code, f"job {job['index']}: word 0 {mem.word(job['result']):#x}"
        status = 1 | (code << 8) | (job["index"] << 16) | (job["tag"] << 48)
        assert mem.word(job["status"]) == status, f"job {job['index']}: status {mem.word(job['status']):#x} != {status:#x}"

    def core_results(self, jobs):
        """Result of each decoded job, by ring index, from what the stand-in core read."""
        # jobs with an LLR read error reach the core too, and their results are dropped
        decoded = [job for job in jobs if job["code"] in (None, 0x20)]
        assert len(self.core.jobs) >= len(decoded)
        results = {}
        for job, (token, llrs) in zip(decoded, self.core.jobs[-len(decoded):] if decoded else []):
            if job["code"] is not None:
                continue
            assert token["k"] == job["k"] and token["e"] == job["e"]
            assert token["crc"] == (0 if job["crc"] == 6 else 1)
            assert token["list_log2"] == job["list_log2"] and token["bit_ilv"] == job["ilv"]
            assert token["flips"] == job["flips"], f"job {job['index']}: token flips {token['flips']}"
            assert llrs == job["llrs"], f"job {job['index']}: LLR buffer content differs"
            results[job["index"]] = Core.outcome(token, llrs)
        return results

    def debug(self):
        fetch = self.dut.u_axi_mgr.u_fetch
        wb = self.dut.u_axi_mgr.u_writeback
        names = ["desc_state_q", "load_state_q", "outst_q", "req_left_q", "rx_beat_q", "buf_busy_q",
                 "tok_valid_q", "desc_stop_q", "fetch_idx_q"]
        text = {name: int(getattr(fetch, name).value) for name in names}
        text["wb_state"] = int(wb.state_q.value)
        text["flush"] = int(wb.flush_q.value)
        text["arvalid"] = int(self.dut.m_axi_arvalid.value)
        text["arready"] = int(self.dut.m_axi_arready.value)
        text["rvalid"] = int(self.dut.m_axi_rvalid.value)
        return text

    async def wait_cons(self, value, limit=40000):
        for _ in range(limit // 20):
            if await self.read(REG["CONS_IDX"]) == value:
                return
            await ClockCycles(self.dut.clk, 20)
        cons = await self.read(REG["CONS_IDX"])
        status = await self.read(REG["STATUS"])
        raise AssertionError(f"CONS_IDX {cons} did not reach {value}, STATUS {status:#x}, "
                             f"{len(self.core.jobs)} jobs at the core, reads {self.mem.reads[:6]}, "
                             f"writes {self.mem.writes[:4]}, {self.debug()}")


@cocotb.test()
async def registers(dut):
    bench = Bench(dut, 1)
    await bench.start()
    assert await bench.read(REG["ID"]) == 0x4C4D5455
    assert await bench.read(REG["VERSION"]) == REGS.LMT_VERSION_VALUE == 0x00010002
    assert await bench.read(REG["CAPS"]) == REGS.LMT_CAPS_UL == 0x838A
    assert (REGS.LMT_CAPS_UL & REGS.LMT_CAPS_FLIPS_MASK) >> REGS.LMT_CAPS_FLIPS_SHIFT == 8
    assert await bench.read(0x030, True) == (0, SLVERR)
    assert await bench.read(REG["ERR"]) == 0x2
    assert await bench.write(REG["ERR"], 0x2) == OKAY
    assert await bench.read(REG["ERR"]) == 0
    assert await bench.write(0x400, 1) == SLVERR
    assert await bench.read(REG["ERR"]) == 0x2
    assert await bench.write(REG["ID"], 0) == OKAY
    assert await bench.write(REG["RING_BASE"], 0x12345677) == OKAY
    assert await bench.read(REG["RING_BASE"]) == 0x12345660
    assert await bench.write(REG["RING_BASE"], 0xFFFFFFFF, strobe=0x2) == OKAY
    assert await bench.read(REG["RING_BASE"]) == 0x1234FF60
    assert await bench.write(REG["RING_SIZE"], 8) == OKAY
    assert await bench.write(REG["PROD_IDX"], 8) == SLVERR
    assert await bench.read(REG["ERR"]) == 0x6
    assert await bench.write(REG["PROD_IDX"], 7) == OKAY
    assert await bench.read(REG["PROD_IDX"]) == 7
    assert await bench.write(REG["CTRL"], 1, strobe=0) == OKAY
    assert await bench.read(REG["CTRL"]) == 0
    assert await bench.write(REG["IRQ_ENABLE"], 0xFF) == OKAY
    assert await bench.read(REG["IRQ_ENABLE"]) == 3
    assert int(dut.irq.value) == 0
    # ring registers refuse writes while enabled
    bench.mem.put_word(0x12340000, 0)
    assert await bench.write(REG["PROD_IDX"], 0) == OKAY
    assert await bench.write(REG["CTRL"], 1) == OKAY
    assert await bench.write(REG["RING_SIZE"], 4) == SLVERR
    assert await bench.read(REG["RING_SIZE"]) == 8
    assert await bench.read(REG["STATUS"]) == 1
    assert await bench.write(REG["CTRL"], 0) == OKAY
    assert await bench.write(REG["RING_SIZE"], 4) == OKAY


async def setup_ring(bench, size):
    bench.size = size
    assert await bench.write(REG["RING_BASE"], bench.ring_base) == OKAY
    assert await bench.write(REG["RING_SIZE"], size) == OKAY
    assert await bench.write(REG["IRQ_ENABLE"], 3) == OKAY
    assert await bench.write(REG["CTRL"], 1) == OKAY


@cocotb.test()
async def ring_walk(dut):
    bench = Bench(dut, 2)
    await bench.start()
    await setup_ring(bench, 16)
    rng = bench.rng
    jobs = [
        bench.descriptor(0, k=120, e=1600),
        bench.descriptor(1, k=20, e=100, crc=6),
        bench.descriptor(2, k=30, e=100),
        bench.descriptor(3, k=371, e=1600),
        bench.descriptor(4, k=370, e=1600, ilv=1),
        bench.descriptor(5, k=1023, e=1060, list_log2=3),
        bench.descriptor(6, k=200, e=333, llr_errors=True),
        bench.descriptor(7, k=64, e=64, misalign=True),
        bench.descriptor(8, k=64, e=8193),
        bench.descriptor(9, k=512, e=1060),
        bench.descriptor(10, k=25, e=8192, crc=6),
        bench.descriptor(11, k=370, e=1087),
    ]
    for _ in range(2):
        index = len(jobs)
        k = rng.randint(31, 300)
        jobs.append(bench.descriptor(index, k=k, e=rng.randint(k, 2000)))
    # doorbell in two steps, the second during the first fetches
    assert await bench.write(REG["PROD_IDX"], 5) == OKAY
    await ClockCycles(dut.clk, 300)
    assert await bench.write(REG["PROD_IDX"], len(jobs)) == OKAY
    await bench.wait_cons(len(jobs), 200000)
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)
    # status words strictly in ring order, each after its record
    status_order = [w[0] for w in bench.mem.writes if 0xC0000 <= w[0] < 0xD0000]
    assert status_order == [job["status"] for job in jobs]
    assert await bench.read(REG["IRQ_STATUS"]) & 1
    assert int(dut.irq.value) == 1
    # no burst of the LLR reads crosses 4 KB, descriptors one at a time
    for ident, address, length in bench.mem.reads:
        assert (address & 0xFFF) + 8 * length <= 4096
    assert await bench.read(REG["STATUS"]) == 1


@cocotb.test()
async def halts_and_restart(dut):
    bench = Bench(dut, 3)
    await bench.start()
    await setup_ring(bench, 8)
    mem = bench.mem
    jobs = [bench.descriptor(i, k=100 + i, e=400) for i in range(6)]
    # descriptor read error at index 2
    bad_desc = bench.ring_base + 32 * 2 + 8
    mem.read_errors.add(bad_desc)
    assert await bench.write(REG["PROD_IDX"], 6) == OKAY
    await bench.wait_cons(2)
    await ClockCycles(dut.clk, 200)
    assert await bench.read(REG["STATUS"]) == (1 | 4 | (1 << 4) | (2 << 16))
    assert await bench.read(REG["ERR"]) & 1
    assert await bench.read(REG["IRQ_STATUS"]) & 2
    assert await bench.read(REG["CONS_IDX"]) == 2
    mem.read_errors.clear()
    # result write error at index 3
    mem.write_errors.add(jobs[3]["result"])
    assert await bench.write(REG["CTRL"], 3) == OKAY
    await bench.wait_cons(3)
    await ClockCycles(dut.clk, 3000)
    status = await bench.read(REG["STATUS"])
    assert status & 0xFFFF00F6 == (4 | (2 << 4) | (3 << 16)), f"STATUS {status:#x}"
    assert mem.word(jobs[3]["status"]) == 0
    mem.write_errors.clear()
    # status write error at index 4
    mem.write_errors.add(jobs[4]["status"])
    assert await bench.write(REG["CTRL"], 3) == OKAY
    await bench.wait_cons(4)
    await ClockCycles(dut.clk, 3000)
    status = await bench.read(REG["STATUS"])
    assert status & 0xFFFF00F6 == (4 | (3 << 4) | (4 << 16)), f"STATUS {status:#x}"
    mem.write_errors.clear()
    assert await bench.write(REG["CTRL"], 3) == OKAY
    await bench.wait_cons(6)
    tail = bench.core.jobs[-2:]
    results = {}
    for job, (token, llrs) in zip(jobs[4:], tail):
        assert llrs == job["llrs"]
        results[job["index"]] = Core.outcome(token, llrs)
    for job in jobs[4:]:
        bench.check_job(job, results)
    status = await bench.read(REG["STATUS"])
    assert status == 1, f"STATUS {status:#x}"


@cocotb.test()
async def reset_in_traffic(dut):
    bench = Bench(dut, 4)
    await bench.start()
    await setup_ring(bench, 8)
    jobs = [bench.descriptor(i, k=60 + 40 * i, e=1500) for i in range(4)]
    assert await bench.write(REG["PROD_IDX"], 4) == OKAY
    await ClockCycles(dut.clk, 700)
    await bench.reset()
    assert int(dut.irq.value) == 0
    for name, value in [("STATUS", 0), ("CONS_IDX", 0), ("PROD_IDX", 0), ("CTRL", 0), ("ERR", 0),
                        ("IRQ_STATUS", 0), ("RING_SIZE", 0)]:
        got = await bench.read(REG[name])
        assert got == value, f"{name} {got:#x} after reset"
    for job in jobs:
        for address in (job["result"], job["status"]):
            bench.mem.put_word(address, 0)
    await setup_ring(bench, 8)
    assert await bench.write(REG["PROD_IDX"], 4) == OKAY
    await bench.wait_cons(4, 100000)
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)


@cocotb.test()
async def ilv_layout(dut):
    """ilv = 1 jobs at E = 8,192, 7,801, small and random E land in the triangle layout; R waits on bank collisions."""
    bench = Bench(dut, 6)
    await bench.start()
    await setup_ring(bench, 16)
    sizes = [8192, 7801, 18, 25, 32, 91, 1600, 1060] + [bench.rng.randint(18, 8192) for _ in range(6)]
    jobs = []
    for index, e in enumerate(sizes):
        k = min(e, bench.rng.randint(31, 300))
        jobs.append(bench.descriptor(index, k=k, e=e, ilv=1))
    jobs.append(bench.descriptor(len(jobs), k=64, e=500))
    assert await bench.write(REG["PROD_IDX"], len(jobs)) == OKAY
    await bench.wait_cons(len(jobs), 400000)
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)


@cocotb.test()
async def reset_mid_fetch(dut):
    """Resets while an interleaved job's LLRs stream in and while results are written back."""
    bench = Bench(dut, 7)
    await bench.start()
    await setup_ring(bench, 8)
    jobs = [bench.descriptor(0, k=120, e=8192, ilv=1), bench.descriptor(1, k=64, e=700)]
    assert await bench.write(REG["PROD_IDX"], 2) == OKAY
    for _ in range(2000):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.fe_core_llr_loaded.value) >= 1000:
            break
    assert 0 < int(bench.dut.fe_core_llr_loaded.value) < 8192, "reset not in mid-fetch"
    await bench.reset()
    await setup_ring(bench, 8)
    for job in jobs:
        for address in (job["result"], job["status"]):
            bench.mem.put_word(address, 0)
    assert await bench.write(REG["PROD_IDX"], 2) == OKAY
    await bench.wait_cons(2, 100000)
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)

    # reset while the writeback has records in flight
    more = [bench.descriptor(2 + i, k=40 + 10 * i, e=300) for i in range(4)]
    assert await bench.write(REG["PROD_IDX"], 6) == OKAY
    for _ in range(20000):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.m_axi_awvalid.value):
            break
    assert int(bench.dut.m_axi_awvalid.value), "no write-back to reset in"
    await bench.reset()
    await setup_ring(bench, 8)
    again = [bench.descriptor(i, k=40 + 10 * i, e=300) for i in range(4)]
    assert await bench.write(REG["PROD_IDX"], 4) == OKAY
    await bench.wait_cons(4, 100000)
    results = bench.core_results(again)
    for job in again:
        bench.check_job(job, results)


@cocotb.test()
async def last_beat_mask(dut):
    """Buffer entries past E in a job's last beat keep the previous job's LLRs."""
    bench = Bench(dut, 5)
    await bench.start()
    await setup_ring(bench, 8)
    jobs = []
    for index, e in enumerate([1000, 997, 893, 450, 131, 47, 33]):
        llr_addr = 0x40000 + 0x4000 * index
        jobs.append(bench.descriptor(index, k=31, e=e, llr_addr=llr_addr))

        # the bytes after E in memory differ from what the buffer holds there
        if index:
            previous = jobs[-2]["llrs"]
            for position in range(e, 8 * ((e + 7) // 8)):
                bench.mem.put_bytes(llr_addr + position, [1 if previous[position] != 1 else 2])
    assert await bench.write(REG["PROD_IDX"], len(jobs)) == OKAY
    await bench.wait_cons(len(jobs))
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)
    for previous, job, tail in zip(jobs, jobs[1:], bench.core.tails[1:]):
        expected = previous["llrs"][job["e"]:job["e"] + len(tail)]
        assert tail == expected, f"job {job['index']}: entries past E = {job['e']} were written, {tail} != {expected}"


@cocotb.test()
async def flips_descriptor(dut):
    """flips from descriptor word 0 reaches the token, the result record carries the attempt, and
    a descriptor with flips above 8 is invalid: status 0x10, no token and no LLR read."""
    bench = Bench(dut, 9)
    await bench.start()
    await setup_ring(bench, 16)
    rng = bench.rng
    jobs = []
    for index, flips in enumerate([0, 8, 9, 3, 15, 1, 8, 12, 5, 10, 8, 2]):
        k = rng.randint(31, 300)
        jobs.append(bench.descriptor(index, k=k, e=rng.randint(k, 1500), flips=flips))
    # an invalid flips value is reported before an LLR error, and a job whose LLRs failed reports attempt 0
    jobs.append(bench.descriptor(len(jobs), k=120, e=400, flips=11, llr_errors=True))
    jobs.append(bench.descriptor(len(jobs), k=120, e=400, flips=8, llr_errors=True))
    jobs.append(bench.descriptor(len(jobs), k=20, e=100, crc=6, flips=7, ilv=1))
    assert await bench.write(REG["PROD_IDX"], len(jobs)) == OKAY
    await bench.wait_cons(len(jobs), 200000)
    results = bench.core_results(jobs)
    for job in jobs:
        bench.check_job(job, results)
    invalid = [job for job in jobs if job["flips"] > FLIPS_MAX]
    assert all(job["code"] == 0x10 for job in invalid)
    assert len(bench.core.tokens) == len(jobs) - len(invalid)
    assert [token["flips"] for token in bench.core.tokens] == [job["flips"] for job in jobs
                                                                if job["flips"] <= FLIPS_MAX]
    for job in invalid:
        first, last = job["llr_addr"] & ~7, job["llr_addr"] + job["e"]
        for ident, address, length in bench.mem.reads:
            assert ident == 0 or address + 8 * length <= first or address >= last, (
                f"job {job['index']}: LLRs read at {address:#x}")
    attempts = [header["attempt"] for header, _ in results.values()]
    assert max(attempts) > 0, "no result with a retry"


def test_ul_frontend():
    from cocotb_tools.runner import get_results

    import build

    sources = [
        ROOT / "rtl" / "lmt_pkg.sv",
        ROOT / "rtl" / "lmt_ul_pkg.sv",
        ROOT / "rtl" / "lmt_ilv_pkg.sv",
        ROOT / "rtl" / "lmt_ilv_geom.sv",
        ROOT / "rtl" / "lmt_ram_2p.sv",
        ROOT / "rtl" / "lmt_fifo.sv",
        ROOT / "rtl" / "lmt_reset_sync.sv",
        ROOT / "rtl" / "lmt_llr_buffer.sv",
        ROOT / "rtl" / "lmt_csr_ul.sv",
        ROOT / "rtl" / "lmt_ul_fetch.sv",
        ROOT / "rtl" / "lmt_ul_writeback.sv",
        ROOT / "rtl" / "lmt_axi_mgr.sv",
        ROOT / "rtl" / "chk" / "lmt_csr_ul_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_ul_writeback_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_axi_mgr_chk.sv",
        HERE / "ul_frontend_tb.sv",
    ]
    build_dir = ROOT / "build" / "ul" / "unit_ul_frontend"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "ul_frontend_tb",
        sources,
        build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
        waves=bool(os.environ.get("UL_FRONTEND_WAVES")),
    )
    python_path = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        hdl_toplevel="ul_frontend_tb",
        test_module="test_ul_frontend",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        plusargs=build.init_plusargs("ul_frontend"),
        extra_env={"PYTHONPATH": python_path},
        test_filter=os.environ.get("UL_FRONTEND_TESTS"),
        waves=bool(os.environ.get("UL_FRONTEND_WAVES")),
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} front-end tests failed"
