"""lmt_dl top level at two decoder cores: dispatch, reuse, ordering, full queues, the shared read port and resets."""

import pytest

import cocotb
from lmt_model import channel
from lmt_model.search import Config

from axil import OKAY
from cores_stimulus import (RESULT_QUEUE, ROUTE_DEPTH, CoreWatch, clean_snr, dispatch_errors, hits,
                            random_two_core_search, reuse_errors)
from dl_env import MISSING_SUMMARY_CYCLES, start_env
from dl_stimulus import Transmission, aggregation_spans, make_search
from regs import REGS
from top_cases import marked, run_case
from top_env import expect_read, wait_edge_where

TOP = "lmt_dl"
BUILD = "tb_dl_cores"
MODULE = __name__.rsplit(".", 1)[-1]

RNTI = 0x61C3
OTHER_RNTI = 0x0C0C
HIGH_SNR = 8.0
RUN_IDLE = 0


async def start(dut, seed, **options):
    env, generator = await start_env(dut, seed, **options)
    return env, generator, CoreWatch(env)


async def wait_results(env, count, timeout=200_000):
    for _ in range(timeout // 16):
        if (await env.status())["results"] >= count:
            return
        await env.cycles(16)
    raise AssertionError(f"the result queue did not reach {count} records in {timeout} cycles")


def finish_checks(watch, cases):
    """Dispatch order and reuse rule of every search that ran to its end, after the scoreboard has passed them.

    The probe must also have seen a merged result for every token, or its route FIFO count is wrong."""
    errors = []
    if watch.held():
        errors.append(f"probe: {watch.held()} tokens without a merged result after the last summary")
    for case in cases:
        errors += dispatch_errors(watch, case)
    errors += reuse_errors(watch, [case.descriptor.tag & 0xFF for case in cases])
    cocotb.log.info(watch.summary())
    assert not errors, "\n".join(errors[:20])


def split_pairs(watch, tag):
    """Pairs of consecutive tokens with the same span, as (first, second)."""
    tokens = watch.of_search(tag)
    return [(first, second) for first, second in zip(tokens, tokens[1:]) if first.span == second.span]


# which core took a token
@cocotb.test()
async def same_span_on_both_cores(dut):
    """A pair of candidates on one span after 0 to 7 candidates of their own spans, which carry another RNTI's
    DCI. The router alternates between the cores as their registered readies allow, so some pair lands on both
    cores; each core then recovers the span itself, both decode the same DCI, and the second hit is flagged DUP."""
    env, generator, watch = await start(dut, 601)
    cases = []
    for lead in range(8):
        spans = [(108, 108 * index) for index in range(lead)] + [(216, 108 * lead)] * 2
        sent = hits(OTHER_RNTI, *range(lead), snr_db=None)
        payload = channel.random_payloads(generator, 1, 64 - 24)[0]
        sent += [Transmission(lead, RNTI, None, payload.copy()), Transmission(lead + 1, RNTI, None, payload.copy())]
        case = make_search(generator, tag=lead + 1, rnti=RNTI, k_size=64, spans=spans, transmissions=sent)
        cases.append(case)
        await env.search(case)
        await env.wait_idle()
    await env.finish()
    finish_checks(watch, cases)
    split = [(first, second) for case in cases for first, second in split_pairs(watch, case.descriptor.tag)
             if first.core != second.core]
    cocotb.log.info(f"same-span pairs on both cores: {[(first.tag, first.core, second.core) for first, second in split]}")
    assert split, "no pair of same-span candidates was sent to both cores"
    assert not any(second.share for _, second in split), "a token reused the LLRs of the other core"
    for entry in env.done:
        flags = [words[0] & REGS.LMT_DL_REC_DUP for words in entry.observed[:-1]]
        assert flags and flags[-1], f"search {entry.case.descriptor.tag}: the second hit of the pair is not DUP"


@cocotb.test()
async def same_span_twice_on_one_core(dut):
    """Runs of one span, and the example c0 (0, 216), c1 (108, 108), c2 (0, 216). At two cores a token reuses
    LLRs exactly when its own core's last token of the search had its span, so c2 reuses c0's LLRs when the
    two share a core and c1 went to the other one."""
    env, generator, watch = await start(dut, 602)
    await env.configure(Config(list_size=4))
    plans = [
        [(216, 0), (216, 0), (216, 0), (108, 216), (432, 324), (432, 324)],
        [(216, 0), (108, 108), (216, 0), (216, 0)],
        [(864, 0)] * 4 + [(108, 864)] * 3,
    ]
    cases = []
    for tag, spans in enumerate(plans, start=1):
        sent = [Transmission(index, RNTI, clean_snr(64, e_size)) for index, (e_size, _) in enumerate(spans)]
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans, transmissions=sent,
                           config=Config(list_size=4))
        cases.append(case)
        await env.search(case)
    await env.finish()
    finish_checks(watch, cases)
    reused = [token for token in watch.tokens if token.share]
    cocotb.log.info(f"tokens reusing LLRs (search, candidate, core): "
                    f"{[(token.tag, token.cand, token.core) for token in reused]}")
    assert reused, "no token reused its core's LLRs"
    example = {token.cand: token for token in watch.of_search(2)}
    cocotb.log.info(f"example: c0 on core {example[0].core}, c1 on core {example[1].core}, c2 on core "
                    f"{example[2].core} with share_llr {int(example[2].share)}")


# ordering
@cocotb.test()
async def short_behind_long(dut):
    """A long N = 512 candidate at L = 8 followed by short ones: a short candidate on core 1 ends its decode
    before an older one on core 0, and the records still come in dispatch order."""
    env, generator, watch = await start(dut, 603)
    config = Config(list_size=8)
    await env.configure(config)
    spans = [(864, 0)] + [(108, 864 + 108 * index) for index in range(10)]
    sent = [Transmission(index, RNTI, clean_snr(64, e_size)) for index, (e_size, _) in enumerate(spans)]
    case = make_search(generator, tag=3, rnti=RNTI, k_size=64, spans=spans, transmissions=sent, config=config)
    await env.search(case)
    await env.finish()
    finish_checks(watch, [case])
    overtakes = [(older, newer) for index, older in enumerate(watch.tokens) for newer in watch.tokens[index + 1:]
                 if older.core != newer.core and newer.end is not None and older.end is not None
                 and newer.end < older.end]
    cocotb.log.info(f"results that ended before an older one: "
                    f"{[(older.cand, older.core, newer.cand, newer.core) for older, newer in overtakes][:10]}")
    assert any(older.core == 0 and newer.core == 1 for older, newer in overtakes), \
        "no candidate on core 1 ended before an older one on core 0"


# full queues
@cocotb.test()
async def route_fifo_full(dut):
    """Forty short candidates on one span with the result reads held back: the result queue fills with hits,
    both cores stall at their result ports, and the route FIFO holds its twelve tokens while the next token
    waits in the search controller.

    The FIFO's fill level is not visible at the ports, and the dispatch unit has no public signals. We count
    it as tokens offered to a core less results merged, from the cores' job handshakes and the record stage's
    count, and require it at twelve for at least 2,000 cycles with a token waiting."""
    env, generator, watch = await start(dut, 604)
    env.pause_reader()
    # Every candidate has the same span, so that every job after a core's
    # first reuses that core's channel LLRs and reads nothing.
    spans = [(108, 0)] * 40
    case = make_search(generator, tag=4, rnti=RNTI, k_size=36, spans=spans,
                       transmissions=hits(RNTI, 0, snr_db=None))
    entry = await env.search(case)
    entry.bound_check = False
    await wait_results(env, RESULT_QUEUE)
    await env.cycles(3000)
    status = await env.status()
    held = watch.held()
    full_cycles = watch.route_full_cycles
    waiting = watch.route_full_waiting
    env.resume_reader()
    await env.finish()
    finish_checks(watch, [case])
    assert status["results"] == RESULT_QUEUE, f"result queue {status['results']} records with the reader stopped"
    assert held == ROUTE_DEPTH, f"{held} tokens between router and merge with the result path stalled"
    assert full_cycles >= 2000 and waiting >= 2000, \
        f"route FIFO full for {full_cycles} cycles, {waiting} of them with a token waiting"


@cocotb.test()
async def result_queue_full_both_holding(dut):
    """Hits of mixed lengths at L = 8 with the reader stopped until the result queue is full and both cores
    hold an ended decode behind it; then everything drains in dispatch order.

    Which core holds a result is not visible at the ports. The probe takes a core's oldest token that has not
    passed the merge and requires its decode to have ended, for at least 1,000 cycles of a full queue."""
    env, generator, watch = await start(dut, 605)
    config = Config(list_size=8)
    await env.configure(config)
    env.pause_reader()
    levels = [1, 2, 1, 1, 4, 1, 2] * 4
    spans = aggregation_spans(levels)
    sent = [Transmission(index, RNTI, clean_snr(64, e_size)) for index, (e_size, _) in enumerate(spans)]
    case = make_search(generator, tag=5, rnti=RNTI, k_size=64, spans=spans, transmissions=sent, config=config)
    entry = await env.search(case)
    entry.bound_check = False
    await wait_results(env, RESULT_QUEUE)
    await env.cycles(3000)
    holding = watch.queue_full_both_holding
    env.resume_reader()
    await env.finish()
    finish_checks(watch, [case])
    assert holding >= 1000, f"result queue full with both cores holding results for only {holding} cycles"


# the shared read port
@cocotb.test()
async def early_drop_while_other_reads(dut):
    """Noise candidates at L = 8 with early termination among long spans: one core drops a candidate while
    the other reads a span through the buffer's read port.

    Neither the drop nor the port's owner is visible at the ports. The probe counts drops (seq_dp_abort) on
    one core between the other core's first buffer read of a span and its span-read pulse."""
    env, generator, watch = await start(dut, 606)
    config = Config(list_size=8, early_stop=True)
    await env.configure(config)
    cases = []
    for tag in (6, 7):
        spans = []
        for index in range(16):
            spans.append((108, 216 * index) if index % 2 == 0 else (1728, 8 * index + 3000))
        spans = [(e_size, offset) for e_size, offset in spans if offset + e_size <= 8192]
        sent = [Transmission(index, None) for index in range(len(spans))]
        sent[3] = Transmission(3, RNTI, HIGH_SNR)
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans, transmissions=sent, config=config)
        cases.append(case)
        await env.search(case)
    await env.finish()
    finish_checks(watch, cases)
    assert watch.drops_while_other_reads, "no early drop while the other core read a span"


# cores freeing together
@cocotb.test()
async def both_cores_free_together(dut):
    """Both cores raise their job ready in the same cycle while the next token waits in the search controller.
    The router must then offer that token to one core and hold it there, which the handshake checkers assert.
    Both cores are free, and neither had the token's span last, so the token must go to core 0. No record may
    change.

    A core's ready is its code construction's idle state. We run a warm-up search of the same K first, so
    that neither core rebuilds its column table, and then c0 (E = 864, N = 512), c1 (E = 108, N = 128) and c2
    (E = 432), whose spans end together. c0 goes to core 0, and c1 to core 1 three cycles later, because the
    router waits a cycle after an acceptance and core 0 is busy with c0's tables. c2 waits, since neither
    core is free. In the measurement run code construction took 26 cycles at N = 512 and 23 at N = 128 or
    256, so the two readies rose together 26 cycles after core 0 took c0, and c2 went to core 0 two cycles
    later.

    The coincidence depends on those two latencies and the three-cycle gap. When either changes, the case
    fails with the cycles it saw, and a pair of lengths whose latencies differ by the new gap must be chosen."""
    env, generator, watch = await start(dut, 607)
    config = Config(list_size=8)
    await env.configure(config)
    warm = make_search(generator, tag=1, rnti=RNTI, k_size=64, spans=[(108, 756), (864, 0)],
                       transmissions=hits(RNTI, 1, snr_db=None), config=config)
    await env.search(warm)
    await env.wait_idle()
    case = make_search(generator, tag=2, rnti=RNTI, k_size=64, spans=[(864, 0), (108, 756), (432, 432)],
                       transmissions=hits(RNTI, 0, snr_db=None), config=config)
    since = env.cycle
    await env.search(case)
    await env.finish()
    finish_checks(watch, [warm, case])
    tokens = {token.cand: token for token in watch.of_search(2)}
    rises = [(cycle, waiting) for cycle, waiting in watch.both_ready_rises if cycle >= since]
    base = tokens[0].taken if 0 in tokens and tokens[0].taken is not None else since
    seen = (f"relative to core 0 taking c0: tokens (candidate, core, offered, taken) "
            f"{[(token.cand, token.core, token.offered - base, token.taken - base) for token in tokens.values()]}, "
            f"ready rises of core 0 {[cycle - base for cycle in watch.logs[0].ready_rises if cycle >= since]} "
            f"and core 1 {[cycle - base for cycle in watch.logs[1].ready_rises if cycle >= since]}, "
            f"both together (cycle, token waiting) {[(cycle - base, waiting) for cycle, waiting in rises]}")
    cocotb.log.info(seen)
    assert [tokens[cand].core for cand in (0, 1)] == [0, 1], f"c0 and c1 should go to cores 0 and 1; {seen}"
    together = [cycle for cycle, waiting in rises if waiting]
    assert together, f"the cores never raised their job ready in the same cycle with a token waiting; {seen}"
    assert tokens[2].core == 0 and tokens[2].offered > together[0], \
        f"c2 should go to core 0 after both readies rose; {seen}"


# buffer release
@cocotb.test()
async def packet_trails_decode(dut):
    """A packet of 48 short candidates sent with gaps, so that the first candidates are read and decoded while
    it still arrives and many wait for dispatch after its last beat. The next search's packet is presented at
    once and covers the same LLRs with other values; it must not load before the first search's last read.

    The probe confirms cycles in which every span offered so far had been read while later candidates still
    waited, which is where a release counted from reads alone would fire."""
    env, generator, watch = await start(dut, 608, stream_gaps=40)
    spans = [(108, 108 * index) for index in range(48)]
    first = make_search(generator, tag=8, rnti=RNTI, k_size=64, spans=spans,
                        transmissions=hits(RNTI, *range(0, 48, 3)))
    spans = [(216, 216 * index) for index in range(24)]
    second = make_search(generator, tag=9, rnti=RNTI, k_size=64, spans=spans,
                         transmissions=hits(RNTI, *range(0, 24, 2)))
    head = await env.submit(first)
    tail = await env.submit(second)
    env.send_packet(first, head)
    env.send_packet(second, tail)

    # the last beats go without gaps, so that the second packet follows at once
    while head.packet.accepted < len(first.packet_llrs()) // 8 - 4:
        await env.cycles(1)
    env.stream.gap_percent = 0
    await env.finish()
    finish_checks(watch, [first, second])
    last_beat = head.packet.last_cycle
    tokens = watch.of_search(8)
    offered = len([token for token in tokens if token.offered <= last_beat])
    decoded = len([token for token in tokens if token.end is not None and token.end <= last_beat])
    last_read = max(token.read_done for token in tokens if token.read_done is not None)

    # cycles in which every span offered so far had been read while later candidates still waited
    all_read = []
    for index, token in enumerate(tokens[1:], start=1):
        moment = token.offered - 1
        reads = [earlier.read_done for earlier in tokens[:index] if not earlier.share]
        if all(read is not None and read <= moment for read in reads):
            all_read.append(moment)
    after_last_beat = [moment for moment in all_read if moment > last_beat]
    cocotb.log.info(f"first packet's last beat at {last_beat}: {offered} of 48 tokens offered, {decoded} decoded; "
                    f"last read at {last_read}; second packet presented at {tail.packet.presented_cycle}, "
                    f"first beat taken at {tail.packet.first_cycle}; every offered span read with candidates "
                    f"waiting in {len(all_read)} cycles, {len(after_last_beat)} of them after the last beat")
    assert all_read, "no cycle in which every offered span had been read while candidates waited"
    assert decoded >= 1, "no candidate was decoded while the first packet still arrived"
    assert offered < 48, "every candidate was dispatched before the first packet ended"
    assert tail.packet.presented_cycle <= last_beat + 2, "the second packet was not presented at once"
    assert tail.packet.first_cycle > last_read, \
        f"the second packet's first beat was taken at {tail.packet.first_cycle}, before the last read at {last_read}"


# searches back to back
@cocotb.test()
async def different_k_back_to_back(dut):
    """Searches of K = 140, 40, 164 and 36, each written and submitted while the one before it decodes on
    both cores, so each core rebuilds its column table when K changes."""
    env, generator, watch = await start(dut, 609)
    config = Config(list_size=4)
    await env.configure(config)
    plans = [(140, [16, 8, 4, 4, 2, 2]), (40, [1, 1, 2, 1, 2, 4]), (164, [8, 4, 4, 2, 2, 16]), (36, [1, 2, 1, 1])]
    cases = []
    entries = []
    for tag, (k_size, levels) in enumerate(plans, start=10):
        spans = [(max(e_size, k_size), offset) for e_size, offset in aggregation_spans(levels)]
        sent = [Transmission(index, RNTI, clean_snr(k_size, e_size)) for index, (e_size, _) in enumerate(spans)]
        case = make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=spans, transmissions=sent,
                           config=config)
        if entries:
            previous = entries[-1]
            while len(watch.of_search(previous.case.descriptor.tag)) < 3:
                await env.cycles(8)
        cases.append(case)
        entries.append(await env.search(case))
    await env.finish()
    finish_checks(watch, cases)
    for before, after in zip(entries, entries[1:]):
        ends = [token.finished() for token in watch.of_search(before.case.descriptor.tag)]
        assert after.submit_issued < max(ends), \
            f"search {after.case.descriptor.tag} was not submitted while search {before.case.descriptor.tag} decoded"
    for case in cases[:-1]:
        cores = {token.core for token in watch.of_search(case.descriptor.tag)}
        assert len(cores) == 2, f"search {case.descriptor.tag} did not use both cores"


@cocotb.test()
async def one_candidate_search(dut):
    """One-candidate searches behind a search whose last span is theirs (the LLRs differ, so nothing is reused
    across searches), back to back with different K, and one at L = 8 with early termination on noise."""
    env, generator, watch = await start(dut, 610)
    cases = []
    spans = [(108, 0), (216, 108), (432, 324)]
    cases.append(make_search(generator, tag=20, rnti=RNTI, k_size=64, spans=spans,
                             transmissions=hits(RNTI, 0, 1, 2)))
    cases.append(make_search(generator, tag=21, rnti=RNTI, k_size=64, spans=[(432, 324)],
                             transmissions=hits(RNTI, 0)))
    cases.append(make_search(generator, tag=22, rnti=RNTI, k_size=100, spans=[(300, 0)],
                             transmissions=hits(RNTI, 0)))
    cases.append(make_search(generator, tag=23, rnti=RNTI, k_size=36, spans=[(36, 8156)],
                             transmissions=hits(RNTI, 0, snr_db=None)))
    for case in cases:
        await env.search(case)
    await env.wait_idle()
    config = Config(list_size=8, early_stop=True)
    await env.configure(config)
    noise = make_search(generator, tag=24, rnti=RNTI, k_size=64, spans=[(216, 0)], transmissions=[], config=config)
    cases.append(noise)
    await env.search(noise)
    await env.finish()
    finish_checks(watch, cases)
    firsts = [watch.of_search(case.descriptor.tag)[0] for case in cases]
    assert not any(token.share for token in firsts), "the first token of a search reused LLRs"


# packet and header errors beside two busy cores
@cocotb.test()
async def missing_packet_and_invalid_header(dut):
    """Beside long L = 8 searches that decode on both cores: a search whose packet never comes, closed at once
    when the next search's packet binds; a search with an invalid header whose packet is consumed at once while
    the search ahead decodes; and a search without a packet closed by the timeout once the buffer is free."""
    env, generator, watch = await start(dut, 611)
    config = Config(list_size=8)
    await env.configure(config)

    def long_search(tag):
        spans = aggregation_spans([16, 16, 8, 8, 4, 4])
        return make_search(generator, tag=tag, rnti=RNTI, k_size=140, spans=spans,
                           transmissions=hits(RNTI, *range(6)), config=config)

    def short_search(tag, k_size=64):
        return make_search(generator, tag=tag, rnti=RNTI, k_size=k_size, spans=aggregation_spans([1, 2, 4]),
                           transmissions=hits(RNTI, 0, 1, 2), config=config)

    first = await env.search(long_search(30))
    await env.cycles(200)
    lost = await env.submit(short_search(31), packet=False)
    binding = await env.search(long_search(32))
    await env.cycles(600)
    bad = short_search(33)
    bad.descriptor.k_size = 165
    bad_entry = await env.search(bad)
    await bad_entry.packet.done.wait()
    busy = watch.both_busy_cycles
    await env.search(short_search(34))
    await env.wait_idle()
    assert lost.observed[-1][0] & REGS.LMT_DL_REC_MISSING, "the search without its packet was not closed as missing"
    closed = max(binding.packet.presented_cycle, first.summary_queued)
    assert lost.summary_queued - closed <= MISSING_SUMMARY_CYCLES, \
        f"missing-packet summary queued {lost.summary_queued - closed} cycles after the next packet bound"
    assert bad_entry.observed[-1][0] & REGS.LMT_DL_REC_HEADER_INVALID, "no HEADER_INVALID in the summary"
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)

    await env.write_ok(REGS.LMT_DL_PKT_TIMEOUT, 0)
    ahead = await env.search(long_search(35))
    timed_out = await env.submit(short_search(36), packet=False)
    await env.wait_idle()
    words = timed_out.observed[-1]
    assert words[0] & REGS.LMT_DL_REC_MISSING, "the search without its packet was not closed by the timeout"
    assert timed_out.summary_cycle > ahead.summary_cycle
    await env.search(short_search(37))
    await env.finish()
    await env.expect_error_bits(REGS.LMT_DL_ERR_MISSING)
    finish_checks(watch, [entry.case for entry in env.done
                          if entry.packet_llrs is not None and entry.case.descriptor.header_valid()])
    assert busy > 0 and first.summary_cycle is not None, "both cores never decoded together"


# reset
@cocotb.test()
async def reset_with_both_cores_busy(dut):
    """Reset in the cycle after both cores were seen decoding, with a STATUS read and then a CFG write
    presented in the first cycle after reset, then searches that must decode as if nothing came before."""
    env, generator, watch = await start(dut, 612)
    config = Config(list_size=4)
    cores = watch.cores
    for round_index, access in enumerate(("read", "write")):
        await env.configure(config)
        spans = aggregation_spans([4, 2, 4, 2, 8, 1, 4, 2, 1, 8])
        case = make_search(generator, tag=40 + round_index, rnti=RNTI, k_size=100, spans=spans,
                           transmissions=hits(RNTI, *range(len(spans))), config=config)
        await env.search(case)
        await wait_edge_where(dut, lambda: all(int(core.u_tree_seq.run_state_q.value) != RUN_IDLE for core in cores),
                              "both cores decoding")
        busy = [int(core.core_fe_idle.value) == 0 for core in cores]
        await env.reset(settle=False)
        watch.forget()
        if access == "read":
            data, response = await env.read(REGS.LMT_STATUS, delay=0)
            assert (data, response) == (0, OKAY), f"STATUS in the first cycle after reset: {data:#x}, {response}"
        else:
            assert await env.write(REGS.LMT_DL_CFG, 0x00080012, delay=0) == OKAY
            await expect_read(env, REGS.LMT_DL_CFG, 0x00080012, what="CFG written in the first cycle after reset")
        assert all(busy), f"a core was idle at the reset: {busy}"
        env.start_reader()
        await env.expect_error_bits(0)
        await expect_read(env, REGS.LMT_DL_RES_WORD(0), 0, what="result queue after reset")
    after = Config(list_size=2, early_stop=True)
    await env.configure(after)
    cases = []
    for tag in (50, 51):
        spans = aggregation_spans([1, 2, 1, 4, 2])
        cases.append(make_search(generator, tag=tag, rnti=RNTI, k_size=64, spans=spans,
                                 transmissions=hits(RNTI, 0, 1, 2, 3, 4), config=after))
        await env.search(cases[-1])
    await env.finish()
    finish_checks(watch, cases)
    assert [entry.case.descriptor.tag for entry in env.done] == [50, 51], "a search from before the reset reported"


# random runs
async def random_run(dut, seed, searches):
    """Random searches at two cores with AXI4-Lite gaps, which also hold back rready, stream gaps and the
    reader stopped now and then."""
    env, generator, watch = await start(dut, seed, axil_gaps=40, stream_gaps=30, watchdog_cycles=1_500_000)
    cases = []
    for number in range(searches):
        case = random_two_core_search(generator, (seed + number) & 0xFF, int(generator.integers(0, 1 << 16)))
        cases.append(case)
        await env.configure(case.descriptor.config)
        entry = await env.search(case)
        if generator.random() < 0.25:
            entry.bound_check = False
            for waiting in env.searches:
                waiting.bound_check = False
            env.pause_reader()
            await env.cycles(int(generator.integers(1000, 6000)))
            env.resume_reader()
    await env.finish()
    finish_checks(watch, cases)
    used = {token.core for token in watch.tokens}
    assert used == {0, 1}, f"only cores {used} took tokens"


@cocotb.test()
async def random_seed_701(dut):
    await random_run(dut, 701, 10)


@cocotb.test()
async def random_seed_702(dut):
    await random_run(dut, 702, 10)


CASES = [
    "same_span_on_both_cores",
    "same_span_twice_on_one_core",
    "short_behind_long",
    "route_fifo_full",
    "result_queue_full_both_holding",
    "early_drop_while_other_reads",
    "both_cores_free_together",
    "packet_trails_decode",
    "different_k_back_to_back",
    "one_candidate_search",
    "missing_packet_and_invalid_header",
    "reset_with_both_cores_busy",
    "random_seed_701",
    "random_seed_702",
]

# failing cases stay in the suite, each with its reason
XFAIL = {}


@pytest.mark.parametrize("case", marked(CASES, XFAIL))
def test_dl_cores(top_runner, case):
    run_case(top_runner, TOP, BUILD, MODULE, case)
