"""lmt_dl top level: random search mixes over the whole parameter range, stalls, register traffic and resets."""

import os

import numpy as np
import pytest

import cocotb
from cocotb.triggers import Lock, RisingEdge
from lmt_model import channel, construct
from lmt_model.search import Config

from axil import OKAY, SLVERR
from axis import Packet
from dl_env import CAPS, ScoreboardError, start_env
from dl_stimulus import Transmission, make_search, mother_length
from regs import REGS
from top_cases import marked, run_case
from top_env import VERSION, handshake_cycles

TOP = "lmt_dl"
BUILD = "tb_dl_stress"
MODULE = __name__.rsplit(".", 1)[-1]

HIGH_SNR = 8.0
LIST_SIZES = (1, 2, 4, 8)
EDGE_RNTIS = (0x0000, 0xFFFF, 0x8000, 0x0001)
N_VALUES = (64, 128, 256, 512)
LLR_BUFFER = 8192
PACKET_BEATS = 1024

CONSTANT_REGISTERS = {
    "LMT_ID": REGS.LMT_ID_DL,
    "LMT_VERSION": VERSION,
    "LMT_CAPS": CAPS,
}


# stimulus
def pick_k(generator):
    """K with the edges of the valid range drawn often."""
    draw = generator.random()
    if draw < 0.15:
        return 36
    if draw < 0.3:
        return 164
    if draw < 0.4:
        return int(generator.choice([37, 163, 64, 140]))
    return int(generator.integers(36, 165))


def boundary_lengths(k_size):
    """E on both sides of every N, of the puncture and shorten boundary and of K itself."""
    lengths = [k_size, k_size + 1, k_size + 2]
    for n_size in N_VALUES:
        lengths += [n_size - 1, n_size, n_size + 1]
    # 16K <= 7E punctures, one less shortens
    edge = -(-16 * k_size // 7)
    lengths += [edge - 1, edge, edge + 1]
    lengths += [108 * level for level in (1, 2, 4, 8, 16)]
    return sorted({length for length in lengths if k_size <= length <= LLR_BUFFER})


def pick_e(generator, k_size, invalid_percent=0):
    if invalid_percent and generator.integers(100) < invalid_percent:
        return int(generator.choice([k_size - 1, 8193, 36 - 1]))
    draw = generator.random()
    if draw < 0.6:
        lengths = boundary_lengths(k_size)
        return int(lengths[generator.integers(len(lengths))])
    if draw < 0.9:
        return int(generator.integers(k_size, 1200))
    return int(generator.integers(1200, 3000))


def pick_config(generator):
    config = Config(list_size=int(generator.choice(LIST_SIZES)), early_stop=bool(generator.integers(2)))
    draw = generator.random()
    if draw < 0.5:
        config.pm_gap_min = 0
    elif draw < 0.9:
        config.pm_gap_min = int(generator.integers(1, 25))
    else:
        config.pm_gap_min = int(generator.choice([200, 1023]))
    return config


def pick_rnti(generator):
    if generator.random() < 0.3:
        return int(generator.choice(EDGE_RNTIS))
    return int(generator.integers(0, 1 << 16))


def random_search(generator, tag, config, max_candidates=12, invalid_percent=3, short_packet_percent=5,
                  overflow_percent=0):
    """One search of random K, E, spans and transmissions.

    A DCI sent clean (noise-free, or at 8 dB below rate one half) must come back as a hit, so clean
    transmissions are used only with pm_gap_min of 24 or less. Others go at low SNR, to another RNTI or as noise.
    """
    k_size = pick_k(generator)
    rnti = pick_rnti(generator)
    other = (rnti + 1 + int(generator.integers(0, 0xFFFE))) & 0xFFFF
    count = int(generator.integers(1, max_candidates + 1))
    spans = []
    offset = 0
    for index in range(count):
        e_size = pick_e(generator, k_size, invalid_percent)
        placement = generator.random()
        if spans and placement < 0.15:
            # the previous candidate's span again, so its LLRs are reused
            spans.append(spans[-1])
            continue
        if spans and placement < 0.3:
            start = int(generator.integers(0, max(1, offset)))
        else:
            start = offset
        if start + max(e_size, 0) > LLR_BUFFER:
            start = int(generator.integers(0, max(1, LLR_BUFFER - max(e_size, 36))))
        spans.append((e_size, start))
        offset = max(offset, start + max(e_size, 0))

    sent = []
    shared_payload = channel.random_payloads(generator, 1, k_size - 24)[0]
    for index, (e_size, start) in enumerate(spans):
        if not k_size <= e_size <= LLR_BUFFER or start + e_size > LLR_BUFFER:
            continue
        draw = generator.random()
        clean_snr = None if 2 * k_size > e_size else HIGH_SNR
        if draw < 0.35 and config.pm_gap_min <= 24:
            item = Transmission(index, rnti, clean_snr)
            if generator.random() < 0.3:
                # the same DCI on another candidate, for the duplicate check
                item.payload = shared_payload.copy()
            sent.append(item)
        elif draw < 0.55:
            sent.append(Transmission(index, rnti, float(generator.uniform(-1.0, 4.0))))
        elif draw < 0.75:
            sent.append(Transmission(index, other, clean_snr))
        elif draw < 0.9:
            sent.append(Transmission(index, None))
    case = make_search(generator, tag=tag, rnti=rnti, k_size=k_size, spans=spans, transmissions=sent,
                       config=config)
    needed = -(-len(case.llrs) // 8)
    draw = generator.random()
    if draw * 100 < short_packet_percent and needed > 2:
        case.beats = int(generator.integers(1, needed))
    elif draw * 100 < short_packet_percent + overflow_percent:
        case.beats = PACKET_BEATS + int(generator.integers(1, 80))
    return case


def describe_case(case):
    d = case.descriptor
    config = d.config
    spans = ", ".join(f"({c.e_size}, {c.llr_offset})" for c in d.candidates[: d.count])
    return (f"tag {d.tag} K {d.k_size} RNTI {d.rnti:#06x} L {config.list_size} early_stop {int(config.early_stop)} "
            f"pm_gap_min {config.pm_gap_min} beats {case.beats} spans [{spans}]")


def codes_touched(cases):
    """(N, mode, L) of every valid candidate, for the log."""
    touched = set()
    for case in cases:
        d = case.descriptor
        for index in range(d.count):
            if d.header_valid() and d.candidate_valid(index):
                e_size = d.candidates[index].e_size
                n_size = mother_length(d.k_size, e_size)
                touched.add((n_size, construct.rate_matching_mode(d.k_size, e_size, n_size), d.config.list_size))
    return touched


async def submit_search(env, case, lock=None):
    """CFG and the staging registers are written under lock, so register traffic cannot land between them."""
    if lock is None:
        await env.configure(case.descriptor.config)
        return await env.search(case)
    await env.wait_room()
    async with lock:
        await env.configure(case.descriptor.config)
        entry = await env.submit(case, wait_room=False)
    env.send_packet(case, entry)
    return entry


def log_cases(cases):
    for case in cases:
        cocotb.log.info(describe_case(case))
    touched = codes_touched(cases)
    cocotb.log.info(f"{len(cases)} searches, {sum(c.descriptor.count for c in cases)} candidates, "
                    f"{len(touched)} (N, mode, L) combinations: {sorted(touched)}")


# cases
async def boundary_codes(dut, part):
    """Every N at E = N - 1, N and N + 1, the puncture and shorten boundary and E = K, with early termination
    on and off and RNTIs at the edges of their range, K and N changing between searches.

    The twelve (K, list size) pairs are split over three cases, each with every K and every list size.
    """
    seed = 201 + part
    env, generator = await start_env(dut, seed, watchdog_cycles=900_000)
    cases = []
    tag = 0
    pairs = [(k_size, list_size, (k_index + l_index) % 3) for l_index, list_size in enumerate(LIST_SIZES)
             for k_index, k_size in enumerate((36, 100, 164))]
    for number, (k_size, list_size, owner) in enumerate(pairs):
        if owner != part:
            continue
        lengths = boundary_lengths(k_size)
        early_stop = list_size in (1, 8) or k_size == 100
        config = Config(list_size=list_size, early_stop=early_stop)
        rnti = EDGE_RNTIS[number % len(EDGE_RNTIS)]
        spans, offset, sent = [], 0, []
        for index, e_size in enumerate(lengths):
            spans.append((e_size, offset))
            offset += e_size
            outcome = (index + list_size) % 3
            snr = None if 2 * k_size > e_size else HIGH_SNR
            if outcome == 0:
                sent.append(Transmission(index, rnti, snr))
            elif outcome == 1:
                sent.append(Transmission(index, rnti ^ 0x5A5A, snr))
            else:
                sent.append(Transmission(index, None))
        case = make_search(generator, tag=tag, rnti=rnti, k_size=k_size, spans=spans, transmissions=sent,
                           config=config)
        cases.append(case)
        await submit_search(env, case)
        tag += 1
    log_cases(cases)
    await env.finish()


@cocotb.test()
async def boundary_codes_set_1(dut):
    await boundary_codes(dut, 0)


@cocotb.test()
async def boundary_codes_set_2(dut):
    await boundary_codes(dut, 1)


@cocotb.test()
async def boundary_codes_set_3(dut):
    await boundary_codes(dut, 2)


@cocotb.test()
async def random_mix_with_stalls(dut):
    """Random searches over K, E, list size, early termination, pm_gap_min and RNTI, both job queue entries
    taken, a refused submit, and the result queue left full for a while, under register and stream gaps."""
    env, generator = await start_env(dut, 202, axil_gaps=40, stream_gaps=40, watchdog_cycles=1_500_000)
    cases = []
    refused = 0
    for round_index in range(4):
        pair = [random_search(generator, (2 * round_index + offset) & 0xFF, pick_config(generator))
                for offset in range(2)]
        cases += pair
        await env.wait_idle()
        entries = []
        for case in pair:
            await env.configure(case.descriptor.config)
            entries.append(await env.submit(case))
        status = await env.status()
        if status["jobs"] != 2:
            raise ScoreboardError(f"round {round_index}: STATUS shows {status['jobs']} searches, expected 2")
        extra = random_search(generator, 0xF0, pick_config(generator))
        await env.program(extra.descriptor)
        await env.submit(extra, expect_full=True, program=False)
        refused += 1
        stall = round_index % 2 == 1
        if stall:
            env.pause_reader()
        for case, entry in zip(pair, entries):
            env.send_packet(case, entry)
            entry.bound_check = not stall
        if stall:
            await env.cycles(int(generator.integers(2000, 12000)))
            status = await env.status()
            cocotb.log.info(f"round {round_index}: {status['results']} records waiting with the reader stopped")
            env.resume_reader()
    log_cases(cases)
    await env.finish()
    overflow = any(case.beats and case.beats > PACKET_BEATS for case in cases)
    want = REGS.LMT_DL_ERR_SUBMIT_FULL | (REGS.LMT_DL_ERR_OVERFLOW if overflow else 0)
    await env.expect_error_bits(want, f" after {refused} refused submits")


async def register_traffic(env, generator, lock, stop, counts):
    """Reads every register and writes the ones that cannot change a queued search, between submits."""
    readable = [REGS.LMT_STATUS, REGS.LMT_ERR, REGS.LMT_IRQ_STATUS, REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_CFG,
                REGS.LMT_DL_PKT_TIMEOUT, REGS.LMT_DL_DROP_COUNT, REGS.LMT_DL_SD_ID, REGS.LMT_DL_SD_CODE]
    readable += [REGS.LMT_DL_RES_WORD(index) for index in range(REGS.LMT_DL_RES_WORDS)]
    readable += [REGS.LMT_DL_SD_CAND(index) for index in (0, 1, 31, 63)]
    while not stop():
        draw = generator.random()
        if draw < 0.5:
            await env.read_constant(generator, CONSTANT_REGISTERS)
        elif draw < 0.75:
            await env.read_any(generator, readable)
        elif draw < 0.8:
            offset = int(generator.choice([0x028, 0x064, 0x0FC, 0x200]))
            data, response = await env.read(offset)
            if (data, response) != (0, SLVERR):
                env._error(f"read of unmapped {offset:#05x}: {data:#x}, {response}")
            counts["unmapped"] += 1
        elif draw < 0.88:
            # CFG and staging writes between submits must not reach a search already submitted
            async with lock:
                await env.write_ok(REGS.LMT_DL_CFG, int(generator.integers(0, 1 << 32)) & 0x03FF0013)
                await env.write_ok(REGS.LMT_DL_SD_ID, int(generator.integers(0, 1 << 32)))
                await env.write_ok(REGS.LMT_DL_SD_CODE, int(generator.integers(0, 1 << 32)))
                await env.write_ok(REGS.LMT_DL_SD_CAND(int(generator.integers(64))), int(generator.integers(0, 1 << 32)))
            counts["staging"] += 1
        elif draw < 0.94:
            await env.write_ok(REGS.LMT_IRQ_ENABLE, int(generator.integers(0, 8)))
            await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, int(generator.integers(0x100, 0x10000)))
        else:
            # read-only registers ignore writes
            await env.write_ok(REGS.LMT_STATUS, 0xFFFFFFFF)
            await env.write_ok(REGS.LMT_DL_DROP_COUNT, 0xFFFFFFFF)
        counts["accesses"] += 1
        await env.cycles(int(generator.integers(1, 40)))


@cocotb.test()
async def registers_during_decoding(dut):
    """Register reads and writes of every kind while searches decode; CFG and staging writes between submits."""
    env, generator = await start_env(dut, 203, axil_gaps=20, stream_gaps=10, watchdog_cycles=1_000_000)
    lock = Lock()
    done = []
    counts = {"accesses": 0, "unmapped": 0, "staging": 0}
    traffic = cocotb.start_soon(register_traffic(env, np.random.default_rng(2030), lock, lambda: done, counts))
    cases = []
    for tag in range(10):
        case = random_search(generator, tag, pick_config(generator), max_candidates=8)
        cases.append(case)
        await submit_search(env, case, lock)
    await env.wait_idle()
    done.append(True)
    await traffic
    log_cases(cases)
    cocotb.log.info(f"register traffic: {counts}")
    await env.write_ok(REGS.LMT_IRQ_ENABLE, 0)
    await env.finish()
    overflow = any(case.beats and case.beats > PACKET_BEATS for case in cases)
    want = (REGS.LMT_DL_ERR_UNMAPPED if counts["unmapped"] else 0) | (REGS.LMT_DL_ERR_OVERFLOW if overflow else 0)
    await env.expect_error_bits(want)


async def first_cycle_accesses(env, generator, tag):
    """A STATUS read and an orphan packet's first beat presented in the first cycle after rst_n rises."""
    orphan = random_search(generator, tag, Config(), max_candidates=2, invalid_percent=0, short_packet_percent=0)
    packet = env.send_packet(orphan)
    data, response = await env.read(REGS.LMT_STATUS, delay=0)
    if response != OKAY or data & (REGS.LMT_DL_STATUS_JOBQ_MASK | REGS.LMT_DL_STATUS_BUSY |
                                   REGS.LMT_DL_STATUS_RESQ_MASK):
        env._error(f"STATUS {data:#x} ({response}) in the first cycle after reset")
    await packet.done.wait()
    await env.cycles(8)
    drops = await env.read_value(REGS.LMT_DL_DROP_COUNT)
    errors = await env.error_bits()
    if drops != 1 or errors != REGS.LMT_DL_ERR_ORPHAN:
        env._error(f"after an orphan packet from the first cycle after reset: DROP_COUNT {drops}, ERR {errors:#x}")


@cocotb.test()
async def resets_in_traffic(dut):
    """Resets at random points of random traffic, each followed by accesses in the first cycle after reset,
    and a last round that must drain."""
    env, generator = await start_env(dut, 204, axil_gaps=20, stream_gaps=20, watchdog_cycles=1_500_000)
    cases = []
    tag = 0
    for round_index in range(5):
        for _ in range(int(generator.integers(1, 4))):
            case = random_search(generator, tag & 0xFF, pick_config(generator), max_candidates=10)
            cases.append(case)
            await submit_search(env, case)
            tag += 1
        await env.cycles(int(generator.integers(0, 6000)))
        await env.reset(settle=False)
        await first_cycle_accesses(env, generator, 0xEE)
        env.start_reader()
    for _ in range(3):
        case = random_search(generator, tag & 0xFF, pick_config(generator), max_candidates=10)
        cases.append(case)
        await submit_search(env, case)
        tag += 1
    log_cases(cases)
    await env.finish()


def long_search(generator, tag, rnti, config, levels=(16, 16, 8, 8, 4, 4, 2, 2)):
    """A search that keeps the LLR buffer and the decoder busy for several thousand cycles at L = 8."""
    spans = [(108 * level, offset) for level, offset in
             zip(levels, np.cumsum([0] + [108 * level for level in levels[:-1]]).tolist())]
    sent = [Transmission(index, rnti, HIGH_SNR) for index in range(len(spans))]
    return make_search(generator, tag=tag, rnti=rnti, k_size=140, spans=spans, transmissions=sent, config=config)


HELD_LEVELS = (16, 16, 8, 8, 4, 4, 2, 2, 2, 2, 2, 2, 2, 2, 2)


def short_search(generator, tag, rnti, config, k_size=64):
    spans = [(108, 0), (216, 108), (432, 324)]
    sent = [Transmission(index, rnti, HIGH_SNR) for index in range(len(spans))]
    return make_search(generator, tag=tag, rnti=rnti, k_size=k_size, spans=spans, transmissions=sent, config=config)


async def wait_summary(env, entry, timeout=200_000):
    start = env.cycle
    while entry.summary_cycle is None:
        if env.cycle - start > timeout:
            raise ScoreboardError(f"search {entry.case.descriptor.tag}: no summary after {timeout} cycles")
        await env.cycles(32)


@cocotb.test()
async def packets_while_search_decodes(dut):
    """Packets that need no LLR buffer while a long search holds it: a header-invalid search's packet (also
    past 1,024 beats), a second packet with the running search's tag, and a search without a packet closed
    by the timeout once the buffer is free. Each is followed by a search that decodes."""
    env, generator = await start_env(dut, 205, watchdog_cycles=1_500_000)
    config = Config(list_size=8, early_stop=True)
    await env.configure(config)
    rnti = 0x3C5A
    tag = 1

    # a header-invalid search's packet is consumed at once, and its summary follows the running search's
    for k_size, beats in ((165, 200), (35, 1100)):
        first = await env.search(long_search(generator, tag, rnti, config))
        bad = short_search(generator, tag + 1, rnti, config)
        bad.descriptor.k_size = k_size
        bad.beats = beats
        second = await env.search(bad)
        await second.packet.done.wait()
        taken = second.packet.last_cycle - second.packet.presented_cycle
        if taken > beats + 200:
            env._error(f"header-invalid search {tag + 1}: its packet of {beats} beats took {taken} cycles, "
                       "as if it waited for the LLR buffer")
        if first.summary_cycle is not None:
            env._error(f"search {tag}: summary before the header-invalid packet ended; the case tests nothing")
        await env.search(short_search(generator, tag + 2, rnti, config))
        await env.wait_idle()
        tag += 3
    errors = await env.error_bits()
    if errors != REGS.LMT_DL_ERR_OVERFLOW:
        env._error(f"ERR {errors:#x} after the header-invalid packets, expected OVERFLOW only")

    # a second packet with the tag of a search that already has its packet matches nothing
    first = await env.search(long_search(generator, tag, rnti, config))
    repeat = env.send_packet(short_search(generator, tag, rnti, config))
    later = await env.submit(short_search(generator, tag + 1, rnti, config))
    await repeat.done.wait()
    env.send_packet(later.case, later)
    await env.wait_idle()
    drops = await env.read_value(REGS.LMT_DL_DROP_COUNT)
    errors = await env.error_bits()
    if drops != 1 or errors != REGS.LMT_DL_ERR_ORPHAN:
        env._error(f"second packet for search {tag}: DROP_COUNT {drops}, ERR {errors:#x}, expected 1 and ORPHAN")
    tag += 2

    # the timeout of a search without a packet counts once the running search has freed the buffer
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    first = await env.search(long_search(generator, tag, rnti, config))
    lost = await env.submit(short_search(generator, tag + 1, rnti, config), packet=False)
    await wait_summary(env, lost)
    if lost.summary_cycle < first.summary_cycle:
        env._error(f"search {tag + 1}: missing-packet summary before the summary of the search ahead of it")
    await env.search(short_search(generator, tag + 2, rnti, config))
    await env.finish()
    errors = await env.error_bits()
    if errors != REGS.LMT_DL_ERR_MISSING:
        env._error(f"ERR {errors:#x} after the timeout, expected MISSING")
    env.check()


@cocotb.test()
async def reset_with_packet_held(dut):
    """Reset while the next search's first beat waits for the LLR buffer (s_axis_tready low), then a stream
    beat and a register read in the first cycle after reset, then searches of another K and list size."""
    env, generator = await start_env(dut, 206, watchdog_cycles=1_000_000)
    config = Config(list_size=8)
    await env.configure(config)
    for round_index in range(2):
        # Two cores hold up to twelve tokens and read eight spans within the
        # second round's wait, which frees the buffer, so the first search has
        # fifteen candidates and the later ones wait for a core.
        await env.search(long_search(generator, 1, 0x1111, config, levels=HELD_LEVELS))
        held = await env.search(short_search(generator, 2, 0x1111, config))
        while held.packet.presented_cycle is None:
            await RisingEdge(dut.clk)
        await env.cycles(200 + 700 * round_index)
        if held.packet.accepted:
            env._error(f"round {round_index}: the second packet was taken while the first search held the buffer")
        await env.reset(settle=False)
        await first_cycle_accesses(env, generator, 0xEE)
        env.start_reader()
        other = Config(list_size=2, early_stop=True)
        await env.configure(other)
        await env.search(short_search(generator, 3, 0x2222, other, k_size=100))
        await env.search(short_search(generator, 4, 0x2222, other, k_size=36))
        await env.wait_idle()
        await env.configure(config)
    await env.finish()


@cocotb.test()
async def largest_spans_and_full_counts(dut):
    """Spans that end at LLR 8,192 in a packet of exactly 1,024 beats, and searches of 64 candidates that are
    all invalid, all past the packet's end, or all on one span."""
    env, generator = await start_env(dut, 207, watchdog_cycles=1_500_000)
    rnti = 0xFFFF
    for list_size in (1, 4):
        config = Config(list_size=list_size)
        await env.configure(config)
        spans = [(8192, 0), (8191, 1), (36, 8156), (4096, 4096)]
        sent = [Transmission(0, rnti, -6.0), Transmission(2, rnti, None)]
        await env.search(make_search(generator, tag=list_size, rnti=rnti, k_size=36, spans=spans,
                                     transmissions=sent, config=config))
    config = Config(list_size=2, early_stop=True)
    await env.configure(config)
    invalid = make_search(generator, tag=10, rnti=rnti, k_size=164, spans=[(163, 0)] * 64, transmissions=[],
                          config=config, length=800)
    await env.search(invalid)
    beyond = make_search(generator, tag=11, rnti=rnti, k_size=64, spans=[(108, 8 * index) for index in range(64)],
                         transmissions=[], config=config, beats=1)
    await env.search(beyond)
    shared = make_search(generator, tag=12, rnti=rnti, k_size=64, spans=[(216, 0)] * 64,
                         transmissions=[Transmission(0, rnti, HIGH_SNR)], config=config)
    await env.search(shared)
    await env.finish()


def taken_together(accepted):
    """Whether the read was taken in the cycle in which the write had both of its channels, or before it."""
    write_cycle = max(accepted["aw"][0], accepted["w"][0])
    return accepted["ar"][0] == write_cycle, accepted["ar"][0] < write_cycle


@cocotb.test()
async def pop_and_submit_with_reads(dut):
    """RES_POP with a RES_WORD read, and SD_SUBMIT with a STATUS read, presented in the same cycle: a read taken
    with the write returns the value before it. Every popped record is scored as the reader would."""
    env, generator = await start_env(dut, 208, watchdog_cycles=1_000_000, reader=False)
    accepted = {"aw": [], "w": [], "ar": []}
    watcher = cocotb.start_soon(handshake_cycles(env, accepted))
    config = Config(list_size=4)
    await env.configure(config)
    same_cycle = {"pop": 0, "submit": 0}
    for tag in range(4):
        case = random_search(generator, tag, config, max_candidates=12, invalid_percent=0, short_packet_percent=0)
        await env.program(case.descriptor)
        before_status = await env.read_value(REGS.LMT_STATUS)
        for name in accepted:
            accepted[name].clear()
        read = cocotb.start_soon(env.read(REGS.LMT_STATUS, delay=0))
        entry = await env.submit(case, program=False, wait_room=False)
        data, _ = await read
        together, before = taken_together(accepted)
        if together or before:
            same_cycle["submit"] += together
            if data & REGS.LMT_DL_STATUS_JOBQ_MASK != before_status & REGS.LMT_DL_STATUS_JOBQ_MASK:
                env._error(f"search {tag}: STATUS read with SD_SUBMIT gave {data:#x}, before it {before_status:#x}")
        env.send_packet(case, entry)
        entry.bound_check = False

        # pop every record of the search with a read of one of its words in the same cycle
        while entry.summary_cycle is None:
            if not (await env.status())["results"]:
                await env.cycles(int(generator.integers(1, 300)))
                continue
            head = await env.read_record()
            word = int(generator.integers(REGS.LMT_DL_RES_WORDS))
            for name in accepted:
                accepted[name].clear()
            pop = cocotb.start_soon(env.write(REGS.LMT_DL_RES_POP, 1, delay=0))
            data, response = await env.read(REGS.LMT_DL_RES_WORD(word), delay=0)
            if await pop != OKAY or response != OKAY:
                env._error(f"search {tag}: RES_POP with a RES_WORD read answered not OKAY")
            together, before = taken_together(accepted)
            if together or before:
                same_cycle["pop"] += together
                if data != head[word]:
                    env._error(f"search {tag}: RES_WORD{word} read with RES_POP gave {data:#010x}, "
                               f"the head before the pop holds {head[word]:#010x}")
            env._check(head)
    watcher.cancel()
    cocotb.log.info(f"writes taken in the cycle of their read: {same_cycle}")
    if not same_cycle["pop"] or not same_cycle["submit"]:
        env._error(f"too few writes taken in the cycle of a read: {same_cycle}")
    await env.finish()


@cocotb.test()
async def drop_count_saturates(dut):
    """65,540 one-beat packets that match no search: DROP_COUNT stops at 65,535, and a search still binds and
    decodes after them."""
    env, generator = await start_env(dut, 209, watchdog_cycles=1_000_000)
    total = 65_540
    last = None
    for index in range(total):
        last = env.stream.send_nowait(Packet(llrs=[index & 0x1F] * 8, tag=int(generator.integers(256))))
    await last.done.wait()
    await env.cycles(8)
    drops = await env.read_value(REGS.LMT_DL_DROP_COUNT)
    if drops != 0xFFFF:
        env._error(f"DROP_COUNT {drops} after {total} orphan packets, expected 65535")
    errors = await env.error_bits()
    if errors != REGS.LMT_DL_ERR_ORPHAN:
        env._error(f"ERR {errors:#x} after orphan packets, expected ORPHAN only")
    await env.search(short_search(generator, 7, 0x0707, Config()))
    await env.finish()
    drops = await env.read_value(REGS.LMT_DL_DROP_COUNT)
    if drops != 0xFFFF:
        env._error(f"DROP_COUNT {drops} after the search, expected 65535")
    env.check()


@cocotb.test()
async def duplicates_in_dispatch_order(dut):
    """The same DCI on candidates whose dispatch order is not their index order, in two searches queued back
    to back with the same K and RNTI, and more than eight hits of one DCI. DUP names the earliest hit in
    dispatch order, and the table starts empty for every search."""
    env, generator = await start_env(dut, 210, watchdog_cycles=1_000_000)
    rnti = 0x5EED
    payload = channel.random_payloads(generator, 1, 64 - 24)[0]
    other = channel.random_payloads(generator, 1, 64 - 24)[0]
    for list_size in (1, 8):
        config = Config(list_size=list_size)
        await env.configure(config)
        # dispatch order c1, c0, c2, c3, c4
        spans = [(216, 216), (216, 0), (108, 432), (432, 540), (108, 972)]
        sent = [Transmission(0, rnti, None, payload.copy()), Transmission(1, rnti, None, payload.copy()),
                Transmission(2, rnti, None, other.copy()), Transmission(3, rnti, None, payload.copy()),
                Transmission(4, rnti, None, other.copy())]
        first = make_search(generator, tag=1, rnti=rnti, k_size=64, spans=spans, transmissions=sent, config=config)
        spans = [(108, 0), (216, 108)]
        sent = [Transmission(0, rnti, None, payload.copy()), Transmission(1, rnti, None, payload.copy())]
        second = make_search(generator, tag=2, rnti=rnti, k_size=64, spans=spans, transmissions=sent,
                             config=config)
        await env.search(first)
        await env.search(second)
        # twelve hits of one DCI in reverse index order, with another DCI among them
        spans = [(108, 108 * (11 - index)) for index in range(12)]
        sent = [Transmission(index, rnti, None, (other if index == 5 else payload).copy()) for index in range(12)]
        await env.search(make_search(generator, tag=3, rnti=rnti, k_size=64, spans=spans, transmissions=sent,
                                     config=config))
        await env.wait_idle()
    await env.finish()
    flags = [(entry.case.descriptor.tag, [(words[0] >> 28) & 3 for words in entry.observed[:-1]])
             for entry in env.done]
    cocotb.log.info(f"DUP and DUP_UNCHECKED flags by search: {flags}")


def alternating_codes(generator, tag, config, pattern, rnti):
    """Back-to-back short candidates whose codes follow pattern, so tables are reused or rebuilt in turn."""
    spans, offset, sent = [], 0, []
    for index, e_size in enumerate(pattern):
        spans.append((e_size, offset))
        offset += e_size
        draw = generator.random()
        if draw < 0.5:
            sent.append(Transmission(index, rnti, None))
        elif draw < 0.8:
            sent.append(Transmission(index, None))
    return make_search(generator, tag=tag, rnti=rnti, k_size=36, spans=spans, transmissions=sent, config=config)


@cocotb.test()
async def short_codes_alternating(dut):
    """Searches of 64 short candidates (K = 36, N = 64) whose code changes in patterns (A A B A C C B ...), with
    early termination, at every list size, and the reader stopped now and then, so that table halves are
    reused, rebuilt and held behind a full result queue."""
    env, generator = await start_env(dut, 211, stream_gaps=10, watchdog_cycles=1_500_000)
    codes = [36, 40, 48, 63, 64, 65, 72]
    for tag, list_size in enumerate((1, 2, 4, 8)):
        config = Config(list_size=list_size, early_stop=tag % 3 != 2)
        await env.configure(config)
        pattern = []
        while len(pattern) < 64:
            code = int(generator.choice(codes))
            pattern += [code] * int(generator.choice([1, 1, 2, 3]))
        case = alternating_codes(generator, tag, config, pattern[:64], 0xA5A5)
        entry = await env.search(case)
        if tag % 2:
            entry.bound_check = False
            env.pause_reader()
            await env.cycles(int(generator.integers(2000, 6000)))
            env.resume_reader()
    await env.finish()


# soak, outside CI
async def soak(dut, seed, searches):
    env, generator = await start_env(dut, seed, axil_gaps=int(seed % 3) * 20, stream_gaps=int(seed % 5) * 10,
                                     watchdog_cycles=200_000_000)
    # searches left without a packet are closed within about 8,000 cycles
    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, SOAK_TIMEOUT)
    cases = []
    tag = 0
    lost = False
    for number in range(searches):
        config = pick_config(generator)
        # now and then the tag of the search before, so that two queued searches share it, but never the tag of
        # a search left without its packet, which would take the packet
        if number and (lost or generator.random() >= 0.1):
            tag = (tag + 1) & 0xFF
        case = random_search(generator, tag, config, max_candidates=int(generator.choice([4, 16, 64])),
                             overflow_percent=2)
        cases.append(case)
        lost = generator.random() < 0.03
        if lost:
            await env.wait_room()
            await env.configure(config)
            await env.submit(case, packet=False)
        else:
            await submit_search(env, case)
        draw = generator.random()
        if draw < 0.05:
            env.pause_reader()
            for entry in env.searches:
                entry.bound_check = False
            await env.cycles(int(generator.integers(1000, 20000)))
            env.resume_reader()
        elif draw < 0.08:
            await env.cycles(int(generator.integers(0, 4000)))
            await env.reset(settle=False)
            await first_cycle_accesses(env, generator, 0xEE)
            env.start_reader()
            await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, SOAK_TIMEOUT)
        if number % 25 == 24:
            await env.wait_idle(timeout=2_000_000)
            env.check()
            cocotb.log.info(f"soak: {number + 1} searches done at cycle {env.cycle}")
    log_cases(cases)
    await env.finish()


SOAK_TIMEOUT = 0x1F
SOAK_SEARCHES = int(os.environ.get("LMT_SOAK_SEARCHES", "300"))


@cocotb.test()
async def soak_seed_1001(dut):
    await soak(dut, 1001, SOAK_SEARCHES)


@cocotb.test()
async def soak_seed_1002(dut):
    await soak(dut, 1002, SOAK_SEARCHES)


@cocotb.test()
async def soak_seed_1003(dut):
    await soak(dut, 1003, SOAK_SEARCHES)


CASES = [
    "boundary_codes_set_1",
    "boundary_codes_set_2",
    "boundary_codes_set_3",
    "random_mix_with_stalls",
    "registers_during_decoding",
    "resets_in_traffic",
    "packets_while_search_decodes",
    "reset_with_packet_held",
    "largest_spans_and_full_counts",
    "pop_and_submit_with_reads",
    "duplicates_in_dispatch_order",
    "short_codes_alternating",
]

# drop_count_saturates needs about 130,000 cycles of stream traffic, five minutes on a loaded core
SOAK_CASES = ["soak_seed_1001", "soak_seed_1002", "soak_seed_1003", "drop_count_saturates"]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_stress(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)


@pytest.mark.soak
@pytest.mark.parametrize("case", marked(SOAK_CASES, XFAIL))
def test_dl_soak(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
