"""Probes of the two decoder cores of lmt_dl, for steering top-level cases and confirming that they happened."""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge

from core_trace import JOB, find, getter, unpack, value_of
from lmt_model.search import Config
from dl_stimulus import Transmission, make_search

CORES = 2
ROUTE_DEPTH = 12
RESULT_QUEUE = 16
RUN_IDLE = 0
LLR_BUFFER = 8192
HIGH_SNR = 8.0


@dataclass
class Token:
    """A job token from the cycle the router offered it to a core."""
    offered: int
    core: int
    tag: int
    cand: int
    ident: int
    e_size: int
    offset: int
    share: bool
    taken: int = None
    start: int = None
    end: int = None
    abort: int = None
    read_first: int = None
    read_done: int = None

    @property
    def span(self):
        return (self.offset, self.e_size)

    def finished(self):
        return self.end if self.end is not None else self.abort


@dataclass
class CoreLog:
    tokens: list = field(default_factory=list)
    starts: int = 0
    ends: int = 0
    aborts: int = 0
    ready_rises: list = field(default_factory=list)
    reading: bool = False
    retries: int = 0


class CoreWatch:
    """Follows the job handshake, decode starts and ends, early drops and buffer reads of both cores.

    Signals are read at the falling edge, which is what the next rising edge registers. The router offers one
    token a cycle in dispatch order and holds it on one core until that core takes it, so tokens are listed in
    the order they are offered. A core starts and ends its decodes in the order it took its tokens.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.cores = [self.dut.g_core[index].u_core for index in range(CORES)]
        self.logs = [CoreLog() for _ in range(CORES)]
        self.tokens = []
        self.results = 0
        self.route_peak = 0
        self.route_full_cycles = 0
        self.route_full_waiting = 0
        self.both_ready_rises = []
        self.drops_while_other_reads = []
        self.queue_full_both_holding = 0
        self.both_busy_cycles = 0
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def forget(self):
        """A reset discards every token in flight."""
        self.logs = [CoreLog() for _ in range(CORES)]
        self.tokens = []
        self.results = 0

    def on_core(self, core):
        return [token for token in self.tokens if token.core == core]

    def of_search(self, tag):
        return [token for token in self.tokens if token.tag == tag]

    def held(self):
        """Tokens between the router's offer and the result merge, which is what the route FIFO holds."""
        return len(self.tokens) - self.results

    async def _run(self):
        dut = self.dut
        control = dut.u_search_ctrl
        reads = []
        for core in self.cores:
            reads.append({
                "valid": getter(core.fe_core_job_valid),
                "ready": getter(core.core_fe_job_ready),
                "start": getter(core.seq_dp_start),
                "end": getter(core.seq_crc_end),
                "abort": getter(core.u_tree_seq.seq_dp_abort),
                "run": getter(core.u_tree_seq.run_state_q),
                "read": getter(core.core_buf_rd_en),
                "done": getter(core.core_fe_llr_done),
            })
        # a retry starts the same token's decode again, and cores without the retry have no attempt number
        attempts = [find(core, "seq_dp_attempt") for core in self.cores]
        attempts = [getter(handle) if handle is not None else (lambda: 0) for handle in attempts]
        rst_n = getter(dut.rst_n)
        issue_valid = getter(control.u_issue.job_valid_q)
        result_count = getter(control.u_rec.res_cnt_q)
        queue_count = getter(dut.u_csr.resq_count_q)
        last_count = 0
        previous = [{"valid": 0, "ready": 1, "taken": False} for _ in range(CORES)]
        falling = FallingEdge(dut.clk)
        while True:
            await falling
            if not rst_n():
                last_count = 0
                previous = [{"valid": 0, "ready": 1, "taken": False} for _ in range(CORES)]
                continue
            cycle = self.env.cycle

            # the record stage counts the results of each search from zero
            count = result_count()
            if count != last_count:
                self.results += count == last_count + 1
                last_count = count

            now = []
            for index, (core, log, signals) in enumerate(zip(self.cores, self.logs, reads)):
                sample = {name: read() for name, read in signals.items()}
                before = previous[index]
                if sample["valid"] and (not before["valid"] or before["taken"]):
                    job = unpack(JOB, value_of(core.fe_core_job))
                    token = Token(offered=cycle, core=index, tag=job["tag"], cand=job["cand"], ident=job["id"],
                                  e_size=job["e"], offset=job["llr_base"], share=bool(job["share_llr"]))
                    log.tokens.append(token)
                    self.tokens.append(token)
                sample["taken"] = bool(sample["valid"] and sample["ready"])
                if sample["taken"]:
                    log.tokens[-1].taken = cycle
                if sample["start"] and attempts[index]():
                    log.retries += 1
                    log.ends = log.starts - 1
                    if 0 < log.starts <= len(log.tokens):
                        log.tokens[log.starts - 1].end = None
                        log.tokens[log.starts - 1].abort = None
                elif sample["start"]:
                    self._mark(log, "start", log.starts, cycle)
                    log.starts += 1
                if sample["end"]:
                    self._mark(log, "end", log.ends, cycle)
                    log.ends += 1
                if sample["abort"]:
                    self._mark(log, "abort", log.starts - 1, cycle)
                    log.aborts += 1
                    if self.logs[1 - index].reading:
                        self.drops_while_other_reads.append((cycle, index))
                if sample["read"] and not log.reading:
                    log.reading = True
                    self._first_without(log, "read_first", cycle)
                if sample["done"]:
                    log.reading = False
                    self._first_without(log, "read_done", cycle)
                if sample["ready"] and not before["ready"]:
                    log.ready_rises.append(cycle)
                now.append(sample)

            waiting = bool(issue_valid()) or any(sample["valid"] and not sample["ready"] for sample in now)
            if all(sample["ready"] and not before["ready"] for sample, before in zip(now, previous)):
                self.both_ready_rises.append((cycle, waiting))
            previous = now

            held = self.held()
            self.route_peak = max(self.route_peak, held)
            if held >= ROUTE_DEPTH:
                self.route_full_cycles += 1
                self.route_full_waiting += bool(issue_valid())
            if all(sample["run"] != RUN_IDLE for sample in now):
                self.both_busy_cycles += 1
            if queue_count() == RESULT_QUEUE and all(self._holds_result(index) for index in range(CORES)):
                self.queue_full_both_holding += 1

    def _holds_result(self, index):
        """The core's oldest token that has not passed the merge has ended its decode with a hit or a miss."""
        waiting = [token for token in self.tokens[self.results:] if token.core == index]
        return bool(waiting) and waiting[0].end is not None

    @staticmethod
    def _mark(log, name, position, cycle):
        if 0 <= position < len(log.tokens) and getattr(log.tokens[position], name) is None:
            setattr(log.tokens[position], name, cycle)

    @staticmethod
    def _first_without(log, name, cycle):
        """Spans are read in token order, and a token that reuses LLRs reads nothing."""
        for token in log.tokens:
            if not token.share and getattr(token, name) is None and token.taken is not None:
                setattr(token, name, cycle)
                return

    def summary(self):
        lines = []
        for index, log in enumerate(self.logs):
            shared = sum(token.share for token in log.tokens)
            lines.append(f"core {index}: {len(log.tokens)} tokens ({shared} reusing LLRs), {log.starts} starts, "
                         f"{log.retries} retries, {log.ends} ends, {log.aborts} early drops")
        lines.append(f"route FIFO peak {self.route_peak}, full for {self.route_full_cycles} cycles "
                     f"({self.route_full_waiting} of them with the next token waiting), both cores decoding for "
                     f"{self.both_busy_cycles} cycles, both readies rising together {len(self.both_ready_rises)} times, "
                     f"early drops while the other core reads {len(self.drops_while_other_reads)}, result queue full "
                     f"with both cores holding results for {self.queue_full_both_holding} cycles")
        return "\n".join(lines)


# checks of the dispatch rules, from the descriptor alone
def dispatch_order(case):
    """Candidates in the order the specification dispatches them: ascending span end, ties by index."""
    descriptor = case.descriptor
    if not descriptor.header_valid():
        return []
    length = len(case.packet_llrs())
    order = []
    for index in range(descriptor.count):
        cand = descriptor.candidates[index]
        if descriptor.candidate_valid(index) and cand.llr_offset + cand.e_size <= length:
            order.append((cand.llr_offset + cand.e_size, index))
    return [index for _, index in sorted(order)]


def dispatch_errors(watch, case):
    """The search's tokens must be its dispatchable candidates, each once, in the specified order."""
    tag = case.descriptor.tag & 0xFF
    seen = [token.cand for token in watch.of_search(tag)]
    want = dispatch_order(case)
    if seen != want:
        return [f"search {tag}: tokens offered for candidates {seen}, the dispatch order is {want}"]
    return []


def reuse_errors(watch, tags):
    """A token reuses LLRs exactly when its core's last token of the same search had the same span."""
    errors = []
    for tag in tags:
        last = {}
        for token in watch.of_search(tag):
            previous = last.get(token.core)
            want = previous is not None and previous.span == token.span
            if token.share != want:
                errors.append(f"search {tag} candidate {token.cand} on core {token.core}: share_llr {int(token.share)}, "
                              f"the core's last token of the search had span {previous.span if previous else None}, "
                              f"this one {token.span}")
            last[token.core] = token
    return errors


# stimulus
def hits(rnti, *indices, snr_db=HIGH_SNR):
    return [Transmission(candidate=index, rnti=rnti, snr_db=snr_db) for index in indices]


def clean_snr(k_size, e_size):
    """Codes above rate one half get noise-free LLRs, so that a hit is certain."""
    return None if 2 * k_size > e_size else HIGH_SNR


def random_two_core_search(generator, tag, rnti, max_candidates=24, flips=0):
    """A search with runs of one span (reuse on one core or recovery on both), short and long codes mixed, and
    noise candidates that early termination drops. flips "random" draws the search's flips last, so that the
    rest of the search does not change."""
    k_size = int(generator.choice([36, 40, 64, 64, 100, 140, 164]))
    config = Config(list_size=int(generator.choice([1, 2, 4, 8])), early_stop=bool(generator.integers(2)),
                    pm_gap_min=int(generator.choice([0, 0, 8, 24])))
    count = int(generator.integers(1, max_candidates + 1))
    spans = []
    offset = 0
    for _ in range(count):
        if spans and generator.random() < 0.25:
            spans.append(spans[-1])
            continue
        e_size = max(k_size, int(generator.choice([108, 216, 432, 864, 1728])) + int(generator.integers(-8, 9)))
        if spans and generator.random() < 0.3:
            start = int(generator.integers(0, max(1, offset)))
        else:
            start = offset
        if start + e_size > LLR_BUFFER:
            start = int(generator.integers(0, LLR_BUFFER - e_size))
        spans.append((e_size, start))
        offset = max(offset, start + e_size)
    other = rnti ^ 0x0F0F
    sent = []
    for index, (e_size, _) in enumerate(spans):
        draw = generator.random()
        if draw < 0.4:
            sent.append(Transmission(index, rnti, clean_snr(k_size, e_size)))
        elif draw < 0.55:
            sent.append(Transmission(index, rnti, float(generator.uniform(-1.0, 3.0))))
        elif draw < 0.7:
            sent.append(Transmission(index, other, clean_snr(k_size, e_size)))
        else:
            sent.append(Transmission(index, None))
    if flips:
        config.flips = int(generator.integers(0, 9)) if flips == "random" else flips
    return make_search(generator, tag=tag, rnti=rnti, k_size=k_size, spans=spans, transmissions=sent, config=config)
