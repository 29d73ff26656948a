"""lmt_dl environment: clock, reset, registers, stream, result reader and scoreboard."""

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer
from lmt_model import job
from lmt_model import search as search_model

from axil import OKAY, SLVERR, AxilManager, AxilMonitor
from axis import AxisMonitor, AxisSource, Packet
from core_trace import TopTrace
from dl_stimulus import clean_transmissions
from power_on import start_clock_and_reset
from regs import REGS, get_field, put_field
from top_env import CLOCK_PS, ScoreboardError, TopEnv, top_parameters
from watchdog import Watchdog

RECORD_WORDS = REGS.LMT_DL_RES_WORDS
SUMMARY_PER_CANDIDATE = 4096
MISSING_SUMMARY_CYCLES = 64
TIMEOUT_UNIT = 256

# the tops are built with SPECIAL_LEAVES = 1
LEAVES = "special"

# CAPS[11:9] holds the number of decoder cores, two unless the test module builds another count,
# and CAPS[15:12] the largest flips
CORES = top_parameters().get("CORES", 2)
CAPS_BY_CORES = {1: REGS.LMT_CAPS_DL_ONE_CORE, 2: REGS.LMT_CAPS_DL}
CAPS = CAPS_BY_CORES[CORES]

# a record is seen by the poller some cycles after it is queued
POLL_CYCLES = 32
READER_SLACK = 200


@dataclass
class SearchEntry:
    case: object
    packet_llrs: list
    expected: list
    submit_cycle: int
    submit_issued: int = None
    packet: Packet = None
    observed: list = field(default_factory=list)
    summary_cycle: int = None
    summary_queued: int = None
    bound_check: bool = True


def attempt_note(number, words, expected):
    """Names the attempt field of a hit when it is what differs in word 1."""
    if number != 1 or words[0] & REGS.LMT_DL_REC_SUMMARY:
        return ""
    mask = REGS.LMT_DL_HIT_ATTEMPT_MASK
    seen, want = get_field(words[1], mask), get_field(expected[1], mask)
    return f" (attempt {seen}, expected {want})" if seen != want else ""


def describe(words):
    kind = "summary" if words[0] & REGS.LMT_DL_REC_SUMMARY else "hit"
    return f"{kind} [" + " ".join(f"{word:08x}" for word in words) + "]"


class DlEnv(TopEnv):
    def __init__(self, dut, seed=1, axil_gaps=0, stream_gaps=0, watchdog_cycles=400_000, features=None, trace=True):
        self.dut = dut
        self.clock = dut.clk
        self.features = features or search_model.Features.current()
        self.errors = []
        self.searches = []
        self.done = []
        self.unexpected = []
        self.records = []
        self.reader_task = None
        self.reader_enabled = Event()
        self.reader_enabled.set()
        self.record_event = Event()

        self.powered = start_clock_and_reset(dut, CLOCK_PS)
        self.axil = AxilManager(dut, self.clock, seed=seed, gap_percent=axil_gaps)
        self.stream = AxisSource(dut, self.clock, seed=seed + 1, gap_percent=stream_gaps,
                                 cycle_counter=lambda: self.cycle)
        self.axil_monitor = AxilMonitor(dut, self.clock, dut.rst_n)
        self.stream_monitor = AxisMonitor(dut, self.clock, dut.rst_n)
        self.watchdog = Watchdog(CLOCK_PS, watchdog_cycles)
        # trace compares every selection, leaf PM, leaf LLR and CRC state of the core with the model
        # a gate-level netlist keeps none of the core's internal signals, so it is checked at the ports alone
        gate_level = os.environ.get("LMT_GATE_LEVEL", "0") == "1"
        self.trace = TopTrace(dut, LEAVES, CLOCK_PS) if trace and not gate_level else None

        # cycles in which summaries entered the result queue, taken from the job queue's pop
        self.summaries_queued = deque()
        self.last_summary_queued = None
        self.summary_watch = not gate_level
        if self.summary_watch:
            cocotb.start_soon(self._watch_summaries(dut.csr_fe_jobq_pop))

    # reset
    async def reset(self, low_cycles=4, settle=True):
        """Resets the block and its peers; everything in flight is discarded."""
        await self.stop_reader()
        self.stream.abort()
        self.axil.idle()
        await self.powered.wait()
        self.dut.rst_n.value = 0
        await self.cycles(low_cycles)
        for entry in self.searches:
            entry.expected = entry.expected[: len(entry.observed)]
        self.searches = []
        self.summaries_queued.clear()
        self.last_summary_queued = None
        self.dut.rst_n.value = 1
        if settle:
            await self.cycles(3)

    async def start(self, reader=True, irq=False):
        await self.reset()
        if reader:
            self.start_reader(irq=irq)

    # registers
    async def configure(self, config):
        word = put_field(config.list_size.bit_length() - 1, REGS.LMT_DL_CFG_LIST_LOG2_MASK)
        word |= REGS.LMT_DL_CFG_EARLY_STOP if config.early_stop else 0
        word |= put_field(config.pm_gap_min, REGS.LMT_DL_CFG_GAP_MASK)
        if config.flips:
            word |= put_field(config.flips, REGS.LMT_DL_CFG_FLIPS_MASK)
        await self.write_ok(REGS.LMT_DL_CFG, word)

    async def program(self, descriptor):
        """Writes the staging registers; a value that does not fit its field is a testbench error."""
        word = put_field(descriptor.tag, REGS.LMT_DL_SD_ID_TAG_MASK)
        word |= put_field(descriptor.rnti, 0xFFFF << REGS.LMT_DL_SD_ID_RNTI_SHIFT)
        await self.write_ok(REGS.LMT_DL_SD_ID, word)
        word = put_field(descriptor.k_size, REGS.LMT_DL_SD_CODE_K_MASK)
        word |= put_field(descriptor.crc_length, REGS.LMT_DL_SD_CODE_CRC_MASK)
        word |= put_field(descriptor.count, REGS.LMT_DL_SD_CODE_NCAND_MASK)
        await self.write_ok(REGS.LMT_DL_SD_CODE, word)
        for index, cand in enumerate(descriptor.candidates[: REGS.LMT_DL_CAND_MAX]):
            word = put_field(cand.e_size, REGS.LMT_DL_SD_CAND_E_MASK)
            word |= put_field(cand.llr_offset, REGS.LMT_DL_SD_CAND_OFF_MASK)
            await self.write_ok(REGS.LMT_DL_SD_CAND(index), word)

    async def wait_room(self, timeout=400_000):
        start = self.cycle
        while get_field(await self.read_value(REGS.LMT_STATUS), REGS.LMT_DL_STATUS_JOBQ_MASK) >= 2:
            if self.cycle - start > timeout:
                raise ScoreboardError(f"job queue still full after {timeout} cycles")
            await self.cycles(16)

    async def submit(self, case, packet=True, expect_full=False, program=True, wait_room=True, strobe=0xF):
        """Programs and submits a search. packet False means its packet never comes."""
        if wait_room and not expect_full:
            await self.wait_room()
        if program:
            await self.program(case.descriptor)
        issued = self.cycle
        response = await self.write(REGS.LMT_DL_SD_SUBMIT, 1, strobe=strobe)
        if expect_full:
            if response != SLVERR:
                raise ScoreboardError(f"submit to a full job queue answered {response}, expected SLVERR")
            return None
        if response != OKAY:
            raise ScoreboardError(f"submit of tag {case.descriptor.tag} answered {response}")
        llrs = case.packet_llrs() if packet else None
        decodes = [] if self.trace is not None else None
        expected = [record.to_words() for record in
                    search_model.run(case.descriptor, llrs, features=self.features, leaves=LEAVES,
                                     trace=decodes is not None, decodes=decodes)]
        tag = case.descriptor.tag & 0xFF
        for candidate, result in decodes or []:
            self.trace.expect(result, f"search {tag} candidate {candidate}", key=(tag, candidate),
                              flips=case.descriptor.config.flips)
        if llrs is not None and case.descriptor.header_valid() and len(llrs) <= 8 * 1024:
            self._check_transmitted(case, expected)
        entry = SearchEntry(case=case, packet_llrs=llrs, expected=expected, submit_cycle=self.cycle,
                            submit_issued=issued)
        self.searches.append(entry)
        return entry

    def send_packet(self, case, entry=None, tag=None):
        packet = Packet(llrs=case.llrs, tag=case.descriptor.tag if tag is None else tag, beats=case.beats)
        if entry is not None:
            entry.packet = packet
        return self.stream.send_nowait(packet)

    async def search(self, case):
        entry = await self.submit(case)
        self.send_packet(case, entry)
        return entry

    @staticmethod
    def _check_transmitted(case, expected):
        """The model must return every clean DCI as sent, or the stimulus does not test what it claims."""
        found = {}
        for words in expected:
            if not words[0] & REGS.LMT_DL_REC_SUMMARY:
                found[words[0] & REGS.LMT_DL_REC_CAND_MASK] = words[REGS.LMT_DL_HIT_PAYLOAD_WORD:]
        for item in clean_transmissions(case):
            want = job.pack_bits(item.payload, 32, RECORD_WORDS - REGS.LMT_DL_HIT_PAYLOAD_WORD)
            if found.get(item.candidate) != want:
                raise ScoreboardError(f"testbench: the model misses the DCI sent on candidate {item.candidate} "
                                      f"of search {case.descriptor.tag}")

    # result queue
    def start_reader(self, irq=False):
        self.reader_enabled.set()
        self.reader_task = cocotb.start_soon(self._reader(irq))

    async def stop_reader(self):
        if self.reader_task is not None:
            self.reader_task.cancel()
            self.reader_task = None
        self.axil.abort()

    def pause_reader(self):
        self.reader_enabled.clear()

    def resume_reader(self):
        self.reader_enabled.set()

    async def read_record(self):
        words = []
        for index in range(RECORD_WORDS):
            words.append(await self.read_value(REGS.LMT_DL_RES_WORD(index)))
        return words

    async def _reader(self, irq):
        if irq:
            await self.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY)
        while True:
            await self.reader_enabled.wait()
            head = await self.read_value(REGS.LMT_DL_RES_WORD(0))
            if not head & REGS.LMT_DL_REC_VALID:
                if not irq:
                    await self.cycles(POLL_CYCLES)
                else:
                    await self.write_ok(REGS.LMT_IRQ_STATUS, REGS.LMT_DL_IRQ_HIT | REGS.LMT_DL_IRQ_SUMMARY)
                    head = await self.read_value(REGS.LMT_DL_RES_WORD(0))
                    if not head & REGS.LMT_DL_REC_VALID:
                        await ReadOnly()
                        if not int(self.dut.irq.value):
                            await RisingEdge(self.dut.irq)
                        await RisingEdge(self.clock)
                continue
            words = [head] + [await self.read_value(REGS.LMT_DL_RES_WORD(index)) for index in range(1, RECORD_WORDS)]
            await self.write_ok(REGS.LMT_DL_RES_POP, 1)
            self._check(words)

    async def _watch_summaries(self, pop):
        while True:
            await ReadOnly()
            if not int(pop.value):
                await RisingEdge(pop)
                continue
            # the record is written at the end of this cycle
            self.summaries_queued.append(self.cycle + 1)
            await RisingEdge(self.clock)

    # scoreboard
    def _error(self, message):
        self.errors.append(message)
        cocotb.log.error(message)

    def _check(self, words):
        self.records.append((self.cycle, words))
        self.record_event.set()
        if not self.searches:
            self.unexpected.append(words)
            self._error(f"cycle {self.cycle}: record with no search outstanding: {describe(words)}")
            return
        entry = self.searches[0]
        index = len(entry.observed)
        entry.observed.append(words)
        tag = entry.case.descriptor.tag
        if index < len(entry.expected):
            expected = entry.expected[index]
            for number, (seen, want, mask) in enumerate(zip(words, expected, search_model.RECORD_COMPARE_MASK)):
                if (seen ^ want) & mask:
                    self._error(f"search {tag} record {index} word {number}: got {seen:#010x}, "
                                f"expected {want:#010x}{attempt_note(number, words, expected)}\n"
                                f"  got      {describe(words)}\n  expected {describe(expected)}")
                    break
        else:
            self._error(f"search {tag}: extra record {describe(words)}")
        if not words[0] & REGS.LMT_DL_REC_VALID:
            self._error(f"search {tag}: record without VALID {describe(words)}")

        # a summary always closes the oldest search, so one lost or extra hit does not derail the rest
        if words[0] & REGS.LMT_DL_REC_SUMMARY:
            if self.summaries_queued:
                entry.summary_queued = self.summaries_queued.popleft()
                if entry.summary_queued > self.cycle:
                    self._error(f"search {tag}: summary read at cycle {self.cycle}, before it was queued at "
                                f"{entry.summary_queued}")
            self._check_summary_cycles(entry, words)
            entry.summary_cycle = self.cycle
            self.last_summary_queued = entry.summary_queued
            if index != len(entry.expected) - 1:
                self._error(f"search {tag}: summary after {index} records, expected {len(entry.expected) - 1}")
            self.searches.pop(0)
            self.done.append(entry)
        elif not 0 < words[2] <= 0xFFFF:
            self._error(f"search {tag} candidate {words[0] & REGS.LMT_DL_REC_CAND_MASK}: "
                        f"decode cycles {words[2]} outside 1..65535")

    def _check_summary_cycles(self, entry, words):
        """Search cycles against the end of a search that the specification names: the first cycle in which the
        search is the oldest and done.

        A search is done no earlier than the cycle after its last beat, L + 1, and is the oldest from the cycle
        after the summary ahead was queued, Q + 1, so L + 1 and Q + 1 bound the end from below. A search that
        decodes nothing is done from L + 1, which makes the bound exact. Otherwise the end of the last result is
        not seen at the ports, and the end lies between that bound and the cycle in which the summary itself
        was queued. Without the job queue's pop in view (gate level) Q is not known, and the summary is timed
        where the reader sees it.
        """
        tag = entry.case.descriptor.tag
        packet = entry.packet
        queued = entry.summary_queued if entry.summary_queued is not None else self.cycle
        if entry.packet_llrs is None or packet is None or packet.first_cycle is None:
            if words[2] > self.cycle - entry.submit_cycle:
                self._error(f"search {tag}: summary cycles {words[2]} exceed the {self.cycle - entry.submit_cycle} "
                            "cycles since submit")
            if words[2] > queued - entry.submit_issued:
                self._error(f"search {tag}: summary cycles {words[2]} exceed the {queued - entry.submit_issued} "
                            "cycles from the submit to the summary")
            return
        first = packet.first_cycle
        if packet.last_cycle is None:
            self._error(f"search {tag}: summary before the last beat of its packet")
            return
        ended = packet.last_cycle + 1
        if self.summary_watch and self.last_summary_queued is not None:
            ended = max(ended, self.last_summary_queued + 1)
        decoded = get_field(entry.expected[-1][3], REGS.LMT_DL_SUM_DECODED_MASK)
        if decoded == 0 and self.summary_watch:
            if words[2] != ended - first:
                self._error(f"search {tag}: summary cycles {words[2]}, expected {ended - first} (first beat in cycle "
                            f"{first}, oldest and done from {ended}, nothing decoded)")
        elif not ended - first <= words[2] <= queued - first:
            self._error(f"search {tag}: summary cycles {words[2]} outside {ended - first}..{queued - first} (first "
                        f"beat in cycle {first}, oldest and packet ended from {ended}, summary in {queued})")
        if entry.bound_check:
            self._check_summary_bound(entry)

    def _check_summary_bound(self, entry):
        """Summary bound of the specification, from the latest of submit, last beat and the summary ahead.

        The submit counts from the cycle its write was issued, which is never after the submit itself. With
        the job queue's pop in view the summaries are timed where they are queued. Without it (gate level)
        the summary is timed where the reader sees it, with the reader's slack, and the summary ahead is
        left out, which only moves the start earlier.
        """
        tag = entry.case.descriptor.tag
        flips = entry.case.descriptor.config.flips
        bound = SUMMARY_PER_CANDIDATE * (entry.case.descriptor.count * (flips + 1) + 2)
        start = max(entry.submit_issued, entry.packet.last_cycle)
        if entry.summary_queued is not None:
            if self.last_summary_queued is not None:
                start = max(start, self.last_summary_queued)
            if entry.summary_queued - start > bound:
                self._error(f"search {tag}: summary queued {entry.summary_queued - start} cycles after the latest "
                            f"of submit, last beat and the summary ahead, bound {bound}")
        elif self.cycle - start > bound + READER_SLACK:
            self._error(f"search {tag}: summary seen {self.cycle - start} cycles after submit and last beat, "
                        f"bound {bound} and {READER_SLACK} for the reader")

    async def wait_idle(self, timeout=300_000):
        """Waits until every submitted search has its summary and the queues are empty."""
        start = self.cycle
        while self.searches or self.stream.queue:
            if self.cycle - start > timeout:
                raise ScoreboardError(f"{len(self.searches)} search(es) without a summary after {timeout} cycles: "
                                      + ", ".join(str(entry.case.descriptor.tag) for entry in self.searches))
            self.record_event.clear()
            await First(self.record_event.wait(), Timer(256 * CLOCK_PS, unit="ps"))
            await RisingEdge(self.clock)

    async def finish(self, check_status=True):
        await self.wait_idle()
        if check_status:
            await self.cycles(32)
            status = await self.read_value(REGS.LMT_STATUS)
            if status & (REGS.LMT_DL_STATUS_JOBQ_MASK | REGS.LMT_DL_STATUS_BUSY | REGS.LMT_DL_STATUS_RESQ_MASK):
                self._error(f"STATUS {status:#010x} not idle after the last summary")
        self.check()

    def check(self):
        problems = list(self.errors)
        problems += self.axil_monitor.errors + self.stream_monitor.errors
        if self.trace is not None:
            problems += self.trace.check()
        if self.stream_monitor.beats != self.stream.sent_beats:
            problems.append(f"stream: monitor counted {self.stream_monitor.beats} beats, source sent {self.stream.sent_beats}")
        for entry in self.done:
            if len(entry.observed) != len(entry.expected):
                problems.append(f"search {entry.case.descriptor.tag}: {len(entry.observed)} records, "
                                f"expected {len(entry.expected)}")
        if problems:
            raise ScoreboardError(f"{len(problems)} problem(s):\n" + "\n".join(problems[:20]))

    # helpers for the tests
    async def status(self):
        value = await self.read_value(REGS.LMT_STATUS)
        return {
            "jobs": get_field(value, REGS.LMT_DL_STATUS_JOBQ_MASK),
            "busy": bool(value & REGS.LMT_DL_STATUS_BUSY),
            "results": get_field(value, REGS.LMT_DL_STATUS_RESQ_MASK),
            "packet": bool(value & REGS.LMT_DL_STATUS_PKT_ACTIVE),
        }


async def start_env(dut, seed, reader=True, irq=False, **options):
    """A started DlEnv and a generator for the test's own draws, both from seed."""
    env = DlEnv(dut, seed=seed, **options)
    await env.start(reader=reader, irq=irq)
    return env, np.random.default_rng(seed)
