"""lmt_dl top level: short probes of interface promises that the other modules leave unchecked."""

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, with_timeout
from lmt_model import retry_cases
from lmt_model import search as search_model

from axil import OKAY, SLVERR, AxilManager
from axis import Packet
from dl_env import CAPS, CLOCK_PS, LEAVES, MISSING_SUMMARY_CYCLES, TIMEOUT_UNIT, DlEnv, SearchEntry
from dl_stimulus import Transmission, aggregation_spans, make_search
from regs import REGS, get_field
from top_cases import marked, run_case
from top_env import VERSION, expect_read, handshake_cycles

TOP = "lmt_dl"
BUILD = "tb_dl_probe"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0x2B5D
OTHER_RNTI = 0x1C3A
HIGH_SNR = 8.0
UNMAPPED = 0x030
SD_ID_FIELDS = REGS.LMT_DL_SD_ID_TAG_MASK | REGS.LMT_DL_SD_ID_RNTI_MASK
SD_CAND_FIELDS = REGS.LMT_DL_SD_CAND_E_MASK | REGS.LMT_DL_SD_CAND_OFF_MASK

# the submit cycle the environment notes is taken after the write response
SUBMIT_SLACK = 16


class ProtManager(AxilManager):
    """AXI4-Lite manager that drives awprot and arprot with a value of its own."""

    prot = 0b111

    async def _handshake(self, valid, ready, fields, delay):
        fields = {name: self.prot if name in ("awprot", "arprot") else value for name, value in fields.items()}
        return await super()._handshake(valid, ready, fields, delay)


def hits(*indices, snr_db=HIGH_SNR):
    return [Transmission(candidate=index, rnti=RNTI, snr_db=snr_db) for index in indices]


def small_search(generator, tag, levels=(1, 2), k_size=64, **options):
    spans = aggregation_spans(levels)
    return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans,
                       transmissions=hits(*range(len(spans))), **options)


def expect_search(env, case, issued):
    """Scores a search submitted by a register write of the test's own, issued in cycle issued, as DlEnv.submit does after its write."""
    llrs = case.packet_llrs()
    decodes = [] if env.trace is not None else None
    expected = [record.to_words() for record in search_model.run(case.descriptor, llrs, features=env.features,
                                                                 leaves=LEAVES, trace=decodes is not None,
                                                                 decodes=decodes)]
    for candidate, result in decodes or []:
        env.trace.expect(result, f"search {case.descriptor.tag} candidate {candidate}",
                         key=(case.descriptor.tag & 0xFF, candidate))
    entry = SearchEntry(case=case, packet_llrs=llrs, expected=expected, submit_cycle=env.cycle, submit_issued=issued)
    env.searches.append(entry)
    return entry


async def wait_results(env, count, timeout=60_000):
    start = env.cycle
    while (await env.status())["results"] < count:
        assert env.cycle - start < timeout, f"fewer than {count} records queued after {timeout} cycles"
        await env.cycles(32)


async def first_handshakes(dut, edges):
    """Edge after rst_n rose, counted from 1, at which each register channel and the stream first took a
    transfer."""
    taken = {}
    pairs = {name: (getattr(dut, f"s_axil_{name}valid"), getattr(dut, f"s_axil_{name}ready"))
             for name in ("aw", "w", "ar")}
    pairs["stream"] = (dut.s_axis_tvalid, dut.s_axis_tready)
    for edge in range(1, edges + 1):
        await RisingEdge(dut.clk)
        for name, (valid, ready) in pairs.items():
            if name not in taken and int(valid.value) and int(ready.value):
                taken[name] = edge
    return taken


# register port
@cocotb.test()
async def first_register_transfer_after_reset(dut):
    """A read, a write and a stream beat presented as rst_n rises: the register port takes nothing before the
    fourth rising edge and the stream nothing before the third, and all three complete normally."""
    env = DlEnv(dut, seed=60, watchdog_cycles=40_000)
    await env.start(reader=False)
    generator = np.random.default_rng(60)
    for round_index in range(2):
        await env.write_ok(REGS.LMT_DL_CFG, 0x00050013)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await env.cycles(2 + round_index)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        watcher = cocotb.start_soon(first_handshakes(dut, 16))
        read = cocotb.start_soon(env.axil.read(REGS.LMT_DL_CFG, delay=0))
        write = cocotb.start_soon(env.axil.write(REGS.LMT_DL_PKT_TIMEOUT, 0x1234, delay=0))
        orphan = env.send_packet(small_search(generator, 0x77))
        taken = await watcher
        cocotb.log.info(f"round {round_index}: first transfers at edges {taken} after rst_n rose")
        assert set(taken) == {"aw", "w", "ar", "stream"}, f"round {round_index}: transfers taken {taken}"
        for name in ("aw", "w", "ar"):
            assert taken[name] >= 4, f"round {round_index}: {name} taken at edge {taken[name]} after rst_n rose"
        assert taken["stream"] >= 3, f"round {round_index}: first beat taken at edge {taken['stream']}"
        data, response = await read
        assert (data, response) == (0, OKAY), f"round {round_index}: CFG read {data:#x} {response} after reset"
        assert await write == OKAY
        await expect_read(env, REGS.LMT_DL_PKT_TIMEOUT, 0x1234, what="written in the first cycle")
        await orphan.done.wait()
        await env.cycles(8)
        await expect_read(env, REGS.LMT_DL_DROP_COUNT, 1, what="after the first-cycle orphan packet")
        assert await env.error_bits() == REGS.LMT_DL_ERR_ORPHAN
    env.check()


@cocotb.test()
async def low_address_bits_and_prot(dut):
    """The two low address bits and awprot and arprot change nothing, on read/write, read-only, write-1-to-clear,
    command and unmapped offsets."""
    env = DlEnv(dut, seed=61, watchdog_cycles=60_000)
    env.axil = ProtManager(dut, env.clock, seed=61)
    await env.start(reader=False)
    await expect_read(env, REGS.LMT_ID | 3, REGS.LMT_ID_DL, what="ID at offset + 3")
    await expect_read(env, REGS.LMT_CAPS | 2, CAPS, what="CAPS at offset + 2")
    assert await env.write(REGS.LMT_DL_SD_ID | 3, 0x5A5A0042) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_ID, 0x5A5A0042, SD_ID_FIELDS, "SD_ID written at offset + 3")
    await expect_read(env, REGS.LMT_DL_SD_ID | 1, 0x5A5A0042, SD_ID_FIELDS, "SD_ID read at offset + 1")
    assert await env.write(REGS.LMT_DL_SD_CAND(63) | 2, 0x01230456) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_CAND(63), 0x01230456, SD_CAND_FIELDS, "SD_CAND[63] at offset + 2")
    assert await env.write(REGS.LMT_VERSION | 1, 0xFFFFFFFF) == OKAY
    await expect_read(env, REGS.LMT_VERSION, VERSION, what="VERSION after a write at offset + 1")

    data, response = await env.read(0x028 | 3)
    assert (data, response) == (0, SLVERR), f"read of unmapped 0x02b: {data:#x} {response}"
    assert await env.write(0x02C | 1, 0xFFFFFFFF) == SLVERR
    await expect_read(env, REGS.LMT_ERR | 2, REGS.LMT_DL_ERR_UNMAPPED, what="ERR")
    assert await env.write(REGS.LMT_ERR | 3, REGS.LMT_DL_ERR_UNMAPPED) == OKAY
    await expect_read(env, REGS.LMT_ERR, 0, what="ERR after W1C at offset + 3")
    assert await env.write(REGS.LMT_IRQ_STATUS | 1, 0xFFFFFFFF) == OKAY
    await expect_read(env, REGS.LMT_IRQ_STATUS, 0, what="IRQ_STATUS after W1C at offset + 1")

    # commands: one search submitted and its records popped at offsets with low bits set
    generator = np.random.default_rng(61)
    case = small_search(generator, 9)
    await env.program(case.descriptor)
    issued = env.cycle
    assert await env.write(REGS.LMT_DL_SD_SUBMIT | 3, 1) == OKAY
    await expect_read(env, REGS.LMT_STATUS, 1, REGS.LMT_DL_STATUS_JOBQ_MASK, "STATUS after SD_SUBMIT at offset + 3")
    entry = expect_search(env, case, issued)
    env.send_packet(case, entry)
    await wait_results(env, len(entry.expected))
    for _ in entry.expected:
        head = await env.read_record()
        assert await env.write(REGS.LMT_DL_RES_POP | 2, 1) == OKAY
        env._check(head)
    env.start_reader()
    await env.finish()


@cocotb.test()
async def error_interrupt_on_rising_bits(dut):
    """IRQ_STATUS.ERROR is raised when an ERR bit goes from 0 to 1, not when a set bit is set again, W1C on ERR
    clears only the bits written, and a read of ERR taken with its W1C returns the value before it."""
    env = DlEnv(dut, seed=62, watchdog_cycles=100_000)
    await env.start(reader=False)
    generator = np.random.default_rng(62)
    data, response = await env.read(UNMAPPED)
    assert (data, response) == (0, SLVERR)
    await expect_read(env, REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED, what="after an unmapped read")
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_ERROR, what="after an unmapped read")
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_ERROR) == OKAY
    await expect_read(env, REGS.LMT_IRQ_STATUS, 0, what="after W1C")

    # UNMAPPED is already set, so a second unmapped access is no 0-to-1 change
    assert await env.write(UNMAPPED, 1) == SLVERR
    await expect_read(env, REGS.LMT_IRQ_STATUS, 0, what="after a second unmapped access with ERR.UNMAPPED set")

    first, second, refused = (small_search(generator, tag) for tag in (1, 2, 3))
    entries = [await env.submit(first), await env.submit(second)]
    await env.program(refused.descriptor)
    await env.submit(refused, expect_full=True, program=False)
    await expect_read(env, REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED | REGS.LMT_DL_ERR_SUBMIT_FULL,
                      what="after a refused submit")
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_ERROR, what="after SUBMIT_FULL went from 0 to 1")
    assert await env.write(REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED) == OKAY
    await expect_read(env, REGS.LMT_ERR, REGS.LMT_DL_ERR_SUBMIT_FULL, what="after W1C of UNMAPPED alone")
    assert await env.error_bits() == REGS.LMT_DL_ERR_SUBMIT_FULL
    assert await env.write(REGS.LMT_IRQ_STATUS, 0xFFFFFFFF) == OKAY

    for case, entry in zip((first, second), entries):
        env.send_packet(case, entry)
    env.start_reader()
    await env.finish()
    assert await env.error_bits() == 0
    await env.stop_reader()

    # a read of ERR taken with the W1C that clears UNMAPPED returns the value before the write
    accepted = {"aw": [], "w": [], "ar": []}
    watcher = cocotb.start_soon(handshake_cycles(env, accepted))
    together = 0
    for _ in range(4):
        for name in accepted:
            accepted[name].clear()
        assert await env.write(UNMAPPED, 1) == SLVERR
        clear = cocotb.start_soon(env.write(REGS.LMT_ERR, REGS.LMT_DL_ERR_UNMAPPED, delay=0))
        data, response = await env.read(REGS.LMT_ERR, delay=0)
        assert await clear == OKAY and response == OKAY
        write_cycle = max(accepted["aw"][-1], accepted["w"][-1])
        read_cycle = accepted["ar"][-1]
        if read_cycle <= write_cycle:
            together += read_cycle == write_cycle
            assert data == REGS.LMT_DL_ERR_UNMAPPED, f"ERR read with its W1C returned {data:#x}"
        await expect_read(env, REGS.LMT_ERR, 0, what="after W1C")
    watcher.cancel()
    assert together, "no read of ERR was taken in the cycle of its W1C"
    env.check()


@cocotb.test()
async def interrupt_mask_and_record_visibility(dut):
    """HIT and SUMMARY are kept while masked, irq follows IRQ_STATUS & IRQ_ENABLE both ways, W1C needs the byte
    of the bit, and once irq rises for a summary every record of the search is in the result queue."""
    env = DlEnv(dut, seed=63, watchdog_cycles=100_000)
    await env.start(reader=False)
    generator = np.random.default_rng(63)
    entry = await env.search(small_search(generator, 1))
    await wait_results(env, len(entry.expected))
    raised = REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY
    await expect_read(env, REGS.LMT_IRQ_STATUS, raised, what="with IRQ_ENABLE clear")
    assert int(dut.irq.value) == 0, "irq high with IRQ_ENABLE clear"

    assert await env.write(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY) == OKAY
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "irq low with SUMMARY pending and enabled"
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_SUMMARY << 8, strobe=0b0010) == OKAY
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_SUMMARY, strobe=0b0010) == OKAY
    await env.cycles(2)
    await expect_read(env, REGS.LMT_IRQ_STATUS, raised, what="after W1C on byte 1 only")
    assert int(dut.irq.value) == 1, "irq dropped after a W1C that enabled no byte of SUMMARY"
    assert await env.write(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_ERROR) == OKAY
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq high with SUMMARY masked"
    await expect_read(env, REGS.LMT_IRQ_STATUS, raised, what="after masking")
    assert await env.write(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_SUMMARY) == OKAY
    await expect_read(env, REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_HIT, what="after W1C of SUMMARY")
    assert await env.write(REGS.LMT_IRQ_STATUS, raised) == OKAY

    # a summary interrupt means the whole search is readable
    assert await env.write(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY) == OKAY
    queued = len(entry.expected)
    second = await env.search(small_search(generator, 2, levels=(1, 1, 2, 4)))
    await with_timeout(RisingEdge(dut.irq), 60_000 * CLOCK_PS, "ps")
    status = await env.status()
    assert status["results"] == queued + len(second.expected), \
        f"irq rose for the summary with {status['results']} records queued, expected {queued + len(second.expected)}"
    assert await env.write(REGS.LMT_IRQ_ENABLE, 0) == OKAY
    env.start_reader()
    await env.finish()


@cocotb.test()
async def axil_channels_independent(dut):
    """A write response held for 600 cycles does not stop reads, and a read response held for 600 cycles does
    not stop writes; the held responses keep their values."""
    env = DlEnv(dut, seed=64, watchdog_cycles=40_000)
    await env.start(reader=False)
    await env.write_ok(REGS.LMT_DL_SD_ID, 0x11110001)
    write = cocotb.start_soon(env.axil.write(REGS.LMT_DL_SD_ID, 0x22220002, ready_delay=600))
    while not int(dut.s_axil_bvalid.value):
        await RisingEdge(dut.clk)
    for offset, value in ((REGS.LMT_ID, REGS.LMT_ID_DL), (REGS.LMT_VERSION, VERSION), (REGS.LMT_CAPS, CAPS)):
        await expect_read(env, offset, value, what="while a write response waits")
    data = await env.read_value(REGS.LMT_DL_SD_ID)
    assert data & SD_ID_FIELDS in (0x11110001, 0x22220002), f"SD_ID read {data:#x} before the write response"
    assert int(dut.s_axil_bvalid.value), "the write response was taken before its bready"
    assert await write == OKAY

    read = cocotb.start_soon(env.axil.read(REGS.LMT_DL_SD_ID, ready_delay=600))
    while not int(dut.s_axil_rvalid.value):
        await RisingEdge(dut.clk)
    for index in range(3):
        assert await env.write(REGS.LMT_DL_SD_CAND(index), 0x00100100 + index) == OKAY
    assert await env.write(REGS.LMT_DL_SD_ID, 0x33330003) == OKAY
    assert int(dut.s_axil_rvalid.value), "the read response was taken before its rready"
    data, response = await read
    assert (data & SD_ID_FIELDS, response) == (0x22220002, OKAY), f"held read returned {data:#x} {response}"
    for index in range(3):
        await expect_read(env, REGS.LMT_DL_SD_CAND(index), 0x00100100 + index, SD_CAND_FIELDS,
                          "written during a held read")
    env.check()


@cocotb.test()
async def summary_cycles_exclude_queue_wait(dut):
    """The hit of a one-candidate search takes the last free entry of the result queue, and its summary waits
    1,200 cycles for room: the summary's search cycles end with the candidate's result, not with the wait."""
    env = DlEnv(dut, seed=71, watchdog_cycles=100_000)
    await env.start()
    env.pause_reader()
    generator = np.random.default_rng(71)
    clean = [Transmission(index, RNTI, None) for index in range(14)]
    filler = await env.search(make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=aggregation_spans((1,) * 14),
                                          transmissions=clean))
    assert len(filler.expected) == 15
    await wait_results(env, 15)
    last = await env.search(small_search(generator, 2, levels=(2,)))
    assert len(last.expected) == 2
    for entry in (filler, last):
        entry.bound_check = False
    await wait_results(env, 16)
    await env.cycles(1200)
    assert (await env.status())["results"] == 16
    env.resume_reader()
    await env.finish()
    cycles = last.observed[-1][2]
    cocotb.log.info(f"search 2: first beat at {last.packet.first_cycle}, last beat at {last.packet.last_cycle}, "
                    f"summary read at {last.summary_cycle}, search cycles {cycles}")
    assert cycles < 800, f"search 2 counted {cycles} cycles, which includes its wait for room in the result queue"


# descriptors and packets
@cocotb.test()
async def staging_kept_and_count_limits_entries(dut):
    """Staging registers keep their values after a submit, so the next search writes only SD_ID and SD_CODE, and
    SD_CAND entries past the candidate count are ignored even when they are invalid."""
    env = DlEnv(dut, seed=65, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(65)
    spans = aggregation_spans((1, 1, 2, 2, 4, 1))
    first = make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=spans, transmissions=hits(0, 2, 4))
    await env.search(first)
    words = {}
    for index, cand in enumerate(first.descriptor.candidates):
        words[REGS.LMT_DL_SD_CAND(index)] = cand.e_size | cand.llr_offset << 16
    words[REGS.LMT_DL_SD_ID] = 1 | RNTI << 16
    words[REGS.LMT_DL_SD_CODE] = 64 | 24 << 16 | len(spans) << 24
    for offset, value in words.items():
        await expect_read(env, offset, value, what="after the submit")

    second = make_search(generator, tag=2, rnti=RNTI, k_size=64, spans=spans[:3], transmissions=hits(0, 1, 2))
    assert await env.write(REGS.LMT_DL_SD_ID, 2 | RNTI << 16) == OKAY
    assert await env.write(REGS.LMT_DL_SD_CODE, 64 | 24 << 16 | 3 << 24) == OKAY
    # E below K and a span past the buffer, both beyond the count
    assert await env.write(REGS.LMT_DL_SD_CAND(3), 1) == OKAY
    assert await env.write(REGS.LMT_DL_SD_CAND(5), 8000 | 8000 << 16) == OKAY
    entry = await env.submit(second, program=False)
    env.send_packet(second, entry)
    await env.finish()
    summary = entry.observed[-1]
    assert get_field(summary[1], REGS.LMT_DL_SUM_CANDS_MASK) == 3
    assert get_field(summary[1], REGS.LMT_DL_SUM_INVALID_MASK) == 0, "entries past the count were counted"


@cocotb.test()
async def payload_word_boundaries(dut):
    """K whose payload ends at or just past a 32-bit word (A = 32, 33, 64, 128) and the largest K: every hit
    carries the payload sent, with the bits past A at 0."""
    env = DlEnv(dut, seed=70, watchdog_cycles=150_000)
    await env.start()
    generator = np.random.default_rng(70)
    for tag, (k_size, e_size) in enumerate(((56, 108), (57, 108), (88, 108), (152, 216), (164, 216))):
        await env.search(make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=[(e_size, 0)],
                                     transmissions=[Transmission(0, RNTI, None)]))
    await env.finish()
    for entry in env.done:
        a_size = entry.case.descriptor.k_size - 24
        records = entry.observed[:-1]
        assert len(records) == 1, f"K {a_size + 24}: {len(records)} hits, the candidate carries a clean DCI"
        for words in records:
            payload = 0
            for index, word in enumerate(words[REGS.LMT_DL_HIT_PAYLOAD_WORD:]):
                payload |= word << (32 * index)
            assert payload >> a_size == 0, f"K {a_size + 24}: payload bits past A set in {words}"


@cocotb.test()
async def same_tag_binds_oldest(dut):
    """Two queued searches with one tag and different K: the first packet binds to the older one and the second
    packet to the younger one."""
    env = DlEnv(dut, seed=66, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(66)
    older = make_search(generator, tag=5, rnti=RNTI, k_size=64, spans=aggregation_spans((1, 2)),
                        transmissions=hits(0, 1))
    younger = make_search(generator, tag=5, rnti=RNTI, k_size=100, spans=aggregation_spans((2, 4)),
                          transmissions=hits(0, 1))
    entries = [await env.submit(older), await env.submit(younger)]
    env.send_packet(older, entries[0])
    env.send_packet(younger, entries[1])
    await env.search(small_search(generator, 5, k_size=40))
    await env.finish()
    assert [entry.observed[0][1] & REGS.LMT_DL_HIT_K_MASK for entry in env.done] == [64, 100, 40]
    assert await env.error_bits() == 0


@cocotb.test()
async def first_candidate_never_reuses(dut):
    """The first candidate of a search equals the last candidate of the search before it, which still decodes
    when it is submitted; it must decode its own search's LLRs."""
    env = DlEnv(dut, seed=67, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(67)
    before = make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=[(108, 0), (216, 108)],
                         transmissions=hits(0, 1))
    # dispatch order c1 (span end 324), then c0
    after = make_search(generator, tag=2, rnti=RNTI, k_size=64, spans=[(432, 324), (216, 108)],
                        transmissions=hits(0, 1))
    await env.search(before)
    await env.search(after)
    await env.finish()
    previous, current = env.done
    assert previous.observed[1][3:] != current.observed[0][3:], "the second search reported the first one's DCI"


@cocotb.test()
async def missing_packet_with_invalid_header(dut):
    """A search with an invalid header and no packet, closed by the timeout and by a later packet, has both
    HEADER_INVALID and MISSING set, its candidate count and zero counts."""
    env = DlEnv(dut, seed=68, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(68)
    assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, 0) == OKAY
    lost = []
    for tag, fault in ((1, {"k_size": 35}), (2, {"crc_length": 16})):
        case = small_search(generator, tag, levels=(1, 2, 4))
        for name, value in fault.items():
            setattr(case.descriptor, name, value)
        lost.append(await env.submit(case, packet=False))
        if tag == 2:
            await env.search(small_search(generator, 3))
        await env.wait_idle()
    await env.finish()
    flags = REGS.LMT_DL_REC_VALID | REGS.LMT_DL_REC_SUMMARY | REGS.LMT_DL_REC_MISSING | REGS.LMT_DL_REC_HEADER_INVALID
    for entry in lost:
        words = entry.observed[-1]
        tag = entry.case.descriptor.tag
        assert words[0] == flags | tag << REGS.LMT_DL_REC_TAG_SHIFT, f"search {tag}: summary word 0 {words[0]:#010x}"
        assert words[1] == 3 and words[3] == 0, f"search {tag}: summary words 1 and 3 {words[1]:#x} {words[3]:#x}"
    assert await env.error_bits() == REGS.LMT_DL_ERR_MISSING


@cocotb.test()
async def timeout_pauses_for_packets(dut):
    """The packet timeout of the oldest search without a packet does not count while an orphan packet is in
    progress or while another search holds the LLR buffer, and starts from zero for the next search. The orphan
    packet is longer than 1,024 beats and must not set ERR.OVERFLOW."""
    env = DlEnv(dut, seed=69, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(69)
    assert await env.write(REGS.LMT_DL_PKT_TIMEOUT, 0) == OKAY
    limit = TIMEOUT_UNIT

    # an orphan packet of 1,100 beats is in progress when both searches are submitted
    orphan = env.stream.send_nowait(Packet(llrs=[3] * 8800, tag=0x77))
    while orphan.accepted < 16:
        await RisingEdge(dut.clk)
    first = await env.submit(small_search(generator, 1), packet=False)
    second = await env.submit(small_search(generator, 2), packet=False)
    await env.wait_idle()
    first_cycles, second_cycles = first.observed[-1][2], second.observed[-1][2]
    least = orphan.last_cycle - first.submit_cycle + limit - SUBMIT_SLACK
    assert first_cycles >= least, f"search 1 closed {first_cycles} cycles after its submit, before {least}"
    cocotb.log.info(f"orphan packet {orphan.first_cycle}..{orphan.last_cycle}, search 1 submitted at "
                    f"{first.submit_cycle} and closed after {first_cycles}, search 2 at {second.submit_cycle} "
                    f"after {second_cycles}")
    first_close = first.submit_cycle + first_cycles
    second_close = second.submit_cycle + second_cycles
    assert second_close >= first_close + limit - 64 - SUBMIT_SLACK, \
        f"search 2 closed at cycle {second_close}, search 1 at {first_close}"

    # a bound packet stalled for longer than the timeout keeps its search, and the search behind it waits
    entry = await env.submit(small_search(generator, 3, levels=(1, 2, 4, 8)))
    lost = await env.submit(small_search(generator, 4), packet=False)
    env.send_packet(entry.case, entry)
    while entry.packet.accepted < 40:
        await RisingEdge(dut.clk)
    env.stream.gap_percent = 100
    await env.cycles(2 * limit)
    env.stream.gap_percent = 0
    await env.finish()
    least = entry.packet.last_cycle - lost.submit_cycle + limit - SUBMIT_SLACK
    cocotb.log.info(f"stalled packet {entry.packet.first_cycle}..{entry.packet.last_cycle}, search 4 submitted at "
                    f"{lost.submit_cycle} and closed after {lost.observed[-1][2]}")
    assert lost.observed[-1][2] >= least, f"search 4 closed {lost.observed[-1][2]} cycles after submit, before {least}"
    assert await env.read_value(REGS.LMT_DL_DROP_COUNT) == 1
    assert await env.error_bits() == REGS.LMT_DL_ERR_ORPHAN | REGS.LMT_DL_ERR_MISSING


# search cycles and summary bound at the ports
class PortLog:
    """Cycles of stream beats, register writes and queued records, as seen at the ports.

    Cycle t is the one that ends at rising edge t. The nets are sampled once they have settled after each edge,
    so what is seen there belongs to the cycle that ends at the next edge. irq rises in the cycle after the one
    in which its record was queued, and irq_rises keeps the cycle of the record.
    """

    def __init__(self, env):
        self.env = env
        self.presented = []
        self.first_beats = []
        self.last_beats = []
        self.writes = []
        self.irq_rises = []
        self.merged = []
        # cycles in which a packet is presented or in progress
        self.stream_busy = set()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.env.dut
        starting = True
        in_packet = False
        irq = 0
        address = address_cycle = data_cycle = None
        while True:
            await RisingEdge(dut.clk)
            await cocotb.triggers.ReadOnly()
            cycle = self.env.cycle + 1
            if int(dut.irq.value) and not irq:
                self.irq_rises.append(cycle - 1)
            irq = int(dut.irq.value)

            # stream
            valid = int(dut.s_axis_tvalid.value)
            if valid and starting and not in_packet:
                self.presented.append(cycle)
                in_packet = True
            if in_packet:
                self.stream_busy.add(cycle)
            if valid and int(dut.s_axis_tready.value):
                if starting:
                    self.first_beats.append(cycle)
                starting = bool(int(dut.s_axis_tlast.value))
                if starting:
                    self.last_beats.append(cycle)
                    in_packet = False

            # register writes, one at a time
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                address, address_cycle = int(dut.s_axil_awaddr.value) & ~3, cycle
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                data_cycle = cycle
            if address_cycle is not None and data_cycle is not None:
                self.writes.append((address, max(address_cycle, data_cycle)))
                address_cycle = data_cycle = None

    def submits(self):
        return [cycle for address, cycle in self.writes if address == REGS.LMT_DL_SD_SUBMIT]

    def close_cycle(self, start, limit):
        """Cycle in which a search that may count from cycle start on reaches limit, with the LLR buffer free
        throughout and the count paused while a packet is presented or in progress."""
        count = 0
        cycle = start
        while True:
            if cycle not in self.stream_busy:
                count += 1
                if count == limit:
                    return cycle
            cycle += 1


async def clear_irq(env, log, bits):
    """Clears the enabled IRQ_STATUS bits after every rise of irq. An event that lands while irq is still high
    raises it only once, so log.merged keeps the latest cycle in which such an event can have come."""
    dut = env.dut
    while True:
        await RisingEdge(dut.irq)
        while True:
            assert await env.write(REGS.LMT_IRQ_STATUS, bits) == OKAY
            cleared = env.cycle
            await RisingEdge(dut.clk)
            await cocotb.triggers.ReadOnly()
            if not int(dut.irq.value):
                break
            log.merged.append(cleared)
            await RisingEdge(dut.clk)


async def watch_summaries(env):
    log = PortLog(env)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY)
    clearer = cocotb.start_soon(clear_irq(env, log, REGS.LMT_DL_IRQ_SUMMARY))
    return log, clearer


def summaries_queued(log, count):
    """Cycle in which each summary was queued, with only SUMMARY enabled."""
    cycles = sorted(log.irq_rises + log.merged)
    assert len(cycles) == count, f"irq rose for {len(cycles)} summaries, expected {count}: {cycles}"
    return cycles


def search_cycles(start, done):
    """Search cycles from the cycle of the first beat's acceptance or of the submit to the first cycle in which
    the search is the oldest and done.

    A packet has ended from the cycle after its last beat is accepted, and a search leaves the job queue in the
    cycle after its summary is queued. A search closed without a packet is closed in the counted cycle that
    reaches the timeout or in the cycle in which a younger search's packet is first presented, and is done from
    that cycle on.
    """
    return done - start


def check_missing_bound(tag, queued, close, ahead):
    start = max(close, ahead)
    cocotb.log.info(f"search {tag}: closed by cycle {close}, summary ahead in {ahead}, own summary in {queued}")
    assert ahead < queued <= start + MISSING_SUMMARY_CYCLES, \
        f"search {tag}: summary queued in cycle {queued}, {queued - start} cycles after the later of its close " \
        f"by {close} and the summary ahead in {ahead}"


def check_search_cycles(entry, expected):
    tag = entry.case.descriptor.tag
    observed = entry.observed[-1][2]
    cocotb.log.info(f"search {tag}: search cycles {observed}, expected {expected}")
    assert observed == expected, f"search {tag}: search cycles {observed}, expected {expected}"


@cocotb.test()
async def missing_closed_behind_decoding_search(dut):
    """The search behind a decoding one never gets its packet and times out while the last candidate ahead still
    decodes: its summary follows the one ahead within 64 cycles, and its search cycles run from its submit to the
    cycle after the summary ahead, when it becomes the oldest search."""
    env = DlEnv(dut, seed=72, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(72)
    config = search_model.Config(list_size=8)
    await env.configure(config)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    log, clearer = await watch_summaries(env)

    ahead = await env.search(small_search(generator, 1, levels=(1, 16), config=config))
    lost = await env.submit(small_search(generator, 2, config=config), packet=False)
    await env.finish()
    clearer.cancel()
    log.stop()

    ahead_summary, lost_summary = summaries_queued(log, 2)
    submit = log.submits()[-1]
    # The last candidate ahead has read its LLRs by its first decode step, which is its decode cycles or more
    # before the summary ahead, so the close comes no later than the timeout after that step.
    last_hit = ahead.observed[-2]
    assert last_hit[0] & REGS.LMT_DL_REC_CAND_MASK == 1, "the AL16 candidate ahead gave no hit"
    assert last_hit[2] > TIMEOUT_UNIT, f"the last candidate ahead decodes in {last_hit[2]} cycles, too few to " \
                                       "close the search behind it before the summary ahead"
    latest_close = ahead_summary - last_hit[2] + TIMEOUT_UNIT
    check_missing_bound(2, lost_summary, latest_close, ahead_summary)
    check_search_cycles(lost, search_cycles(submit, ahead_summary + 1))


@cocotb.test()
async def missing_closed_behind_invalid_header(dut):
    """The search ahead has an invalid header, so its packet is dropped without using the LLR buffer, and the
    search behind it counts from the cycle after the packet's last beat: its summary comes within 64 cycles of
    its close, and its search cycles run from its submit to the close."""
    env = DlEnv(dut, seed=73, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(73)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    log, clearer = await watch_summaries(env)

    invalid = small_search(generator, 1, levels=(16, 16, 16))
    invalid.descriptor.k_size = 35
    ahead = await env.submit(invalid)
    lost = await env.submit(small_search(generator, 2), packet=False)
    env.send_packet(invalid, ahead)
    await env.finish()
    clearer.cancel()
    log.stop()

    ahead_summary, lost_summary = summaries_queued(log, 2)
    submit = log.submits()[-1]
    close = log.close_cycle(log.last_beats[-1] + 1, TIMEOUT_UNIT)
    assert close > ahead_summary, f"the search was closed in cycle {close}, before the summary ahead"
    check_missing_bound(2, lost_summary, close, ahead_summary)
    check_search_cycles(lost, search_cycles(submit, close))


@cocotb.test()
async def two_missing_packets_in_a_row(dut):
    """Two searches in a row never get their packets. The second one counts from the cycle after the first is
    closed, because a closed search no longer waits for its packet, so it is closed one timeout later and
    summarized within 64 cycles of that."""
    env = DlEnv(dut, seed=74, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(74)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    log, clearer = await watch_summaries(env)

    first = await env.submit(small_search(generator, 1), packet=False)
    second = await env.submit(small_search(generator, 2), packet=False)
    await env.finish()
    clearer.cancel()
    log.stop()

    first_summary, second_summary = summaries_queued(log, 2)
    first_submit, second_submit = log.submits()[-2:]
    first_close = log.close_cycle(first_submit + 1, TIMEOUT_UNIT)
    second_close = log.close_cycle(first_close + 1, TIMEOUT_UNIT)
    check_missing_bound(1, first_summary, first_close, 0)
    check_missing_bound(2, second_summary, second_close, first_summary)
    check_search_cycles(first, search_cycles(first_submit, first_close))
    check_search_cycles(second, search_cycles(second_submit, max(second_close, first_summary + 1)))


@cocotb.test()
async def missing_closed_by_packet_behind_missing(dut):
    """A search without its packet follows one that timed out, and the packet of the search submitted after it
    closes it at once: its summary comes within 64 cycles of the cycle in which that packet is first presented,
    and its search cycles end in that cycle."""
    env = DlEnv(dut, seed=75, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(75)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 1)
    log, clearer = await watch_summaries(env)

    first = await env.submit(small_search(generator, 1), packet=False)
    second = await env.submit(small_search(generator, 2), packet=False)
    while not log.irq_rises:
        await RisingEdge(dut.clk)
    await env.search(small_search(generator, 3))
    await env.finish()
    clearer.cancel()
    log.stop()

    first_summary, second_summary, _ = summaries_queued(log, 3)
    first_submit, second_submit = log.submits()[:2]
    limit = 2 * TIMEOUT_UNIT
    first_close = log.close_cycle(first_submit + 1, limit)
    bind = log.presented[-1]
    assert bind < log.close_cycle(first_close + 1, limit), "the packet came after the second search timed out"
    check_missing_bound(1, first_summary, first_close, 0)
    check_missing_bound(2, second_summary, bind, first_summary)
    check_search_cycles(first, search_cycles(first_submit, first_close))
    check_search_cycles(second, search_cycles(second_submit, max(bind, first_summary + 1)))


async def held_search(env, log, case, hold, gap_percent=0):
    """Runs one search alone with the packet's last beats held back for hold cycles once every span has been
    sent, and with tvalid gaps of gap_percent in the rest of the packet. Returns the entry and the cycles of its
    first and last beat."""
    marks = len(log.first_beats), len(log.last_beats), len(log.irq_rises)
    tag = case.descriptor.tag
    env.stream.gap_percent = gap_percent
    entry = await env.search(case)
    spans = max(cand.llr_offset + cand.e_size for cand in case.descriptor.candidates)
    while entry.packet.accepted < -(-spans // 8):
        await RisingEdge(env.dut.clk)
    env.stream.gap_percent = 100
    await env.cycles(hold)
    env.stream.gap_percent = gap_percent
    await env.wait_idle()
    env.stream.gap_percent = 0

    # Hits come in dispatch order, so a hit of the last candidate dispatched before the last beat shows that
    # every result was in by then.
    first, last = log.first_beats[marks[0]], log.last_beats[marks[1]]
    hits = log.irq_rises[marks[2]:]
    records = entry.expected[:-1]
    assert not log.merged, f"search {tag}: two hits raised irq once, by cycle {log.merged}"
    assert len(hits) == len(records), f"search {tag}: irq rose {len(hits)} times for {len(records)} hits"
    assert records and records[-1][0] & REGS.LMT_DL_REC_CAND_MASK == case.descriptor.dispatch_order()[-1], \
        f"search {tag}: the last candidate dispatched gives no hit"
    assert hits[-1] < last, f"search {tag}: last hit queued in cycle {hits[-1]}, after the last beat in {last}"
    return entry, first, last


@cocotb.test()
async def summary_cycles_exact(dut):
    """Search cycles of searches alone in the block, one candidate, four candidates and two early-terminated
    candidates before a hit, each with the packet's last beat held back until every result is in, and searches
    without a packet at two timeouts."""
    env = DlEnv(dut, seed=76, watchdog_cycles=200_000)
    await env.start()
    generator = np.random.default_rng(76)
    log = PortLog(env)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_HIT)
    clearer = cocotb.start_soon(clear_irq(env, log, REGS.LMT_DL_IRQ_HIT))

    # The end of a candidate's result is not seen at the ports, because a hit record becomes visible only when
    # it is complete and other results leave no record, so every packet here ends after its last result.
    early = search_model.Config(list_size=4, early_stop=True)
    spans = aggregation_spans((2, 1, 4))
    searches = [
        (small_search(generator, 1, levels=(2,), length=216 + 32), 2000),
        (small_search(generator, 2, levels=(1, 2, 4, 8), config=search_model.Config(list_size=4),
                      length=15 * 108 + 32), 3000),
        (make_search(generator, tag=3, rnti=RNTI, k_size=64, spans=spans, transmissions=hits(2), config=early,
                     length=7 * 108 + 32), 3000),
    ]
    for case, hold in searches:
        await env.configure(case.descriptor.config)
        entry, first, last = await held_search(env, log, case, hold)
        if case.descriptor.config.early_stop:
            assert get_field(entry.expected[-1][3], REGS.LMT_DL_SUM_EARLY_MASK) == 2, "two candidates must end early"
        check_search_cycles(entry, search_cycles(first, last + 1))

    for tag, timeout in ((4, 0), (5, 1)):
        await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, timeout)
        entry = await env.submit(small_search(generator, tag), packet=False)
        await env.wait_idle()
        submit = log.submits()[-1]
        check_search_cycles(entry, search_cycles(submit, log.close_cycle(submit + 1, (timeout + 1) * TIMEOUT_UNIT)))
    await env.finish()
    clearer.cancel()
    log.stop()


def invalid_header_search(generator, tag, beats, rnti=0):
    """K 80 with a CRC length of 16, so the header is invalid, one candidate of E 80 at offset 0 and a packet of
    beats beats."""
    case = make_search(generator, tag=tag, rnti=rnti, k_size=80, spans=[(80, 0)], transmissions=[],
                       length=8 * beats)
    case.descriptor.crc_length = 16
    return case


async def lone_search(env, log, case, gap_percent=0):
    """Runs one search with its packet at tvalid gaps of gap_percent. Returns the entry and the cycles of its
    first and last beat."""
    marks = len(log.first_beats), len(log.last_beats)
    env.stream.gap_percent = gap_percent
    entry = await env.search(case)
    await env.wait_idle()
    env.stream.gap_percent = 0
    return entry, log.first_beats[marks[0]], log.last_beats[marks[1]]


def check_summary_words(entry, flags, word1, word3=0):
    """Summary words 0, 1 and 3 to 7 as the specification gives them, word 2 aside."""
    tag = entry.case.descriptor.tag
    words = entry.observed[-1]
    want = REGS.LMT_DL_REC_VALID | REGS.LMT_DL_REC_SUMMARY | flags | tag << REGS.LMT_DL_REC_TAG_SHIFT
    assert words[0] == want, f"search {tag}: summary word 0 {words[0]:#010x}, expected {want:#010x}"
    assert words[1] == word1, f"search {tag}: summary word 1 {words[1]:#010x}, expected {word1:#010x}"
    assert words[3:] == [word3, 0, 0, 0, 0], f"search {tag}: summary words 3 to 7 {words[3:]}"


@cocotb.test()
async def invalid_header_search_cycles(dut):
    """A search with an invalid header (K 80, CRC length 16) alone after reset, with packets of 20, 5 and 1 beats
    at full rate and of 20 and 5 beats with tvalid gaps: HEADER_INVALID, the candidate count, zero counts, and
    search cycles from the first beat to the cycle after the last beat."""
    env = DlEnv(dut, seed=77, watchdog_cycles=100_000)
    generator = np.random.default_rng(77)
    log = PortLog(env)

    # The search decodes nothing, so with nothing ahead of it it is done and the oldest from the cycle after
    # its last beat, L + 1. That gives L + 1 - F, or B beats at full rate.
    for beats, gap_percent in ((20, 0), (5, 0), (1, 0), (20, 50), (5, 70)):
        await env.start()
        await env.write_ok(REGS.LMT_DL_CFG, 0)
        await env.write_ok(REGS.LMT_IRQ_ENABLE, 0x7)
        entry, first, last = await lone_search(env, log, invalid_header_search(generator, 0x30, beats), gap_percent)
        assert entry.packet.first_cycle == first and entry.packet.last_cycle == last, \
            f"stream source and port log disagree on the beats {first}..{last}"
        if gap_percent:
            assert last - first + 1 > beats, f"{beats} beats with gaps took {last - first + 1} cycles"
        else:
            assert last - first + 1 == beats, f"{beats} beats at full rate took {last - first + 1} cycles"
        check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID, 1)
        check_search_cycles(entry, search_cycles(first, last + 1))
    log.stop()
    env.check()


async def behind_decoding_search(env, log, generator, case):
    """Runs case behind a search at L = 8 that decodes past case's last beat. Returns the entry, the cycle of its
    first beat and that of the summary ahead."""
    config = search_model.Config(list_size=8)
    await env.configure(config)
    await env.search(small_search(generator, 0x40, levels=(1, 16), config=config))
    await env.configure(case.descriptor.config)
    entry = await env.search(case)
    await env.wait_idle()
    ahead_summary = summaries_queued(log, len(env.done))[-2]
    first, last = log.first_beats[-1], log.last_beats[-1]
    assert last + 1 < ahead_summary + 1, f"last beat in {last}, summary ahead in {ahead_summary}"
    return entry, first, ahead_summary


async def no_decode_searches(env, log, searches):
    """Runs searches of K 64 that decode nothing, each alone in the block at full rate and with tvalid gaps.
    searches: (spans, beats, summary word 1)."""
    # Nothing is decoded, so the search is done from the cycle after its last beat, L + 1, and nothing is ahead
    # of it: L + 1 - F.
    generator = np.random.default_rng(78)
    tag = 0
    for spans, beats, word1 in searches:
        for gap_percent in (0, 60):
            tag += 1
            case = make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans, transmissions=[],
                               length=8 * beats)
            entry, first, last = await lone_search(env, log, case, gap_percent)
            check_summary_words(entry, 0, word1)
            check_search_cycles(entry, search_cycles(first, last + 1))


@cocotb.test()
async def invalid_candidate_search_cycles(dut):
    """Searches with a valid header whose candidates all have E below K, alone in the block: search cycles run
    from the first beat to the cycle after the last beat."""
    env = DlEnv(dut, seed=78, watchdog_cycles=100_000)
    await env.start()
    log = PortLog(env)
    await no_decode_searches(env, log, [([(40, 0)], 20, 1 | 1 << 16), ([(40, 0), (63, 40)], 3, 2 | 2 << 16)])
    log.stop()
    await env.finish()


@cocotb.test()
async def span_error_search_cycles(dut):
    """Searches with a valid header that decode nothing because the span of a candidate ends past the packet,
    alone or beside a candidate with E below K, alone in the block: search cycles run from the first beat to the
    cycle after the last beat."""
    env = DlEnv(dut, seed=81, watchdog_cycles=100_000)
    await env.start()
    log = PortLog(env)
    searches = [([(216, 0)], 10, 1 | 1 << 24), ([(216, 0), (60, 8)], 12, 2 | 1 << 16 | 1 << 24)]
    await no_decode_searches(env, log, searches)
    log.stop()
    await env.finish()


@cocotb.test()
async def no_decode_behind_search_cycles(dut):
    """Searches with a valid header that decode nothing (E below K, a span past the packet, one of each) behind
    a search that decodes past their last beat: search cycles run from the first beat to the cycle after the
    summary ahead."""
    env = DlEnv(dut, seed=83, watchdog_cycles=200_000)
    await env.start()
    generator = np.random.default_rng(83)
    log, clearer = await watch_summaries(env)

    # done from L + 1 but the oldest only from the cycle after the summary ahead, Q + 1: Q + 1 - F
    searches = [
        ([(40, 0)], 20, 1 | 1 << 16),
        ([(216, 0)], 10, 1 | 1 << 24),
        ([(216, 0), (60, 8)], 12, 2 | 1 << 16 | 1 << 24),
    ]
    for tag, (spans, beats, word1) in enumerate(searches, start=1):
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans, transmissions=[],
                           length=8 * beats)
        entry, first, ahead_summary = await behind_decoding_search(env, log, generator, case)
        check_summary_words(entry, 0, word1)
        check_search_cycles(entry, search_cycles(first, ahead_summary + 1))
    await env.finish()
    clearer.cancel()
    log.stop()


@cocotb.test()
async def slow_packet_search_cycles(dut):
    """A one-candidate search and a four-candidate one whose packets come with tvalid gaps and are held back long
    after every span has been sent, so that every result is in well before the last beat: search cycles run
    from the first beat to the cycle after the last beat."""
    env = DlEnv(dut, seed=79, watchdog_cycles=200_000)
    await env.start()
    generator = np.random.default_rng(79)
    log = PortLog(env)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_HIT)
    clearer = cocotb.start_soon(clear_irq(env, log, REGS.LMT_DL_IRQ_HIT))

    # The last hit of the last candidate dispatched is queued before the last beat, so every result is in by
    # then and the search is done from the cycle after its last beat: L + 1 - F.
    searches = [
        (small_search(generator, 1, levels=(1,), length=108 + 400), 1500, 50),
        (small_search(generator, 2, levels=(1, 2, 1, 2), length=6 * 108 + 240), 2500, 70),
    ]
    for case, hold, gap_percent in searches:
        entry, first, last = await held_search(env, log, case, hold, gap_percent)
        beats = len(case.packet_llrs()) // 8
        assert last - first + 1 > beats + hold, f"search {case.descriptor.tag}: {beats} beats in {last - first + 1}"
        check_search_cycles(entry, search_cycles(first, last + 1))
    await env.finish()
    clearer.cancel()
    log.stop()


@cocotb.test()
async def invalid_header_waits_and_closes(dut):
    """Searches with an invalid header whose search cycles end in a cycle other than the one after the last
    beat: behind a search that decodes past it, and closed without a packet by the timeout and by the packet
    of the search behind it."""
    env = DlEnv(dut, seed=80, watchdog_cycles=300_000)
    await env.start()
    generator = np.random.default_rng(80)
    log, clearer = await watch_summaries(env)

    # behind a search that decodes past the last beat: the search is done from L + 1 but the oldest only from
    # the cycle after the summary ahead is queued, Q + 1, so Q + 1 - F
    config = search_model.Config(list_size=8)
    await env.configure(config)
    await env.search(small_search(generator, 1, levels=(1, 16), config=config))
    invalid = invalid_header_search(generator, 2, 5, rnti=RNTI)
    entry = await env.submit(invalid)
    env.send_packet(invalid, entry)
    await env.wait_idle()
    ahead_summary = summaries_queued(log, 2)[0]
    first, last = log.first_beats[-1], log.last_beats[-1]
    assert last + 1 < ahead_summary + 1, f"last beat in {last}, summary ahead in {ahead_summary}"
    check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID, 1)
    check_search_cycles(entry, search_cycles(first, ahead_summary + 1))
    await env.configure(search_model.Config())

    # closed by the timeout with nothing ahead: done in the counted cycle that reaches 256, counted from the
    # submit
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    entry = await env.submit(invalid_header_search(generator, 3, 5, rnti=RNTI), packet=False)
    await env.wait_idle()
    submit = log.submits()[-1]
    check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID | REGS.LMT_DL_REC_MISSING, 1)
    check_search_cycles(entry, search_cycles(submit, log.close_cycle(submit + 1, TIMEOUT_UNIT)))

    # closed by the packet of the search behind it, in the cycle in which that packet is first presented
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 15)
    entry = await env.submit(invalid_header_search(generator, 4, 5, rnti=RNTI), packet=False)
    await env.cycles(100)
    await env.search(small_search(generator, 5))
    await env.wait_idle()
    submit = log.submits()[-2]
    bind = log.presented[-1]
    assert bind < log.close_cycle(submit + 1, 16 * TIMEOUT_UNIT), "the packet came after the timeout"
    check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID | REGS.LMT_DL_REC_MISSING, 1)
    check_search_cycles(entry, search_cycles(submit, bind))
    summaries_queued(log, 5)

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def invalid_header_other_ends(dut):
    """Searches with an invalid header that end with their packet: behind a search whose summary comes during
    the packet, and with CFG.flips 9 and a packet of 1,030 beats. Search cycles run from the first beat to the
    cycle after the last beat."""
    env = DlEnv(dut, seed=82, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(82)
    log, clearer = await watch_summaries(env)

    # behind a search whose summary is queued during the packet: done and the oldest from L + 1
    await env.search(small_search(generator, 1, levels=(1,)))
    invalid = small_search(generator, 2, levels=(1,), length=8 * 600)
    invalid.descriptor.k_size = 35
    entry = await env.submit(invalid)
    env.send_packet(invalid, entry)
    await env.wait_idle()
    ahead_summary = summaries_queued(log, 2)[0]
    first, last = log.first_beats[-1], log.last_beats[-1]
    assert ahead_summary + 1 < last + 1, f"summary ahead in {ahead_summary}, last beat in {last}"
    check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID, 1)
    check_search_cycles(entry, search_cycles(first, last + 1))

    # flips above 8 and a packet of 1,030 beats, alone: L + 1 - F
    flipped = search_model.Config(flips=9)
    await env.configure(flipped)
    entry, first, last = await lone_search(env, log, small_search(generator, 3, levels=(1, 2), config=flipped,
                                                                  length=8 * 1030))
    summaries_queued(log, 3)
    check_summary_words(entry, REGS.LMT_DL_REC_HEADER_INVALID | REGS.LMT_DL_REC_OVERFLOW, 2)
    check_search_cycles(entry, search_cycles(first, last + 1))
    await env.configure(search_model.Config())

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_OVERFLOW)


# search cycles of the remaining kinds of search
# a hit's result is returned this many cycles before its record is queued
HIT_RETURN = 8


def fill_search(generator, tag, spans, beats, k_size=64, hit_indices=(), config=None):
    """A search of K k_size over a packet of beats beats of noise, with a clean DCI on each candidate of
    hit_indices."""
    return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=hits(*hit_indices),
                       length=8 * beats, config=config)


def summary_word1(case):
    """Summary word 1 of the model's records for case."""
    return search_model.run(case.descriptor, case.packet_llrs(), leaves=LEAVES)[-1].to_words()[1]


@cocotb.test()
async def no_decode_kinds_search_cycles(dut):
    """Searches alone in the block that decode nothing for the reasons the other cases leave out: header faults
    (K 165, a candidate count of 0 and of 65) and candidates with E past 8,192, with a span past the LLR buffer
    or, with an E below K, past a one-beat packet. Packets of 1, 1,024 and 1,025 beats at full rate and short
    ones with tvalid gaps. Search cycles run from the first beat to the cycle after the last beat."""
    env = DlEnv(dut, seed=84, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(84)
    log = PortLog(env)

    # nothing is decoded and nothing is ahead: L + 1 - F
    invalid_headers = [
        ({"k_size": 165}, 1, 0),
        ({"k_size": 165}, 9, 60),
        ({"candidate_count": 0}, 3, 0),
        ({"candidate_count": 65}, 1025, 0),
    ]
    invalid_candidates = [
        ([(8193, 0)], 1, 0),
        ([(16383, 0), (216, 8100)], 1024, 0),
        ([(8192, 1), (40, 0)], 20, 50),
        # invalid and past the packet, so counted as invalid only, beside a span past the packet
        ([(216, 8000), (108, 0)], 1, 0),
        ([(216, 8000), (120, 0)], 14, 60),
    ]
    searches = [(fault, [(108, 0)], beats, gap_percent) for fault, beats, gap_percent in invalid_headers]
    searches += [({}, spans, beats, gap_percent) for spans, beats, gap_percent in invalid_candidates]
    for tag, (fault, spans, beats, gap_percent) in enumerate(searches, start=1):
        case = fill_search(generator, tag, spans, beats)
        for name, value in fault.items():
            setattr(case.descriptor, name, value)
        entry, first, last = await lone_search(env, log, case, gap_percent)
        if gap_percent:
            assert last - first + 1 > beats, f"{beats} beats with gaps took {last - first + 1} cycles"
        word1 = summary_word1(case)
        if case.descriptor.header_valid():
            assert get_field(word1, REGS.LMT_DL_SUM_INVALID_MASK) + get_field(word1, REGS.LMT_DL_SUM_SPAN_ERR_MASK) \
                == len(spans), f"search {tag}: the model decodes a candidate"
            flags = 0
        else:
            flags = REGS.LMT_DL_REC_HEADER_INVALID
        flags |= REGS.LMT_DL_REC_OVERFLOW if beats > 1024 else 0
        check_summary_words(entry, flags, word1)
        check_search_cycles(entry, search_cycles(first, last + 1))
    log.stop()
    await env.finish()
    await env.expect_error_bits(REGS.LMT_DL_ERR_OVERFLOW)


@cocotb.test()
async def behind_closed_search_cycles(dut):
    """Searches that decode nothing behind a search that decodes nothing either: behind a search without a packet
    that their own one-beat packet closes, behind one that the timeout closes just before their packet, and
    behind a search with an invalid header whose 300-beat packet runs just before theirs. The search behind
    counts to the later of the cycle after its last beat and the cycle after the summary ahead."""
    env = DlEnv(dut, seed=86, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(86)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    log, clearer = await watch_summaries(env)

    # Each search ahead is done from its close or from the cycle after its last beat. The search behind is done
    # from L + 1 and the oldest from Q + 1, the cycle after the summary ahead is queued: max(L, Q) + 1 - F.
    async def run_behind(entry, gap_percent=0):
        env.stream.gap_percent = gap_percent
        env.send_packet(entry.case, entry)
        await env.wait_idle()
        env.stream.gap_percent = 0
        ahead_summary = summaries_queued(log, len(env.done))[-2]
        first, last = log.first_beats[-1], log.last_beats[-1]
        check_summary_words(entry, entry.expected[-1][0] & REGS.LMT_DL_REC_HEADER_INVALID, summary_word1(entry.case))
        check_search_cycles(entry, search_cycles(first, max(last, ahead_summary) + 1))
        return ahead_summary, last

    # closed by the one-beat packet of an invalid-header search behind it, in the cycle the packet is presented
    lost = await env.submit(small_search(generator, 1), packet=False)
    entry = await env.submit(invalid_header_search(generator, 2, 1, rnti=RNTI))
    await env.cycles(60)
    ahead_summary, last = await run_behind(entry)
    submit = log.submits()[-2]
    bind = log.presented[-1]
    assert bind < log.close_cycle(submit + 1, TIMEOUT_UNIT), "the packet came after the timeout"
    assert ahead_summary > last, f"summary ahead in {ahead_summary}, last beat in {last}"
    check_summary_words(lost, REGS.LMT_DL_REC_MISSING, 2)
    check_search_cycles(lost, search_cycles(submit, bind))

    # closed by the timeout, and the one-beat packet behind presented two cycles later
    lost = await env.submit(small_search(generator, 3), packet=False)
    submit = log.submits()[-1]
    entry = await env.submit(fill_search(generator, 4, [(40, 0), (108, 0)], 1))
    close = log.close_cycle(submit + 1, TIMEOUT_UNIT)
    while env.cycle < close + 2:
        await RisingEdge(dut.clk)
    await run_behind(entry)
    assert log.presented[-1] > close, f"the packet was presented in {log.presented[-1]}, the close is in {close}"
    check_search_cycles(lost, search_cycles(submit, close))

    # an invalid header with a 300-beat packet ahead, and a one-beat packet and a 20-beat one with gaps behind
    for tag, beats, gap_percent in ((5, 1, 0), (7, 20, 50)):
        ahead = await env.submit(invalid_header_search(generator, tag, 300, rnti=RNTI))
        entry = await env.submit(fill_search(generator, tag + 1, [(40, 0), (216, 8000)], beats))
        env.send_packet(ahead.case, ahead)
        await run_behind(entry, gap_percent)
        check_search_cycles(ahead, search_cycles(log.first_beats[-2], log.last_beats[-2] + 1))

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)


@cocotb.test()
async def timeout_rewritten_and_paused_search_cycles(dut):
    """Searches without a packet closed by the timeout: PKT_TIMEOUT lowered from 255 to 0 after 600 counted
    cycles closes the search in the next counted cycle, PKT_TIMEOUT raised from 0 to 3 after 100 makes it count
    to 1,024, and an orphan packet with tvalid gaps pauses the count while it is presented or in progress.
    Search cycles run from the submit to the close."""
    env = DlEnv(dut, seed=87, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(87)
    log = PortLog(env)

    def timeout_writes():
        return [cycle for address, cycle in log.writes if address == REGS.LMT_DL_PKT_TIMEOUT]

    # a write accepted in cycle W applies from W + 1
    for tag, (before, after, at) in enumerate(((0xFF, 0, 600), (0, 3, 100)), start=1):
        await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, before)
        entry = await env.submit(small_search(generator, tag), packet=False)
        submit = log.submits()[-1]
        while env.cycle < submit + at:
            await RisingEdge(dut.clk)
        await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, after)
        await env.wait_idle()
        written = timeout_writes()[-1]
        reached = written - submit
        assert reached < (before + 1) * TIMEOUT_UNIT, f"the write came after {reached} counted cycles"
        limit = (after + 1) * TIMEOUT_UNIT
        close = written + 1 if limit <= reached else log.close_cycle(submit + 1, limit)
        check_search_cycles(entry, search_cycles(submit, close))

    # an orphan packet of 150 beats with gaps, presented 60 cycles into the count
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    entry = await env.submit(small_search(generator, 3), packet=False)
    submit = log.submits()[-1]
    await env.cycles(60)
    env.stream.gap_percent = 50
    orphan = env.stream.send_nowait(Packet(llrs=[5] * 1200, tag=0x99))
    await env.wait_idle()
    env.stream.gap_percent = 0
    close = log.close_cycle(submit + 1, TIMEOUT_UNIT)
    assert submit < log.presented[-1] and orphan.last_cycle < close, \
        f"orphan packet {log.presented[-1]}..{orphan.last_cycle} outside the count from {submit} to {close}"
    assert orphan.last_cycle - log.presented[-1] + 1 > 150, "the orphan packet came without gaps"
    check_search_cycles(entry, search_cycles(submit, close))

    log.stop()
    await env.finish()
    assert await env.read_value(REGS.LMT_DL_DROP_COUNT) == 1
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING | REGS.LMT_DL_ERR_ORPHAN)


async def watch_records(env):
    """A port log with HIT and SUMMARY raising irq, cleared after every rise."""
    log = PortLog(env)
    bits = REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY
    await env.write_ok(REGS.LMT_IRQ_ENABLE, bits)
    clearer = cocotb.start_soon(clear_irq(env, log, bits))
    return log, clearer


def records_queued(env, log, entry):
    """Cycle in which each record of entry was queued, with HIT and SUMMARY enabled, and whether irq rose for it,
    which makes that cycle exact. The records of every search done so far must account for every rise."""
    cycles = sorted([(cycle, True) for cycle in log.irq_rises] + [(cycle, False) for cycle in log.merged])
    total = sum(len(done.observed) for done in env.done)
    assert len(cycles) == total, f"irq rose for {len(cycles)} records, expected {total}: {cycles}"
    index = env.done.index(entry)
    start = sum(len(done.observed) for done in env.done[:index])
    return cycles[start:start + len(entry.observed)]


async def records_search(env, log, case, gap_percent=0):
    """Runs one search alone. Returns the entry, the cycles of its first and last beat and the cycles of its
    records."""
    marks = len(log.first_beats), len(log.last_beats)
    await env.configure(case.descriptor.config)
    env.stream.gap_percent = gap_percent
    entry = await env.search(case)
    await env.wait_idle()
    env.stream.gap_percent = 0
    return entry, log.first_beats[marks[0]], log.last_beats[marks[1]], records_queued(env, log, entry)


def check_all_hit_cycles(entry, first, last, records, ahead=None):
    """Every candidate decoded gives a hit, so the search is done from the later of L + 1 and the last hit's
    return, H - 8, and the oldest from the cycle after the summary ahead, Q + 1."""
    tag = entry.case.descriptor.tag
    summary = entry.expected[-1]
    decoded = get_field(summary[3], REGS.LMT_DL_SUM_DECODED_MASK)
    assert decoded and decoded == get_field(summary[1], REGS.LMT_DL_SUM_HITS_MASK), \
        f"search {tag}: {decoded} decoded, not all of them hits"
    hit, exact = records[-2]
    assert exact, f"search {tag}: the last hit raised no irq of its own"
    done = max(last + 1, hit - HIT_RETURN)
    if ahead is not None:
        done = max(done, ahead + 1)
    cocotb.log.info(f"search {tag}: first beat {first}, last beat {last}, last hit queued {hit}, summary ahead "
                    f"{ahead}, done from {done}")
    check_search_cycles(entry, search_cycles(first, done))
    return hit


@cocotb.test()
async def decoding_search_cycles(dut):
    """Searches in which every candidate decoded gives a hit: one candidate, three at L = 8 with early_stop beside
    an invalid candidate and a span past the packet, the same with tvalid gaps, a 1,024-beat packet whose last
    span ends with it, a candidate that passes at its first retry, a search behind one that ends with a long
    decode without a hit, and a 1,030-beat packet whose hits all come before its last beat. A hit's result is
    returned 8 cycles before its record is queued, so search cycles run to the latest of the cycle after the last
    beat, 8 cycles before the last hit and the cycle after the summary ahead. Searches that also decode a
    candidate without a hit (a hit and then noise at L = 4, noise ended early at L = 8, another RNTI's DCI between
    two hits at L = 1) count to between that cycle and the one in which their summary is queued."""
    env = DlEnv(dut, seed=88, watchdog_cycles=200_000)
    await env.start()
    generator = np.random.default_rng(88)
    log, clearer = await watch_records(env)

    wide = search_model.Config(list_size=8, early_stop=True)
    mixed = aggregation_spans((1, 2, 4)) + [(40, 0), (216, 700)]
    searches = [
        (fill_search(generator, 1, [(108, 0)], 14, hit_indices=(0,)), 0),
        (fill_search(generator, 2, mixed, 756 // 8 + 1, hit_indices=(0, 1, 2), config=wide), 0),
        (fill_search(generator, 3, mixed, 756 // 8 + 1, hit_indices=(0, 1, 2), config=wide), 60),
        (fill_search(generator, 4, [(108, 0), (1728, 6464)], 1024, hit_indices=(0, 1),
                     config=search_model.Config(list_size=2)), 0),
    ]
    # every hit's result comes after the last beat
    for case, gap_percent in searches:
        entry, first, last, records = await records_search(env, log, case, gap_percent)
        hit = check_all_hit_cycles(entry, first, last, records)
        assert hit - HIT_RETURN > last + 1, f"search {case.descriptor.tag}: last hit in {hit}, last beat in {last}"

    # fails at attempt 0 and passes at attempt 1
    retry = retry_cases.find("dl", 64, 108, 24, 1, False, 1, retry_cases.FIRST_RETRY, 2.0, seed=5, rnti=RNTI,
                             leaves=LEAVES, correct=True)
    case = fill_search(generator, 5, [(108, 0)], 14, config=search_model.Config(flips=1))
    case.llrs[:108] = [int(value) for value in retry.llr]
    entry, first, last, records = await records_search(env, log, case)
    assert get_field(entry.observed[0][1], REGS.LMT_DL_HIT_ATTEMPT_MASK) == 1, "the hit did not come at attempt 1"
    check_all_hit_cycles(entry, first, last, records)

    # behind a search whose last candidate decodes noise at L = 8, with the packet behind sent at once
    ahead_case = fill_search(generator, 6, aggregation_spans((1, 4)), 540 // 8 + 1, hit_indices=(0,),
                             config=search_model.Config(list_size=8))
    case = fill_search(generator, 7, aggregation_spans((1, 2)), 324 // 8 + 1, hit_indices=(0, 1))
    await env.configure(ahead_case.descriptor.config)
    ahead = await env.search(ahead_case)
    await env.configure(case.descriptor.config)
    entry = await env.search(case)
    await env.wait_idle()
    ahead_summary, exact = records_queued(env, log, ahead)[-1]
    assert exact, "the summary ahead raised no irq of its own"
    assert log.presented[-1] < log.first_beats[-1], "the packet behind did not wait for the LLR buffer"
    check_all_hit_cycles(entry, log.first_beats[-1], log.last_beats[-1], records_queued(env, log, entry),
                         ahead_summary)

    # every hit before the last beat of a packet past 1,024 beats: L + 1 - F
    case = fill_search(generator, 8, aggregation_spans((1, 2)), 1030, hit_indices=(0, 1))
    entry, first, last, records = await records_search(env, log, case)
    assert records[-2][0] < last, f"last hit in {records[-2][0]}, last beat in {last}"
    check_all_hit_cycles(entry, first, last, records)

    # A candidate decoded without a hit returns its result unseen, so the search is done between the bound of
    # its hits and its own summary, S: max(L + 1, H - 8) - F to S - F.
    searches = [
        fill_search(generator, 11, aggregation_spans((1, 2)), 324 // 8 + 1, hit_indices=(0,),
                    config=search_model.Config(list_size=4)),
        fill_search(generator, 12, aggregation_spans((2, 4)), 648 // 8 + 1,
                    config=search_model.Config(list_size=8, early_stop=True)),
        make_search(generator, tag=13, rnti=RNTI, k_size=64, spans=aggregation_spans((1, 1, 2)),
                    transmissions=hits(0, 2) + [Transmission(1, OTHER_RNTI, HIGH_SNR)]),
    ]
    for case in searches:
        entry, first, last, records = await records_search(env, log, case)
        tag = case.descriptor.tag
        summary = entry.expected[-1]
        decoded = get_field(summary[3], REGS.LMT_DL_SUM_DECODED_MASK)
        assert decoded > get_field(summary[1], REGS.LMT_DL_SUM_HITS_MASK), f"search {tag}: every decode is a hit"
        if case.descriptor.config.early_stop:
            assert get_field(summary[3], REGS.LMT_DL_SUM_EARLY_MASK), f"search {tag}: no candidate ended early"
        queued, exact = records[-1]
        assert exact, f"search {tag}: the summary raised no irq of its own"
        least = max([last + 1] + [cycle - HIT_RETURN for cycle, _ in records[:-1]])
        observed = entry.observed[-1][2]
        cocotb.log.info(f"search {tag}: search cycles {observed}, bounds {least - first}..{queued - first}")
        assert least - first <= observed <= queued - first, \
            f"search {tag}: search cycles {observed} outside {least - first}..{queued - first}"

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_OVERFLOW)


@cocotb.test()
async def result_queue_full_search_cycles(dut):
    """The result queue fills while the reader waits. A search that decodes nothing behind a search whose summary
    waits for room counts to the cycle after that summary is queued. A search whose only hit takes the last free
    entry and whose summary then waits for 300 cycles counts to 8 cycles before its hit was queued, and a search
    closed by the timeout while the queue is full counts to its close."""
    env = DlEnv(dut, seed=90, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(90)
    log = PortLog(env)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY)
    clearer = cocotb.start_soon(clear_irq(env, log, REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY))
    env.pause_reader()

    # sixteen hits fill the queue, so the summary ahead is queued only after the first pop, in Q: Q + 1 - F
    clean = [Transmission(index, RNTI, None) for index in range(16)]
    await env.search(make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=aggregation_spans((1,) * 16),
                                 transmissions=clean))
    entry = await env.search(fill_search(generator, 2, [(40, 0)], 1))
    await wait_results(env, 16)
    await env.cycles(300)
    assert (await env.status())["results"] == 16
    env.resume_reader()
    await env.wait_idle()
    ahead_summary = summaries_queued(log, 2)[0]
    last = log.last_beats[-1]
    assert ahead_summary > last + 300, f"summary ahead in {ahead_summary}, last beat behind in {last}"
    check_search_cycles(entry, search_cycles(log.first_beats[-1], ahead_summary + 1))

    # fourteen hits and a summary, then the search's own hit as the sixteenth record: max(L + 1, H - 8) - F
    env.pause_reader()
    clean = [Transmission(index, RNTI, None) for index in range(14)]
    await env.search(make_search(generator, tag=3, rnti=RNTI, k_size=64, spans=aggregation_spans((1,) * 14),
                                 transmissions=clean))
    await wait_results(env, 15)
    await env.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY)
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY)
    marks = len(log.irq_rises), len(log.first_beats), len(log.last_beats)
    entry = await env.search(small_search(generator, 4, levels=(2,)))
    await wait_results(env, 16)
    await env.cycles(300)
    assert (await env.status())["results"] == 16
    env.resume_reader()
    await env.wait_idle()
    assert not log.merged, f"two records raised irq once, by cycle {log.merged}"
    hit, summary = log.irq_rises[marks[0]:]
    first, last = log.first_beats[marks[1]], log.last_beats[marks[2]]
    assert summary > hit + 300, f"hit queued in {hit}, summary in {summary}"
    done = max(last + 1, hit - HIT_RETURN)
    cocotb.log.info(f"search 4: first beat {first}, last beat {last}, hit queued {hit}, summary {summary}")
    check_search_cycles(entry, search_cycles(first, done))

    # a search without a packet closed by the timeout while fifteen hits and a summary fill the queue: 256
    await env.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_SUMMARY)
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    env.pause_reader()
    clean = [Transmission(index, RNTI, None) for index in range(15)]
    await env.search(make_search(generator, tag=5, rnti=RNTI, k_size=64, spans=aggregation_spans((1,) * 15),
                                 transmissions=clean))
    await wait_results(env, 16)
    entry = await env.submit(small_search(generator, 6), packet=False)
    submit = log.submits()[-1]
    await env.cycles(300)
    assert (await env.status())["results"] == 16
    env.resume_reader()
    await env.wait_idle()
    check_search_cycles(entry, search_cycles(submit, log.close_cycle(submit + 1, TIMEOUT_UNIT)))

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)


async def pop_by_hand(env, log):
    """Reads the head record, pops it and scores it, with the reader paused. Returns the cycle in which the pop
    was accepted."""
    words = await env.read_record()
    await env.write_ok(REGS.LMT_DL_RES_POP, 1)
    env._check(words)
    return [cycle for address, cycle in log.writes if address == REGS.LMT_DL_RES_POP][-1]


async def queued_after(env, log, cycle, timeout=200):
    """Cycle in which the first record after cycle was queued, from the first rise of irq after it."""
    for _ in range(timeout):
        rises = [rise for rise in log.irq_rises if rise > cycle]
        if rises:
            return rises[0]
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"no record queued within {timeout} cycles of cycle {cycle}")


@cocotb.test()
async def waiting_hit_search_cycles(dut):
    """Hits whose records wait for room in a full result queue. Each search is submitted behind sixteen records
    and held for 1,500 cycles, so its first hit record waits and its next candidate has finished its decode.
    One pop makes room, the first record is queued 8 cycles after the pop, and the next result is handed over
    in the cycle after that. At K = 64 a second hit returns 2 cycles after the first record is queued although
    its own record then waits for the next pop, and a candidate without a hit returns 1 cycle after it. At
    K = 164 (A = 140) the second hit returns 4 cycles after it."""
    env = DlEnv(dut, seed=91, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(91)
    log, clearer = await watch_records(env)
    env.pause_reader()

    # fifteen hits and a summary fill the queue
    clean = [Transmission(index, RNTI, None) for index in range(15)]
    await env.search(make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=aggregation_spans((1,) * 15),
                                 transmissions=clean))
    await wait_results(env, 16)

    # the next candidate in dispatch order returns max(L + 1, q + handover) - F
    searches = [
        (make_search(generator, tag=2, rnti=RNTI, k_size=64, spans=aggregation_spans((1, 1)),
                     transmissions=[Transmission(0, RNTI, None), Transmission(1, RNTI, None)]), 2, 2),
        (make_search(generator, tag=3, rnti=RNTI, k_size=64, spans=aggregation_spans((1, 1)),
                     transmissions=[Transmission(0, RNTI, None)]), 1, 1),
        (make_search(generator, tag=4, rnti=RNTI, k_size=164, spans=aggregation_spans((2, 2)),
                     transmissions=[Transmission(0, RNTI, None), Transmission(1, RNTI, None)]), 4, 2),
    ]
    checks = []
    for case, handover, hit_count in searches:
        tag = case.descriptor.tag
        entry = await env.search(case)
        entry.bound_check = False
        assert len(entry.expected) == hit_count + 1, f"search {tag}: the model gives {len(entry.expected) - 1} hits"
        assert get_field(entry.expected[-1][3], REGS.LMT_DL_SUM_DECODED_MASK) == 2
        while entry.packet.last_cycle is None:
            await RisingEdge(dut.clk)
        await env.cycles(1500)
        assert (await env.status())["results"] == 16, f"search {tag}: the result queue is not full"
        assert not int(dut.irq.value), f"search {tag}: irq still high before the pop"

        # one pop lets the first hit record in, and the next result follows it
        pop = await pop_by_hand(env, log)
        queued = await queued_after(env, log, pop)
        assert queued == pop + 8, f"search {tag}: pop in cycle {pop}, waiting record queued in {queued}"
        done = max(entry.packet.last_cycle + 1, queued + handover)
        cocotb.log.info(f"search {tag}: first beat {entry.packet.first_cycle}, last beat {entry.packet.last_cycle}, "
                        f"pop {pop}, first hit queued {queued}, done from {done}")
        checks.append((entry, done))

        # the second hit waits for another pop, and the summary for one more
        await env.cycles(300)
        assert (await env.status())["results"] == 16, f"search {tag}: a record was queued without room"
        for _ in range(hit_count):
            await pop_by_hand(env, log)
        while (await env.status())["results"] < 16:
            await env.cycles(8)

    env.resume_reader()
    await env.wait_idle()
    for entry, done in checks:
        check_search_cycles(entry, search_cycles(entry.packet.first_cycle, done))
    await env.finish()
    clearer.cancel()
    log.stop()


@cocotb.test()
async def timeout_written_at_limit_search_cycles(dut):
    """PKT_TIMEOUT written in the cycle in which a search without a packet reaches its limit, and in the cycle
    before. Raised from 0 to 3 in the cycle that reaches 256, the old limit closes the search in that cycle and
    the search behind it counts to 1,024. Raised one cycle earlier, the search counts to 1,024. Lowered from 3 to
    0 in the cycle that reaches 256, the search is closed in the next cycle, and lowered one cycle earlier, it
    is closed on reaching 256. Search cycles run from the submit to the close."""
    env = DlEnv(dut, seed=92, watchdog_cycles=100_000)
    await env.start()
    generator = np.random.default_rng(92)
    log, clearer = await watch_summaries(env)

    def timeout_writes():
        return [cycle for address, cycle in log.writes if address == REGS.LMT_DL_PKT_TIMEOUT]

    async def write_timeout_in(cycle, value):
        while env.cycle < cycle - 1:
            await RisingEdge(dut.clk)
        assert env.cycle == cycle - 1, f"cycle {cycle - 1} passed before the write was presented"
        await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, value)
        assert timeout_writes()[-1] == cycle, f"PKT_TIMEOUT write accepted in {timeout_writes()[-1]}, not {cycle}"

    # raised in the cycle that reaches the old limit, with a second search waiting behind
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    first = await env.submit(small_search(generator, 1), packet=False)
    first_submit = log.submits()[-1]
    second = await env.submit(small_search(generator, 2), packet=False)
    second_submit = log.submits()[-1]
    reach = log.close_cycle(first_submit + 1, TIMEOUT_UNIT)
    assert reach == first_submit + TIMEOUT_UNIT and second_submit < reach
    await write_timeout_in(reach, 3)
    await env.wait_idle()
    first_summary = summaries_queued(log, 2)[0]
    second_close = log.close_cycle(reach + 1, 4 * TIMEOUT_UNIT)
    check_missing_bound(1, first_summary, reach, 0)
    check_search_cycles(first, search_cycles(first_submit, reach))
    check_search_cycles(second, search_cycles(second_submit, max(second_close, first_summary + 1)))

    # (search tag, value before, value after, cycle of the write after the submit, close after the submit)
    cases = [(3, 0, 3, TIMEOUT_UNIT - 1, 4 * TIMEOUT_UNIT),
             (4, 3, 0, TIMEOUT_UNIT, TIMEOUT_UNIT + 1),
             (5, 3, 0, TIMEOUT_UNIT - 1, TIMEOUT_UNIT)]
    for tag, before, after, at, closed in cases:
        await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, before)
        entry = await env.submit(small_search(generator, tag), packet=False)
        submit = log.submits()[-1]
        await write_timeout_in(submit + at, after)
        await env.wait_idle()
        close = submit + closed
        assert not log.stream_busy & set(range(submit, close + 1)), f"search {tag}: a packet paused the count"
        check_missing_bound(tag, summaries_queued(log, tag)[-1], close, 0)
        check_search_cycles(entry, search_cycles(submit, close))

    await env.finish()
    clearer.cancel()
    log.stop()
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)


CASES = [
    "first_register_transfer_after_reset",
    "low_address_bits_and_prot",
    "error_interrupt_on_rising_bits",
    "interrupt_mask_and_record_visibility",
    "axil_channels_independent",
    "summary_cycles_exclude_queue_wait",
    "staging_kept_and_count_limits_entries",
    "payload_word_boundaries",
    "same_tag_binds_oldest",
    "first_candidate_never_reuses",
    "missing_packet_with_invalid_header",
    "timeout_pauses_for_packets",
    "missing_closed_behind_decoding_search",
    "missing_closed_behind_invalid_header",
    "two_missing_packets_in_a_row",
    "missing_closed_by_packet_behind_missing",
    "summary_cycles_exact",
    "invalid_header_search_cycles",
    "invalid_candidate_search_cycles",
    "span_error_search_cycles",
    "no_decode_behind_search_cycles",
    "slow_packet_search_cycles",
    "invalid_header_waits_and_closes",
    "invalid_header_other_ends",
    "no_decode_kinds_search_cycles",
    "behind_closed_search_cycles",
    "timeout_rewritten_and_paused_search_cycles",
    "decoding_search_cycles",
    "result_queue_full_search_cycles",
    "waiting_hit_search_cycles",
    "timeout_written_at_limit_search_cycles",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_probe(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
