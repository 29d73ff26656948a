"""lmt_ul environment: clock, reset, descriptor ring, memory, write-back scoreboard."""

from dataclasses import dataclass

import numpy as np

import cocotb
from lmt_model import channel, construct, encode, uplink

from axi4_mem import (DESCRIPTOR_ID, LLR_ID, Axi4ManagerChecker, Axi4Memory, JobWindow, MemoryTiming,
                      OrderingMonitor)
from axil import AxilManager, AxilMonitor
from core_trace import TopTrace
from power_on import start_clock_and_reset
from regs import REGS, get_field
from top_env import CLOCK_PS, ScoreboardError, TopEnv
from watchdog import Watchdog

DESCRIPTOR_BYTES = REGS.LMT_UL_DESC_BYTES
RESULT_WINDOW = 256
POISON = 0xA5
POISON_WORD = int.from_bytes(bytes([POISON] * 8), "little")
POLL_CYCLES = 48

RING_BASE = 0x0001_0000
LLR_BASE = 0x0100_0000
RESULT_BASE = 0x0200_0000
STATUS_BASE = 0x0300_0000

# the tops are built with SPECIAL_LEAVES = 1
LEAVES = "special"

# lmt_ul has one decoder core, which CAPS[11:9] counts, and CAPS[15:12] holds the largest flips
CAPS = REGS.LMT_CAPS_UL


@dataclass
class UlJob:
    descriptor: uplink.UlDescriptor
    llrs: list
    payload: np.ndarray = None
    read_error: bool = False
    tail: list = None
    name: str = ""
    sequence: int = None
    ring_index: int = None
    window: JobWindow = None
    expected: uplink.UlResult = None
    decode: object = None
    trace_entry: object = None
    checked: bool = False

    @property
    def seen_descriptor(self):
        """The descriptor as the block decodes its words, so out-of-range fields wrap as in hardware."""
        return uplink.UlDescriptor.from_words(self.descriptor.to_words())

    def expectation(self, trace=False):
        """The model's result; with trace the decode itself is kept too, for the core trace monitor."""
        if self.expected is None or (trace and self.decode is None and self.expected.decoded):
            decodes = []
            self.expected = uplink.run(self.seen_descriptor, self.llrs[: max(self.seen_descriptor.e_size, 0)],
                                       read_error=self.read_error, leaves=LEAVES, trace=trace, decodes=decodes)
            self.decode = decodes[0] if decodes else None
        return self.expected

    def label(self):
        d = self.descriptor
        text = f"ring index {self.ring_index} (K {d.k_size}, E {d.e_size}, CRC-{d.crc_length}, ilv {int(d.ilv)}"
        text += f", L {d.list_size}, tag {d.user_tag:#06x}"
        text += f", flips {d.flips})" if d.flips else ")"
        return f"{self.name} {text}" if self.name else text


def _before_page(address, offset):
    """The first address at or after address that lies offset bytes before a 4 KB boundary."""
    page = (address + offset + 4095) & ~4095
    return page - offset


def mother_length(k_size, e_size):
    return 1 << construct.mother_length_log(k_size, e_size, construct.N_MAX_LOG["ul"])


def mode(k_size, e_size):
    return construct.rate_matching_mode(k_size, e_size, mother_length(k_size, e_size))


def make_job(generator, k_size, e_size, crc_length=11, ilv=False, list_size=1, ebn0_db=4.0, kind="awgn",
             user_tag=None, name="", raw_scale=None, payload=None, flips=0):
    """kind: awgn (ebn0_db per payload bit), ideal (+-31), noise (random bytes), zero."""
    a_size = k_size - crc_length
    tag = int(generator.integers(0, 1 << 16)) if user_tag is None else user_tag
    descriptor = uplink.UlDescriptor(k_size=k_size, e_size=e_size, crc_length=crc_length, ilv=ilv,
                                     list_size=list_size, user_tag=tag, flips=flips)
    encodable = uplink.check(descriptor) is None and 0 < e_size
    if kind in ("awgn", "ideal") and encodable:
        if payload is None:
            payload = channel.random_payloads(generator, 1, a_size)[0]
        bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
        if kind == "ideal":
            llrs = channel.ideal_llr(bits[0])
        else:
            esn0 = channel.ebn0_to_esn0(ebn0_db, a_size, e_size)
            soft = channel.awgn_llr(generator, bits[0], esn0)
            if raw_scale is None:
                llrs = channel.quantize(soft)
            else:
                llrs = np.clip(np.round(raw_scale * soft), -128, 127)
    elif kind == "zero":
        llrs = np.zeros(max(e_size, 0), dtype=np.int64)
    else:
        llrs = generator.integers(-128, 128, size=max(e_size, 0))
    return UlJob(descriptor=descriptor, llrs=[int(value) for value in llrs], payload=payload, name=name,
                 tail=[int(value) for value in generator.integers(-128, 128, size=8)])


def short_jobs(generator, count, e_range=(100, 900), flips=0):
    """CRC-11 jobs with K from 31 to 89 and E drawn from e_range, at 4 dB.

    flips "random" draws each job's flips from 0 to 8 after the codes, so the codes do not change.
    """
    codes = list(zip(generator.integers(31, 90, size=count), generator.integers(*e_range, size=count)))
    jobs = [make_job(generator, int(k), int(e), crc_length=11, ebn0_db=4.0) for k, e in codes]
    if flips:
        for job in jobs:
            job.descriptor.flips = random_flips(generator) if flips == "random" else flips
    return jobs


def random_flips(generator):
    """Flips for a random job: 0 in half of them, else 1 to 8."""
    return 0 if generator.random() < 0.5 else int(generator.integers(1, 9))


class UlEnv(TopEnv):
    def __init__(self, dut, seed=1, timing=None, axil_gaps=0, watchdog_cycles=300_000, trace=True):
        self.dut = dut
        self.clock = dut.clk
        self.seed = seed
        self.generator = np.random.default_rng(seed)
        self.errors = []
        self.jobs = []
        self.sequence = 0
        self.ring_base = RING_BASE
        self.ring_size = 0
        self.producer = 0
        self.consumer = 0
        self.consumed = 0
        self.consumed_base = 0
        self.next_llr = LLR_BASE
        self.next_result = RESULT_BASE
        self.next_status = STATUS_BASE

        self.powered = start_clock_and_reset(dut, CLOCK_PS)
        self.axil = AxilManager(dut, self.clock, seed=seed, gap_percent=axil_gaps)
        self.axil_monitor = AxilMonitor(dut, self.clock, dut.rst_n)
        self.memory = Axi4Memory(dut, self.clock, dut.rst_n, CLOCK_PS, seed=seed + 7, timing=timing)
        self.checker = Axi4ManagerChecker()
        self.ordering = OrderingMonitor()
        self.memory.observers.append(self.checker)
        self.memory.listeners.append(self.ordering)
        self.watchdog = Watchdog(CLOCK_PS, watchdog_cycles)
        # trace compares every selection, leaf PM, leaf LLR and CRC state of the core with the model
        self.trace = TopTrace(dut, LEAVES, CLOCK_PS, buffer=True) if trace else None

    # reset
    async def reset(self, low_cycles=4, settle=True):
        """Resets the block and its AXI peers; jobs not yet consumed are dropped."""
        self.axil.abort()
        await self.powered.wait()
        self.dut.rst_n.value = 0
        await self.cycles(low_cycles)
        self.ordering.forget()
        self.jobs = [job for job in self.jobs if job.checked]
        self.ring_size = self.producer = self.consumer = 0
        self.consumed_base = self.consumed
        self.dut.rst_n.value = 1
        if settle:
            await self.cycles(3)

    async def start(self, ring_size=16, irq=False, enable=True):
        await self.reset()
        await self.setup_ring(ring_size, irq=irq, enable=enable)

    # registers
    async def setup_ring(self, size, base=None, irq=False, enable=True):
        self.ring_base = self.ring_base if base is None else base
        self.ring_size = size
        self.producer = self.consumer = 0
        await self.write_ok(REGS.LMT_UL_RING_BASE, self.ring_base)
        await self.write_ok(REGS.LMT_UL_RING_SIZE, size)
        if irq:
            await self.write_ok(REGS.LMT_IRQ_ENABLE, REGS.LMT_UL_IRQ_DONE | REGS.LMT_UL_IRQ_HALT)
        if enable:
            await self.enable()

    async def enable(self, on=True):
        await self.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE if on else 0)

    async def restart(self):
        """CTRL.RESTART with ENABLE kept set; the engine starts again at CONS_IDX."""
        # A test may wait for the halt on STATUS alone, so jobs written back before the halt can still be
        # unscored here. We read CONS_IDX first so that the first unscored job is the one the engine replays.
        await self.poll()
        halted = [job for job in self.jobs if not job.checked]
        if halted:
            self.ordering.restart(halted[0].sequence)
        replayed = [job.trace_entry for job in halted if job.trace_entry is not None]
        if self.trace is not None and replayed:
            # the replay begins with a new read of the halted job's descriptor
            address = halted[0].window.descriptor_address
            written = self.cycle

            def replay_cycle():
                return min((burst.accept_cycle for burst in self.memory.read_log if burst.ident == DESCRIPTOR_ID
                            and burst.address == address and burst.accept_cycle >= written), default=None)

            self.trace.restart(replayed[0], replay_cycle)
        await self.write_ok(REGS.LMT_UL_CTRL, REGS.LMT_UL_CTRL_ENABLE | REGS.LMT_UL_CTRL_RESTART)

    async def status(self):
        value = await self.read_value(REGS.LMT_STATUS)
        return {
            "enabled": bool(value & REGS.LMT_UL_STATUS_ENABLED),
            "busy": bool(value & REGS.LMT_UL_STATUS_BUSY),
            "halted": bool(value & REGS.LMT_UL_STATUS_HALTED),
            "cause": get_field(value, REGS.LMT_UL_STATUS_CAUSE_MASK),
            "index": value >> REGS.LMT_UL_STATUS_INDEX_SHIFT,
            "raw": value,
        }

    async def irq_bits(self, clear=True):
        value = await self.read_value(REGS.LMT_IRQ_STATUS)
        if clear and value:
            await self.write_ok(REGS.LMT_IRQ_STATUS, value)
        return value

    # memory layout
    def _llr_address(self, e_size, page_offset=None):
        """Next free LLR span; page_offset puts it that many bytes before a 4 KB boundary."""
        address = (self.next_llr + 63) & ~63
        if page_offset is not None:
            address = _before_page(address, page_offset)
        self.next_llr = address + ((max(e_size, 0) + 7) & ~7) + 8
        return address

    def _result_address(self, page_offset=None):
        address = self.next_result
        if page_offset is not None:
            address = _before_page(address, page_offset)
        self.next_result = address + RESULT_WINDOW + 256
        return address

    def _status_address(self):
        address = self.next_status
        self.next_status += 16
        return address

    def pending(self):
        return (self.producer - self.consumer) % self.ring_size if self.ring_size else 0

    def place(self, job, llr_address=None, result_address=None, status_address=None, llr_page_offset=None,
              result_page_offset=None, result_low_bits=0, status_low_bits=0):
        """Writes the job's LLRs and descriptor at the producer slot and poisons its result area."""
        if self.pending() >= self.ring_size - 1:
            raise ScoreboardError("ring full: wait for the block before placing more jobs")
        descriptor = job.descriptor
        e_size = descriptor.e_size & 0x3FFF
        if llr_address is None:
            llr_address = self._llr_address(e_size, llr_page_offset)
        if result_address is None:
            result_address = self._result_address(result_page_offset)
        if status_address is None:
            status_address = self._status_address()
        descriptor.llr_address = llr_address
        descriptor.result_address = result_address | result_low_bits
        descriptor.status_address = status_address | status_low_bits

        job.sequence = self.sequence
        job.ring_index = self.producer
        self.sequence += 1

        llr_bytes = [value & 0xFF for value in job.llrs[:e_size]]
        llr_bytes += [value & 0xFF for value in (job.tail or [])][: (-len(llr_bytes)) % 8]
        self.memory.write_bytes(llr_address & ~7, [0] * (llr_address & 7))
        self.memory.write_bytes(llr_address, llr_bytes)
        result_start = result_address & ~7
        status_start = status_address & ~7
        self.memory.write_bytes(result_start, [POISON] * RESULT_WINDOW)
        self.memory.write_bytes(status_start, [POISON] * 8)
        descriptor_address = self.ring_base + DESCRIPTOR_BYTES * self.producer
        self.memory.write_words(descriptor_address, descriptor.to_words())

        words = len(job.expectation(trace=self.trace is not None).to_words())
        if self.trace is not None and job.decode is not None:
            job.trace_entry = self.trace.expect(job.decode, job.label(), flips=job.seen_descriptor.flips)
        job.window = JobWindow(sequence=job.sequence, ring_index=job.ring_index,
                               descriptor_address=descriptor_address, llr_start=llr_address & ~7,
                               llr_end=(llr_address + e_size + 7) & ~7, result_start=result_start,
                               result_words=words, result_window=RESULT_WINDOW, status_address=status_start)
        self.ordering.add(job.window)
        self.jobs.append(job)
        self.producer = (self.producer + 1) % self.ring_size
        return job

    def mark_read_error(self, job):
        """The job will see an LLR read error, so it expects status 0x20 and a one-word record."""
        job.read_error = True
        job.expected = None
        job.window.result_words = len(job.expectation().to_words())
        if job.trace_entry is not None:
            self.trace.decode_from_buffer(job.trace_entry)

    async def doorbell(self, value=None):
        await self.write_ok(REGS.LMT_UL_PROD_IDX, self.producer if value is None else value)

    async def submit(self, jobs, doorbell_each=False, **placement):
        """Places jobs in ring order, ringing the doorbell when the ring is full or at the end."""
        for job in jobs:
            while self.pending() >= self.ring_size - 1:
                await self.doorbell()
                await self.poll()
                await self.cycles(POLL_CYCLES)
            self.place(job, **placement)
            if doorbell_each:
                await self.doorbell()
        await self.doorbell()
        return jobs

    # completion
    async def poll(self):
        """Reads CONS_IDX and scores every job it has passed."""
        value = await self.read_value(REGS.LMT_UL_CONS_IDX)
        cycle = self.cycle
        if self.ring_size == 0:
            return value
        if value >= self.ring_size:
            self._error(f"CONS_IDX {value} outside a ring of {self.ring_size}")
            return value
        advanced = (value - self.consumer) % self.ring_size
        if advanced > (self.producer - self.consumer) % self.ring_size:
            self._error(f"CONS_IDX moved from {self.consumer} to {value}, past PROD_IDX {self.producer}")
            return value
        self.consumer = value
        self.consumed += advanced
        self.ordering.consumer_seen(self.consumed - self.consumed_base, cycle)
        for job in [job for job in self.jobs if not job.checked][:advanced]:
            self.check_job(job)
        return value

    async def wait_consumed(self, count=None, timeout=60_000):
        """Waits until CONS_IDX reaches PROD_IDX, or count more jobs are done."""
        target = self.consumed + count if count is not None else None
        start = self.cycle
        while True:
            await self.poll()
            if target is None and self.consumer == self.producer and all(job.checked for job in self.jobs):
                return
            if target is not None and self.consumed >= target:
                return
            if self.cycle - start > timeout:
                waiting = [job.label() for job in self.jobs if not job.checked]
                raise ScoreboardError(f"CONS_IDX {self.consumer} after {timeout} cycles, PROD_IDX {self.producer}; "
                                      f"waiting for {len(waiting)} job(s), first {waiting[:1]}")
            await self.cycles(POLL_CYCLES)

    async def wait_for(self, condition, timeout=20_000, what="condition", step=8):
        start = self.cycle
        while not condition():
            if self.cycle - start > timeout:
                raise ScoreboardError(f"{what} not reached within {timeout} cycles")
            await self.cycles(step)

    async def finish(self, expect_idle=True):
        await self.wait_consumed()
        if expect_idle:
            await self.cycles(16)
            status = await self.status()
            if status["busy"] or status["halted"]:
                self._error(f"STATUS {status['raw']:#010x} not idle after the ring drained")
        self.check()

    # scoreboard
    def _error(self, message):
        self.errors.append(message)
        cocotb.log.error(message)

    def check_job(self, job):
        job.checked = True
        window = job.window
        expected = job.expectation()
        want = expected.to_words()
        seen = self.memory.read_words(window.result_start, RESULT_WINDOW // 8)
        for index, word in enumerate(want):
            # the cycle count is checked against bounds below, and is 0 in a record that was not decoded
            mask = uplink.RESULT_WORD0_COMPARE_MASK if index == 0 and expected.decoded else (1 << 64) - 1
            if (seen[index] ^ word) & mask:
                note = ""
                if index == 0:
                    field = ((1 << REGS.LMT_UL_RES_ATTEMPT_WIDTH) - 1) << REGS.LMT_UL_RES_ATTEMPT_SHIFT
                    if (seen[index] ^ word) & field:
                        note = (f" (attempt {get_field(seen[index], field)}, "
                                f"expected {get_field(word, field)})")
                self._error(f"{job.label()}: result word {index} {seen[index]:#018x}, expected {word:#018x}{note}")
                break
        for index in range(len(want), len(seen)):
            if seen[index] != POISON_WORD:
                self._error(f"{job.label()}: result word {index} written ({seen[index]:#018x}), "
                            f"the record has {len(want)} word(s)")
                break
        status = self.memory.read_words(window.status_address, 1)[0]
        want_status = expected.status_word(job.ring_index, job.seen_descriptor.user_tag)
        if status != want_status:
            self._error(f"{job.label()}: status word {status:#018x}, expected {want_status:#018x}")
        if window.status_ok_cycle is None:
            self._error(f"{job.label()}: CONS_IDX passed it without an OKAY status write")
        self._check_cycles(job, seen[0])

    def _check_cycles(self, job, word0):
        cycles = (word0 >> 32) & 0xFFFF
        window = job.window
        if not job.expectation().decoded:
            return
        if not window.attempts or not window.fetch_cycles:
            self._error(f"{job.label()}: no descriptor fetch or result write seen")
            return
        written = max(burst.last_data_cycle for burst in window.attempts[-1].bursts)
        span = written - window.fetch_cycles[-1]
        if not 1 <= cycles <= min(span, 0xFFFF):
            self._error(f"{job.label()}: decode cycles {cycles} outside 1..{min(span, 0xFFFF)} "
                        "(descriptor fetch to the last result beat)")

    def latency(self, job):
        """Cycles from the job's last LLR beat to the response of its last result write."""
        window = job.window
        if not window.llr_last_cycles or not window.attempts:
            return None
        return max(burst.done_cycle for burst in window.attempts[-1].bursts) - max(window.llr_last_cycles)

    def decode_cycles(self, job):
        word0 = self.memory.read_words(job.window.result_start, 1)[0]
        return (word0 >> 32) & 0xFFFF

    def check(self):
        problems = list(self.errors)
        problems += self.axil_monitor.errors + self.checker.errors + self.ordering.errors
        if self.trace is not None:
            problems += self.trace.check()
        if problems:
            raise ScoreboardError(f"{len(problems)} problem(s):\n" + "\n".join(problems[:20]))

    # helpers for error tests
    def descriptor_reads(self, job):
        return [burst for burst in self.memory.read_log
                if burst.ident == DESCRIPTOR_ID and burst.overlaps(job.window.descriptor_address,
                                                                    job.window.descriptor_address + 32)]

    def llr_reads(self, job):
        return [burst for burst in self.memory.read_log
                if burst.ident == LLR_ID and burst.overlaps(job.window.llr_start, job.window.llr_end)]

    def status_writes(self, job):
        return [burst for burst in self.memory.write_log if burst.overlaps(job.window.status_address,
                                                                           job.window.status_address + 8)]

    def result_writes(self, job):
        return [burst for burst in self.memory.write_log
                if burst.overlaps(job.window.result_start, job.window.result_start + RESULT_WINDOW)]


async def start_env(dut, seed, ring_size=16, irq=False, enable=True, **options):
    """A started UlEnv and a generator for the test's own draws, both from seed."""
    env = UlEnv(dut, seed=seed, **options)
    await env.start(ring_size=ring_size, irq=irq, enable=enable)
    return env, np.random.default_rng(seed)


async def wait_status(env, condition, what, timeout=40_000):
    """Polls CONS_IDX and STATUS until condition holds for the decoded STATUS, and returns it."""
    start = env.cycle
    while env.cycle - start < timeout:
        await env.poll()
        status = await env.status()
        if condition(status):
            return status
        await env.cycles(32)
    raise AssertionError(f"{what} not reached after {timeout} cycles, STATUS {status['raw']:#010x}")


__all__ = ["UlEnv", "UlJob", "make_job", "short_jobs", "start_env", "wait_status", "MemoryTiming", "ScoreboardError",
           "mother_length", "mode", "CLOCK_PS", "POISON_WORD", "RESULT_WINDOW"]
