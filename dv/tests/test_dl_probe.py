"""lmt_dl top level: short probes of interface promises that the other modules leave unchecked."""

import numpy as np
import pytest

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, with_timeout
from lmt_model import search as search_model

from axil import OKAY, SLVERR, AxilManager
from axis import Packet
from dl_env import CLOCK_PS, LEAVES, TIMEOUT_UNIT, DlEnv, SearchEntry
from dl_stimulus import Transmission, aggregation_spans, make_search
from regs import REGS, get_field
from top_cases import marked, run_case
from top_env import expect_read, handshake_cycles

TOP = "lmt_dl"
BUILD = "tb_dl_probe"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0x2B5D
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
    await expect_read(env, REGS.LMT_CAPS | 2, 0x00000089, what="CAPS at offset + 2")
    assert await env.write(REGS.LMT_DL_SD_ID | 3, 0x5A5A0042) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_ID, 0x5A5A0042, SD_ID_FIELDS, "SD_ID written at offset + 3")
    await expect_read(env, REGS.LMT_DL_SD_ID | 1, 0x5A5A0042, SD_ID_FIELDS, "SD_ID read at offset + 1")
    assert await env.write(REGS.LMT_DL_SD_CAND(63) | 2, 0x01230456) == OKAY
    await expect_read(env, REGS.LMT_DL_SD_CAND(63), 0x01230456, SD_CAND_FIELDS, "SD_CAND[63] at offset + 2")
    assert await env.write(REGS.LMT_VERSION | 1, 0xFFFFFFFF) == OKAY
    await expect_read(env, REGS.LMT_VERSION, 0x00010000, what="VERSION after a write at offset + 1")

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
    for offset, value in ((REGS.LMT_ID, REGS.LMT_ID_DL), (REGS.LMT_VERSION, 0x00010000), (REGS.LMT_CAPS, 0x89)):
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
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_probe(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
