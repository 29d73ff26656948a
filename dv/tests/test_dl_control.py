"""lmt_dl top level: registers, queues, packet binding, errors and resets."""

import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, with_timeout
from lmt_model.search import Config, Features

from axil import ADDRESS_FIRST, DATA_FIRST, OKAY, SLVERR, TOGETHER
from core_trace import getter, top_cores
from dl_env import CAPS, CLOCK_PS, MISSING_SUMMARY_CYCLES, TIMEOUT_UNIT, DlEnv, start_env
from dl_stimulus import Transmission, aggregation_spans, make_search
from regs import REGS, put_field
from top_cases import marked, run_case
from top_env import VERSION, expect_read, handshake_cycles

TOP = "lmt_dl"
BUILD = "tb_dl_control"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0xC0DE
OTHER_RNTI = 0x0101
HIGH_SNR = 8.0

RESET_VALUES = {
    "LMT_ID": REGS.LMT_ID_DL,
    "LMT_VERSION": VERSION,
    "LMT_CAPS": CAPS,
    "LMT_STATUS": 0,
    "LMT_ERR": 0,
    "LMT_IRQ_STATUS": 0,
    "LMT_IRQ_ENABLE": 0,
    "LMT_DL_CFG": 0,
    "LMT_DL_PKT_TIMEOUT": 0x000000FF,
    "LMT_DL_DROP_COUNT": 0,
    "LMT_DL_SD_ID": 0,
    "LMT_DL_SD_CODE": 0,
}


CFG_FIELDS = REGS.LMT_DL_CFG_LIST_LOG2_MASK | REGS.LMT_DL_CFG_EARLY_STOP | REGS.LMT_DL_CFG_GAP_MASK
SD_ID_FIELDS = REGS.LMT_DL_SD_ID_TAG_MASK | (0xFFFF << REGS.LMT_DL_SD_ID_RNTI_SHIFT)
SD_CAND_FIELDS = REGS.LMT_DL_SD_CAND_E_MASK | REGS.LMT_DL_SD_CAND_OFF_MASK

# A write with the address or the data three cycles ahead is answered in about ten cycles, so a write that
# takes 24 has lost its address or data, which would otherwise show only at the 400,000-cycle watchdog.
WRITE_CYCLES = 24

# reads a STATUS window must hold, and how long STATUS is read after a search has finished
MIN_WINDOW_READS = 8
QUIET_CYCLES = 200


def hits(*indices, rnti=RNTI, snr_db=HIGH_SNR):
    return [Transmission(candidate=index, rnti=rnti, snr_db=snr_db) for index in indices]


def simple_search(generator, tag, levels=(1, 2, 4), k_size=64, sent=None, **options):
    spans = aggregation_spans(levels)
    sent = hits(*range(len(spans))) if sent is None else sent
    return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent, **options)


async def search_and_finish(env, generator, tag, errors):
    """A normal search after the case, then the end checks with ERR equal to errors."""
    await env.search(simple_search(generator, tag))
    await env.finish()
    await env.expect_error_bits(errors)


async def wait_status(env, key, value, timeout=20000):
    for _ in range(timeout // 16):
        if (await env.status())[key] == value:
            return
        await env.cycles(16)
    raise AssertionError(f"STATUS {key} did not reach {value} in {timeout} cycles")


# registers
@cocotb.test()
async def register_map(dut):
    env = DlEnv(dut, seed=30, axil_gaps=40)
    await env.start(reader=False)
    for name, value in RESET_VALUES.items():
        await expect_read(env, getattr(REGS, name), value, what=f"{name} after reset")
    for index in range(REGS.LMT_DL_RES_WORDS):
        await expect_read(env, REGS.LMT_DL_RES_WORD(index), 0, what="empty result queue")
    for index in range(REGS.LMT_DL_CAND_MAX):
        await expect_read(env, REGS.LMT_DL_SD_CAND(index), 0, what="SD_CAND after reset")

    # read/write registers and byte strobes
    for order in (TOGETHER, ADDRESS_FIRST, DATA_FIRST):
        assert await env.write(REGS.LMT_DL_SD_ID, 0xFFFF00A5, order=order) == OKAY
        await expect_read(env, REGS.LMT_DL_SD_ID, 0xFFFF00A5, SD_ID_FIELDS, f"SD_ID written {order}")
    assert await env.write(REGS.LMT_DL_SD_ID, 0x12345678, strobe=0b0101) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_ID, 0xFF340078, SD_ID_FIELDS, "SD_ID after a partial write")
    assert await env.write(REGS.LMT_DL_SD_CAND(63), 0xFFFFFFFF, order=DATA_FIRST, delay=3) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_CAND(63), SD_CAND_FIELDS, SD_CAND_FIELDS, "SD_CAND[63]")
    assert await env.write(REGS.LMT_DL_CFG, 0xFFFFFFFF) == OKAY
    await expect_read(env, REGS.LMT_DL_CFG, CFG_FIELDS, CFG_FIELDS, "CFG")
    assert await env.write(REGS.LMT_DL_CFG, 0, strobe=0b0100) == OKAY
    await expect_read(env, REGS.LMT_DL_CFG, CFG_FIELDS & ~0x00FF0000, CFG_FIELDS, "CFG after clearing byte 2")
    assert await env.write(REGS.LMT_DL_CFG, 0) == OKAY
    assert await env.write(REGS.LMT_IRQ_ENABLE, 0x7) == OKAY
    await expect_read(env, REGS.LMT_IRQ_ENABLE, 0x7, 0x7, "IRQ_ENABLE")
    assert await env.write(REGS.LMT_IRQ_ENABLE, 0) == OKAY

    # read-only and command registers
    for name in ("LMT_ID", "LMT_VERSION", "LMT_CAPS", "LMT_STATUS", "LMT_DL_DROP_COUNT"):
        assert await env.write(getattr(REGS, name), 0xA5A5A5A5) == OKAY, f"write to {name}"
        await expect_read(env, getattr(REGS, name), RESET_VALUES[name], what=f"{name} after a write")
    await expect_read(env, REGS.LMT_DL_RES_POP, 0, what="RES_POP")
    assert await env.write(REGS.LMT_DL_RES_POP, 1) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_SUBMIT, 0, what="SD_SUBMIT")
    assert int(dut.irq.value) == 0

    # unmapped offsets
    for offset in (0x028, 0x03C, 0x064, 0x08C, 0x0FC, 0x200, 0xFFC):
        data, response = await env.read(offset)
        assert response == SLVERR and data == 0, f"read of unmapped {offset:#05x}: {data:#x}, {response}"
        assert await env.write(offset, 0xFFFFFFFF) == SLVERR, f"write of unmapped {offset:#05x}"
    await expect_read(env, REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED, what="ERR after unmapped accesses")
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_ERROR, REGS.LMT_DL_IRQ_ERROR, "IRQ_STATUS.ERROR")
    assert int(dut.irq.value) == 0, "irq high with IRQ_ENABLE clear"
    assert await env.write(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_ERROR) == OKAY
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "irq low with ERROR pending and enabled"
    assert await env.write(REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED, strobe=0b0010) == OKAY
    await expect_read(env, REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED, what="ERR after W1C on another byte")
    assert await env.write(REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED) == OKAY
    await expect_read(env, REGS.LMT_ERR, 0, what="ERR after W1C")
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_ERROR) == OKAY
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq still high after IRQ_STATUS was cleared"
    env.check()


@cocotb.test()
async def write_orders(dut):
    """Address and data together or either one ahead by one to four cycles, each answered within WRITE_CYCLES."""
    env = DlEnv(dut, seed=31)
    await env.start(reader=False)
    for order in (TOGETHER, ADDRESS_FIRST, DATA_FIRST):
        for delay in range(4):
            value = (0x1111 * (delay + 1)) << 16 | (0x5A + delay)
            response = await with_timeout(env.write(REGS.LMT_DL_SD_ID, value, order=order, delay=delay),
                                          WRITE_CYCLES * CLOCK_PS, "ps")
            assert response == OKAY, f"write {order}, delay {delay}: response {response}"
            await expect_read(env, REGS.LMT_DL_SD_ID, value, SD_ID_FIELDS, f"SD_ID written {order}, delay {delay}")
    env.check()


@cocotb.test()
async def read_and_write_same_cycle(dut):
    """A read accepted with a write returns the value before the write."""
    env = DlEnv(dut, seed=31)
    await env.start(reader=False)
    assert await env.write(REGS.LMT_DL_SD_ID, 0x11110011) == OKAY
    accepted = {"aw": [], "w": [], "ar": []}
    watcher = cocotb.start_soon(handshake_cycles(env, accepted))
    same_cycle = 0
    for value in (0x22220022, 0x33330033, 0x44440044, 0x55550055, 0x66660066):
        previous = await env.read_value(REGS.LMT_DL_SD_ID)
        for name in accepted:
            accepted[name].clear()
        write = cocotb.start_soon(env.write(REGS.LMT_DL_SD_ID, value, delay=0))
        data, response = await env.read(REGS.LMT_DL_SD_ID, delay=0)
        await write
        assert response == OKAY
        write_cycle = max(accepted["aw"][0], accepted["w"][0])
        read_cycle = accepted["ar"][0]
        if read_cycle <= write_cycle:
            same_cycle += read_cycle == write_cycle
            assert data == previous, f"read accepted at {read_cycle}, write at {write_cycle}: {data:#x}, before {previous:#x}"
        else:
            assert data in (previous, value), f"read returned {data:#x}, neither {previous:#x} nor {value:#x}"
    watcher.cancel()
    assert same_cycle, "no read was accepted in the cycle of a write"
    env.check()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    env = DlEnv(dut, seed=32)
    await env.start(reader=False)
    assert await env.write(REGS.LMT_DL_CFG, CFG_FIELDS) == OKAY
    for operation in ("read", "write"):
        dut.rst_n.value = 0
        await env.cycles(3)
        dut.rst_n.value = 1
        if operation == "read":
            data, response = await env.read(REGS.LMT_ID, delay=0)
            assert (data, response) == (REGS.LMT_ID_DL, OKAY), f"first-cycle read: {data:#x}, {response}"
            await expect_read(env, REGS.LMT_DL_CFG, 0, what="CFG after reset")
        else:
            assert await env.write(REGS.LMT_DL_CFG, 0x00070001, delay=0) == OKAY
            await expect_read(env, REGS.LMT_DL_CFG, 0x00070001, CFG_FIELDS, "CFG written in the first cycle")
    env.check()


@cocotb.test()
async def command_strobes(dut):
    """SD_SUBMIT and RES_POP act on any strobe bit and never without one; HIT and SUMMARY are raised."""
    env, generator = await start_env(dut, 51, reader=False)
    case = simple_search(generator, 1, levels=(1, 2))
    await env.program(case.descriptor)
    assert await env.write(REGS.LMT_DL_SD_SUBMIT, 1, strobe=0) == OKAY
    await env.cycles(8)
    assert (await env.status())["jobs"] == 0, "SD_SUBMIT without strobes queued a search"
    entry = await env.submit(case, program=False, strobe=0b1000)
    env.send_packet(case, entry)
    await wait_status(env, "results", len(entry.expected), timeout=50_000)
    assert await env.write(REGS.LMT_DL_RES_POP, 1, strobe=0) == OKAY
    await env.cycles(4)
    assert (await env.status())["results"] == len(entry.expected), "RES_POP without strobes popped a record"
    raised = await env.read_value(REGS.LMT_IRQ_STATUS)
    want = REGS.LMT_DL_IRQ_SUMMARY | (REGS.LMT_DL_IRQ_HIT if len(entry.expected) > 1 else 0)
    assert raised == want, f"IRQ_STATUS {raised:#x}, expected {want:#x}"
    env.start_reader()
    await env.finish()


# normal flow through the result queue
@cocotb.test()
async def irq_driven_reader(dut):
    env, generator = await start_env(dut, 33, irq=True)
    for tag in range(3):
        await env.search(simple_search(generator, tag, levels=(1, 2, 4, 8)))
    await env.finish()
    assert await env.read_value(REGS.LMT_ERR) == 0


@cocotb.test()
async def result_backpressure(dut):
    """The reader stops while searches produce more than 16 records; the decoder stalls and loses nothing."""
    env, generator = await start_env(dut, 34)
    env.pause_reader()
    first = simple_search(generator, 1, levels=(1,) * 12 + (2,) * 6)
    second = simple_search(generator, 2, levels=(1,) * 10)
    entries = [await env.search(first), await env.search(second)]
    for entry in entries:
        entry.bound_check = False
    await wait_status(env, "results", 16, timeout=200_000)
    await env.cycles(5000)
    status = await env.status()
    assert status["results"] == 16 and status["busy"], f"queue should stay full and busy: {status}"
    assert await env.read_value(REGS.LMT_IRQ_STATUS) & REGS.LMT_DL_IRQ_HIT
    env.resume_reader()
    await env.finish()


@cocotb.test()
async def table_reuse_under_backpressure(dut):
    """c0 and c1 share a code, c2 and c3 have two others, and the reader stalls.

    The tables of c0 are reused by c1 while c2's are built in the other half.
    With the result queue held full, c1's payload assembly reads the reused half
    late, after c3 has been prepared, so a half released by c0's result would be
    overwritten under it.
    """
    env, generator = await start_env(dut, 41)
    env.pause_reader()
    first = simple_search(generator, 0, levels=(1,) * 14)
    reuse = make_search(generator, tag=1, rnti=RNTI, k_size=64,
                        spans=[(432, 0), (432, 432), (216, 864), (108, 1080)], transmissions=hits(0, 1, 2, 3))
    entries = [await env.search(first)]
    await wait_status(env, "results", 15, timeout=200_000)
    entries.append(await env.search(reuse))
    for entry in entries:
        entry.bound_check = False
    await wait_status(env, "results", 16, timeout=200_000)
    await env.cycles(6000)
    env.resume_reader()
    await env.finish()


class CoreActivity:
    """Which cores are not idle in every cycle, the job tokens the cores take and the job queue's pops.

    Signals are read at the falling edge. STATUS reads are timed by their address handshake, and a read is
    matched against the two cycles either side of it, so the one-cycle difference does not matter."""

    def __init__(self, env):
        self.env = env
        self.cores = top_cores(env.dut)
        self.working = {}
        self.taken = {}
        self.owners = []
        self.pops = []
        self.last = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        idle = [getter(core.core_fe_idle) for core in self.cores]
        offers = [(getter(core.fe_core_job_valid), getter(core.core_fe_job_ready)) for core in self.cores]
        pop = getter(dut.csr_fe_jobq_pop)
        falling = FallingEdge(dut.clk)
        while True:
            await falling
            cycle = self.env.cycle
            for index, (valid, ready) in enumerate(offers):
                if valid() and ready():
                    self.owners.append((cycle, index))
            if pop():
                self.pops.append(cycle)
            self.working[cycle] = tuple(not flag() for flag in idle)
            self.taken[cycle] = len(self.owners)
            self.last = cycle

    def throughout(self, cycle, condition):
        return all(moment in self.working and condition(moment) for moment in range(cycle - 2, cycle + 3))

    def history(self, since):
        """Token owners and the cycles where the set of working cores changes, relative to since."""
        owners = [(cycle - since, core) for cycle, core in self.owners if cycle >= since]
        changes = []
        previous = None
        for cycle in range(since, self.last + 1):
            now = self.working.get(cycle)
            if now is not None and now != previous:
                changes.append((cycle - since, [index for index, busy in enumerate(now) if busy]))
                previous = now
        pops = [cycle - since for cycle in self.pops if cycle >= since]
        return f"tokens taken (cycle, core) {owners}, working cores from cycle {changes}, job queue pops {pops}"


async def status_until_quiet(env, activity, accepted):
    """STATUS read back to back until QUIET_CYCLES after it shows an empty job queue with both cores idle."""
    reads = []
    quiet = None
    while quiet is None or env.cycle - quiet < QUIET_CYCLES:
        data = await env.read_value(REGS.LMT_STATUS)
        reads.append((accepted["ar"][-1], data))
        if data & REGS.LMT_DL_STATUS_JOBQ_MASK or any(activity.working[activity.last]):
            quiet = None
        elif quiet is None:
            quiet = env.cycle
        assert len(reads) < 20_000, "the search did not finish"
    return reads


@cocotb.test()
async def busy_while_a_core_works(dut):
    """STATUS is read back to back through two L = 8 searches with the reader stopped. Every read taken while a
    core is not idle, two cycles either side included, must show busy. Each search ends with one core decoding
    alone after the last token has been taken, and every read in that window must show busy. Once the summary
    is queued and both cores are idle, busy must read 0 while the records still wait in the result queue.

    Search 1 has c0 (E = 108, N = 128) and c1 (E = 864, N = 512) with the same span end, so c1 is dispatched
    three cycles after c0, while core 0 builds c0's tables and is not free. c1 goes to core 1, which decodes it
    alone for about 290 cycles after core 0 has finished. Search 2 has one N = 512 candidate, which goes to
    core 0 by the router's rule. The case fails when either window holds fewer than MIN_WINDOW_READS reads.

    Note that a search leaves the job queue only when its summary is queued, after its last result, so in
    these windows the job-queue part of busy is set as well. The two parts cannot be told apart at the ports.
    The log counts the reads in which a core worked while the job queue read empty."""
    env, generator = await start_env(dut, 54, reader=False)
    activity = CoreActivity(env)
    accepted = {"ar": []}
    watcher = cocotb.start_soon(handshake_cycles(env, accepted))
    config = Config(list_size=8)
    await env.configure(config)
    plans = [(1, [(108, 756), (864, 0)], 1), (2, [(864, 0)], 0)]
    records = 0
    problems = []
    for tag, spans, alone in plans:
        # the long candidate carries the DCI, and c0 of search 1 lies inside it
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans,
                           transmissions=[Transmission(len(spans) - 1, RNTI, None)], config=config)
        since = env.cycle
        first = len(activity.owners)
        entry = await env.search(case)
        reads = await status_until_quiet(env, activity, accepted)
        records += len(entry.expected)
        last = first + len(spans)
        only = tuple(index == alone for index in range(len(activity.cores)))

        def working(moment):
            return any(activity.working[moment])

        def alone_after_dispatch(moment):
            return activity.taken[moment] >= last and activity.working[moment] == only

        def quiet(moment):
            return not working(moment) and activity.pops and moment > activity.pops[-1] + 2

        busy_reads = [(cycle, data) for cycle, data in reads if activity.throughout(cycle, working)]
        window = [(cycle, data) for cycle, data in reads if activity.throughout(cycle, alone_after_dispatch)]
        idle_reads = [(cycle, data) for cycle, data in reads if activity.throughout(cycle, quiet)]
        history = activity.history(since)
        cocotb.log.info(f"search {tag}: {len(reads)} STATUS reads, {len(busy_reads)} while a core worked, "
                        f"{len(window)} while core {alone} alone worked after the last token was taken, "
                        f"{len(idle_reads)} after the summary with both cores idle; reads while a core worked "
                        f"and the job queue read empty: "
                        f"{sum(not data & REGS.LMT_DL_STATUS_JOBQ_MASK for _, data in busy_reads)}\n{history}")
        if len(window) < MIN_WINDOW_READS:
            problems.append(f"search {tag}: {len(window)} reads while core {alone} alone worked after dispatch, "
                            f"at least {MIN_WINDOW_READS} needed; {history}")
        if len(idle_reads) < MIN_WINDOW_READS:
            problems.append(f"search {tag}: {len(idle_reads)} reads after the summary with both cores idle; {history}")
        wrong = [(cycle - since, f"{data:#x}") for cycle, data in busy_reads if not data & REGS.LMT_DL_STATUS_BUSY]
        if wrong:
            problems.append(f"search {tag}: STATUS.busy clear while a core worked, (cycle, STATUS) {wrong[:8]}")
        want = put_field(records, REGS.LMT_DL_STATUS_RESQ_MASK)
        wrong = [(cycle - since, f"{data:#x}") for cycle, data in idle_reads if data != want]
        if wrong:
            problems.append(f"search {tag}: STATUS after the summary with both cores idle should read {want:#x}, "
                            f"(cycle, STATUS) {wrong[:8]}")
    watcher.cancel()
    activity.task.cancel()
    assert not problems, "\n".join(problems)
    env.start_reader()
    await env.finish()


# descriptor errors
@cocotb.test()
async def invalid_header_and_candidates(dut):
    env, generator = await start_env(dut, 35)
    bad = [
        dict(k_size=35),
        dict(k_size=165),
        dict(k_size=64, crc=16),
        dict(k_size=64, count=0),
        dict(k_size=64, count=65),
    ]
    for tag, fault in enumerate(bad, start=1):
        case = simple_search(generator, tag, sent=hits(0, 1))
        case.descriptor.k_size = fault["k_size"]
        if "crc" in fault:
            case.descriptor.crc_length = fault["crc"]
        if "count" in fault:
            case.descriptor.candidate_count = fault["count"]
        await env.search(case)
        await env.search(simple_search(generator, 100 + tag))

    # invalid candidates: E below K, E past the buffer, span past the buffer
    spans = [(108, 0), (63, 108), (8193, 0), (200, 8000), (216, 216), (8192, 0)]
    case = make_search(generator, tag=50, rnti=RNTI, k_size=64, spans=spans, transmissions=hits(0, 4))
    await env.search(case)
    await env.search(simple_search(generator, 51))
    await env.finish()
    assert await env.error_bits() == 0


@cocotb.test()
async def submit_to_full_queue(dut):
    """A refused submit's orphan packet is dropped, and later searches decode their own LLRs."""
    env, generator = await start_env(dut, 36)
    first, second, refused = (simple_search(generator, tag) for tag in (1, 2, 3))
    entries = [await env.submit(first), await env.submit(second)]
    assert (await env.status())["jobs"] == 2
    await env.program(refused.descriptor)
    assert await env.submit(refused, expect_full=True, program=False) is None
    errors = await env.read_value(REGS.LMT_ERR)
    assert errors & REGS.LMT_DL_ERR_SUBMIT_FULL, f"ERR {errors:#x} without SUBMIT_FULL"
    env.send_packet(first, entries[0])
    env.send_packet(second, entries[1])
    orphan = env.send_packet(refused)
    await orphan.done.wait()
    for tag in (4, 5, 3):
        await env.search(simple_search(generator, tag))
    await env.finish()
    assert await env.read_value(REGS.LMT_DL_DROP_COUNT) == 1
    await env.expect_error_bits(REGS.LMT_DL_ERR_SUBMIT_FULL | REGS.LMT_DL_ERR_ORPHAN)


# packet length
@cocotb.test()
async def overflow_packet(dut):
    """A packet longer than 1,024 beats whose candidates finish early; the summary waits for tlast."""
    env, generator = await start_env(dut, 37)
    case = simple_search(generator, 1, levels=(1, 2, 1), beats=1100)
    entry = await env.search(case)
    await env.wait_idle()
    assert entry.packet.accepted == 1100
    summary_cycle = entry.summary_cycle
    assert summary_cycle >= entry.packet.last_cycle, "summary queued before the packet's last beat"
    case = simple_search(generator, 2, levels=(1, 16, 16, 16, 16), beats=2000)
    await env.search(case)
    await search_and_finish(env, generator, 3, REGS.LMT_DL_ERR_OVERFLOW)


@cocotb.test()
async def span_error(dut):
    env, generator = await start_env(dut, 38)
    case = simple_search(generator, 1, levels=(1, 2, 4, 8), beats=60)
    await env.search(case)
    case = simple_search(generator, 2, levels=(1, 2), beats=1)
    await env.search(case)
    await env.search(simple_search(generator, 3))
    await env.finish()


# configuration at submit
@cocotb.test()
async def cfg_follows_submit(dut):
    """CFG written between queued submits and during a search applies to later submits only."""
    env, generator = await start_env(dut, 39)
    settings = [Config(pm_gap_min=0), Config(pm_gap_min=8, list_size=8), Config(pm_gap_min=1000, early_stop=True),
                Config(list_size=2, pm_gap_min=5)]
    for pair in (settings[:2], settings[2:]):
        entries = []
        for tag, config in enumerate(pair, start=len(env.done)):
            await env.configure(config)
            case = simple_search(generator, tag, levels=(1, 2, 4, 8, 16), config=config)
            entries.append(await env.submit(case))
        for entry in entries:
            env.send_packet(entry.case, entry)
            await env.cycles(300)
            await env.configure(Config(pm_gap_min=1023, list_size=4))
        await env.wait_idle()
    await env.finish()


@cocotb.test()
async def cfg_list_size_follows_submit(dut):
    env, generator = await start_env(dut, 40, features=Features(cfg_applied=True, dup_check=True))
    settings = [Config(list_size=8, pm_gap_min=10), Config(list_size=1), Config(list_size=4, early_stop=True)]
    for tag, config in enumerate(settings):
        await env.configure(config)
        sent = [Transmission(index, RNTI, -1.0) for index in range(5)]
        entry = await env.submit(simple_search(generator, tag, levels=(1, 1, 2, 2, 4), sent=sent, config=config))
        env.send_packet(entry.case, entry)
        await env.configure(Config(list_size=2, pm_gap_min=1023))
    await env.finish()


# searches that share state
@cocotb.test()
async def identical_first_candidates(dut):
    env, generator = await start_env(dut, 41)
    for tag in (1, 2, 3):
        await env.search(simple_search(generator, tag, levels=(2, 2, 4)))
    await env.finish()
    payloads = [entry.observed[0][3:] for entry in env.done]
    assert payloads[0] != payloads[1], "the second search reported the first one's DCI"


@cocotb.test()
async def new_length_mid_search(dut):
    env, generator = await start_env(dut, 42)
    first = make_search(generator, tag=1, rnti=RNTI, k_size=140, spans=aggregation_spans([16, 16, 8, 8, 4]),
                        transmissions=hits(0, 1, 2, 3, 4))
    await env.search(first)
    await env.cycles(1500)
    second = make_search(generator, tag=2, rnti=RNTI, k_size=40, spans=[(108, 0), (60, 108), (216, 200)],
                         transmissions=hits(0, 1, 2))
    await env.search(second)
    await env.finish()


# resets
async def normal_searches(env, generator, first_tag):
    for tag in (first_tag, first_tag + 1):
        await env.search(simple_search(generator, tag, levels=(1, 2, 4, 8)))
    await env.finish()


@cocotb.test()
async def reset_mid_search(dut):
    env, generator = await start_env(dut, 43)
    await env.search(simple_search(generator, 1, levels=(16, 16, 8, 8, 4, 4)))
    await env.search(simple_search(generator, 2))
    await env.cycles(2500)
    await env.reset()
    for name in ("LMT_STATUS", "LMT_ERR", "LMT_DL_DROP_COUNT"):
        await expect_read(env, getattr(REGS, name), 0, what=f"{name} after reset mid-search")
    await expect_read(env, REGS.LMT_DL_RES_WORD(0), 0, what="result queue after reset")
    env.start_reader()
    await normal_searches(env, generator, 10)


async def list_size_8_search(dut, seed):
    """Starts the environment and an L = 8 search of three K = 140 candidates."""
    env, generator = await start_env(dut, seed, features=Features(cfg_applied=True, dup_check=True))
    config = Config(list_size=8, pm_gap_min=24)
    await env.configure(config)
    first = make_search(generator, tag=1, rnti=RNTI, k_size=140, spans=aggregation_spans([16, 8, 4]),
                        transmissions=hits(0, 1, 2), config=config)
    await env.search(first)
    return env, generator, config


@cocotb.test()
async def reset_mid_search_list_size_8(dut):
    """Reset while an L = 8 search decodes; STATUS is read in the first cycle after reset, then another N decodes."""
    env, generator, config = await list_size_8_search(dut, 47)
    sequencers = [core.u_tree_seq.run_state_q for core in top_cores(dut)]
    while all(int(state.value) == 0 for state in sequencers):
        await RisingEdge(dut.clk)
    await env.cycles(400)
    await env.reset(settle=False)
    data, response = await env.read(REGS.LMT_STATUS, delay=0)
    assert (data, response) == (0, OKAY), f"STATUS in the first cycle after reset: {data:#x}, {response}"
    env.start_reader()
    await env.configure(config)
    second = make_search(generator, tag=2, rnti=RNTI, k_size=40, spans=[(108, 0), (60, 108), (216, 200)],
                         transmissions=hits(0, 1, 2), config=config)
    await env.search(second)
    await env.finish()
    assert [entry.case.descriptor.tag for entry in env.done] == [2], "the search before the reset reported"


@cocotb.test()
async def new_length_queued_list_size_8(dut):
    """A search with another N is submitted while an L = 8 search decodes; it queues and decodes, with shared LLRs."""
    env, generator, config = await list_size_8_search(dut, 48)
    await env.cycles(300)
    second = make_search(generator, tag=2, rnti=RNTI, k_size=40, spans=[(216, 0), (216, 0), (108, 216)],
                         transmissions=hits(0, 2), config=config)
    await env.search(second)
    await env.finish()


@cocotb.test()
async def reset_mid_packet(dut):
    env, generator = await start_env(dut, 44)
    env.stream.gap_percent = 50
    entry = await env.search(simple_search(generator, 1, levels=(16, 16, 16, 16)))
    while entry.packet.accepted < 300:
        await RisingEdge(dut.clk)
    assert (await env.status())["packet"], "STATUS shows no packet in progress mid-packet"
    await env.reset()
    assert (await env.status())["packet"] is False
    env.start_reader()
    await normal_searches(env, generator, 1)


@cocotb.test()
async def reset_with_full_result_queue(dut):
    env, generator = await start_env(dut, 45)
    env.pause_reader()
    await env.search(simple_search(generator, 1, levels=(1,) * 20))
    await wait_status(env, "results", 16, timeout=100_000)
    await env.reset()
    env.start_reader()
    await normal_searches(env, generator, 1)


# packets that do not match their search
@cocotb.test()
async def missing_packet_closed_by_next(dut):
    env, generator = await start_env(dut, 46)
    lost = simple_search(generator, 1)
    await env.submit(lost, packet=False)
    await env.search(simple_search(generator, 2))
    await search_and_finish(env, generator, 3, REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def missing_packet_timeout(dut):
    env, generator = await start_env(dut, 47)
    for timeout in (0, 3):
        assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, timeout) == OKAY
        entry = await env.submit(simple_search(generator, 1 + timeout), packet=False)
        await env.wait_idle()
        words = entry.observed[-1]
        limit = (timeout + 1) * TIMEOUT_UNIT
        seen = entry.summary_cycle - entry.submit_cycle
        assert limit <= words[2] <= limit + MISSING_SUMMARY_CYCLES + 16, f"timeout {timeout}: summary cycles {words[2]}, close at {limit}"
        assert seen >= limit, f"summary seen {seen} cycles after submit, before the timeout of {limit}"
    await search_and_finish(env, generator, 9, REGS.LMT_DL_ERR_MISSING)


async def close_after_write(env, generator, first, second, wait):
    """A search without its packet counts under PKT_TIMEOUT = first, which is rewritten to second after wait cycles."""
    assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, first) == OKAY
    entry = await env.submit(simple_search(generator, 1), packet=False)
    await env.cycles(wait)
    issued = env.cycle
    assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, second) == OKAY
    written = env.cycle
    await env.wait_idle(timeout=2000)
    assert entry.summary_queued is not None, "no queue time for the summary"
    assert entry.summary_queued > issued, f"summary queued at {entry.summary_queued}, before the write at {issued}"
    return entry, written


@cocotb.test()
async def timeout_lowered_mid_count(dut):
    """PKT_TIMEOUT drops from 0xFF to 0 at a count of about 600, so the search is closed at once."""
    env, generator = await start_env(dut, 52)
    entry, written = await close_after_write(env, generator, 0xFF, 0, 600)
    late = entry.summary_queued - written
    assert late <= MISSING_SUMMARY_CYCLES + 2, f"summary queued {late} cycles after the write"
    words = entry.observed[-1]
    assert 600 <= words[2] <= written - entry.submit_issued + 2, f"summary cycles {words[2]}"
    await search_and_finish(env, generator, 2, REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def timeout_raised_mid_count(dut):
    """PKT_TIMEOUT rises from 0 to 3 at a count of 100, so the search waits for 1,024 cycles, not 256."""
    env, generator = await start_env(dut, 53)
    entry, _ = await close_after_write(env, generator, 0, 3, 100)
    words = entry.observed[-1]
    limit = 4 * TIMEOUT_UNIT
    assert limit <= words[2] <= limit + MISSING_SUMMARY_CYCLES + 16, f"summary cycles {words[2]}, close at {limit}"
    await search_and_finish(env, generator, 2, REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def packet_before_submit(dut):
    env, generator = await start_env(dut, 48)
    assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, 1) == OKAY
    early = simple_search(generator, 7)
    packet = env.send_packet(early)
    await packet.done.wait()
    await env.cycles(20)
    assert await env.read_value(REGS.LMT_DL_DROP_COUNT) == 1
    await env.submit(early, packet=False)
    await env.wait_idle()
    await env.submit(simple_search(generator, 8), packet=False)
    await search_and_finish(env, generator, 9, REGS.LMT_DL_ERR_ORPHAN | REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def swapped_packets(dut):
    env, generator = await start_env(dut, 49)
    first, second = simple_search(generator, 1), simple_search(generator, 2)
    await env.submit(first, packet=False)
    entry = await env.submit(second)
    env.send_packet(second, entry)
    orphan = env.send_packet(first)
    await orphan.done.wait()
    await env.search(simple_search(generator, 3))
    await env.finish()
    assert await env.read_value(REGS.LMT_DL_DROP_COUNT) == 1
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING | REGS.LMT_DL_ERR_ORPHAN)


@cocotb.test()
async def random_traffic(dut):
    """Random searches with random register and stream gaps."""
    env, generator = await start_env(dut, 50, axil_gaps=50, stream_gaps=40)
    for tag in range(6):
        count = int(generator.integers(1, 13))
        levels = [int(level) for level in generator.choice([1, 2, 4, 8, 16], size=count)]
        k_size = int(generator.integers(36, 165))
        spans = [(max(e, k_size), o) for e, o in aggregation_spans(levels)]
        spans = [(e, o) for e, o in spans if o + e <= 8192] or [(k_size, 0)]
        sent = [Transmission(int(c), RNTI if generator.random() < 0.7 else OTHER_RNTI, float(generator.uniform(0, 8)))
                for c in generator.permutation(len(spans))[: max(1, len(spans) // 2)]]
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent)
        await env.search(case)
        if generator.random() < 0.3:
            await env.cycles(int(generator.integers(0, 3000)))
    await env.finish()


CASES = [
    "register_map",
    "write_orders",
    "read_and_write_same_cycle",
    "access_in_first_cycle_after_reset",
    "command_strobes",
    "irq_driven_reader",
    "result_backpressure",
    "busy_while_a_core_works",
    "table_reuse_under_backpressure",
    "invalid_header_and_candidates",
    "submit_to_full_queue",
    "overflow_packet",
    "span_error",
    "cfg_follows_submit",
    "cfg_list_size_follows_submit",
    "identical_first_candidates",
    "new_length_mid_search",
    "reset_mid_search",
    "reset_mid_packet",
    "reset_mid_search_list_size_8",
    "new_length_queued_list_size_8",
    "reset_with_full_result_queue",
    "missing_packet_closed_by_next",
    "missing_packet_timeout",
    "timeout_lowered_mid_count",
    "timeout_raised_mid_count",
    "packet_before_submit",
    "swapped_packets",
    "random_traffic",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_control(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
