"""AXI4 subordinate memory, manager-port protocol checker and write-ordering monitor for lmt_ul."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
RESPONSE_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

INCR = 1
BEAT_BYTES = 8
BEAT_SIZE = 3
MAX_BEATS = 16
PAGE_BYTES = 4096
FULL_STROBE = 0xFF
MANAGER_CACHE = 0b0011

DESCRIPTOR_ID = 0
LLR_ID = 1
WRITE_ID = 0
LLR_OUTSTANDING_MAX = 4

READ_ADDRESS = ("arid", "araddr", "arlen", "arsize", "arburst", "arcache", "arprot")
WRITE_ADDRESS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot")
WRITE_DATA = ("wdata", "wstrb", "wlast")
MANAGER_VALIDS = ("arvalid", "awvalid", "wvalid")


class Axi4ProtocolError(AssertionError):
    pass


def _bit(signal):
    return int(signal.value) & 1


@dataclass
class Burst:
    """One read or write burst as the memory saw it; cycles are clock periods since time 0."""
    kind: str
    ident: int
    address: int
    beats: int
    size: int = BEAT_SIZE
    burst: int = INCR
    accept_cycle: int = 0
    valid_cycle: int = 0
    due_cycle: int = 0
    sent: int = 0
    responses: list = field(default_factory=list)
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    response: int = OKAY
    first_data_cycle: int = None
    last_data_cycle: int = None
    done_cycle: int = None

    def beat_address(self, beat):
        base = self.address & ~((1 << self.size) - 1)
        return base + beat * (1 << self.size)

    @property
    def end(self):
        return self.beat_address(self.beats - 1) + (1 << self.size)

    @property
    def first_activity(self):
        cycles = [cycle for cycle in (self.valid_cycle, self.first_data_cycle) if cycle is not None]
        return min(cycles)

    def overlaps(self, start, end):
        return self.address < end and start < self.end

    def __str__(self):
        return f"{self.kind} id {self.ident} {self.address:#010x} x{self.beats}"


@dataclass
class ErrorRule:
    """An injected error response. match(burst) or, per beat, match(burst, beat, address) overrides the range."""
    kind: str
    response: int
    start: int = None
    end: int = None
    match: object = None
    per_beat: bool = False
    ids: tuple = None
    count: int = None
    hits: int = 0

    def _in_range(self, start, end):
        low = 0 if self.start is None else self.start
        high = 1 << 64 if self.end is None else self.end
        return start < high and low < end

    def applies(self, burst):
        if self.count is not None and self.hits >= self.count:
            return False
        if self.ids is not None and burst.ident not in self.ids:
            return False
        if self.per_beat:
            return True
        if self.match is not None:
            return bool(self.match(burst))
        return self._in_range(burst.address, burst.end)

    def beat_hit(self, burst, beat):
        address = burst.beat_address(beat)
        if self.match is not None:
            return bool(self.match(burst, beat, address))
        return self._in_range(address, address + (1 << burst.size))


@dataclass
class MemoryTiming:
    """Latencies in cycles and stall chances in percent; zero stalls and latency 1 give a fast memory."""
    read_latency: tuple = (1, 1)
    write_latency: tuple = (1, 1)
    ar_stall: int = 0
    aw_stall: int = 0
    w_stall: int = 0
    r_gap: int = 0
    b_gap: int = 0
    reorder: bool = True
    interleave: bool = False
    id_latency: dict = None

    @classmethod
    def random(cls, latency=(1, 40), stall=35, gap=25, interleave=False):
        return cls(read_latency=latency, write_latency=latency, ar_stall=stall, aw_stall=stall, w_stall=stall,
                   r_gap=gap, b_gap=gap, reorder=True, interleave=interleave)


class Axi4Memory:
    """Sparse byte memory behind the manager port. rst_n resets it too: everything in flight is dropped."""

    def __init__(self, dut, clock, reset, period_ps, prefix="m_axi", seed=1, timing=None, fill=0):
        self.clock = clock
        self.reset_signal = reset
        self.period_ps = period_ps
        self.port = {name: getattr(dut, f"{prefix}_{name}") for name in (
            *READ_ADDRESS, "arvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid", "rready",
            *WRITE_ADDRESS, "awvalid", "awready", *WRITE_DATA, "wvalid", "wready",
            "bid", "bresp", "bvalid", "bready")}
        self.random = random.Random(seed)
        self.timing = timing or MemoryTiming()
        self.fill = fill
        self.bytes = {}
        self.rules = []
        self.observers = []
        self.listeners = []
        self.read_log = []
        self.write_log = []
        self.resets = 0
        self.reset_edges = 0
        self.reordered = 0
        self.interleaved = 0
        self._clear()
        self._idle_outputs()
        self._task = cocotb.start_soon(self._run())
        self._reset_task = cocotb.start_soon(self._watch_reset())

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    # contents
    def write_bytes(self, address, data):
        for offset, value in enumerate(data):
            self.bytes[address + offset] = value & 0xFF

    def read_bytes(self, address, count):
        return bytes(self.bytes.get(address + offset, self.fill) for offset in range(count))

    def write_words(self, address, words):
        for index, word in enumerate(words):
            self.write_bytes(address + 8 * index, int(word).to_bytes(8, "little"))

    def read_words(self, address, count):
        return [int.from_bytes(self.read_bytes(address + 8 * index, 8), "little") for index in range(count)]

    def written(self, address):
        return address in self.bytes

    # error injection
    def inject(self, kind, response, start=None, end=None, match=None, per_beat=False, ids=None, count=None):
        """kind "read" or "write"; count None keeps the rule for every matching burst. EXOKAY is not an error."""
        if kind not in ("read", "write") or response not in (EXOKAY, SLVERR, DECERR):
            raise ValueError(f"cannot inject {kind} {response}")
        if per_beat and kind != "read":
            raise ValueError("per-beat errors exist on reads only")
        rule = ErrorRule(kind=kind, response=response, start=start, end=end, match=match,
                         per_beat=per_beat, ids=None if ids is None else tuple(ids), count=count)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules = []

    def _read_responses(self, burst):
        responses = [OKAY] * burst.beats
        for rule in self.rules:
            if rule.kind != "read" or not rule.applies(burst):
                continue
            hit = False
            for beat in range(burst.beats):
                if not rule.per_beat or rule.beat_hit(burst, beat):
                    if responses[beat] == OKAY:
                        responses[beat] = rule.response
                    hit = True
            if hit:
                rule.hits += 1
        return responses

    def _write_response(self, burst):
        for rule in self.rules:
            if rule.kind == "write" and rule.applies(burst):
                rule.hits += 1
                return rule.response
        return OKAY

    # reset
    def _clear(self):
        self.reads = {}
        self.read_order = deque()
        self.read_current = None
        self.write_addresses = deque()
        self.write_data = deque()
        self.write_beats = []
        self.write_first_cycle = None
        self.write_responses = {}
        self.write_order = deque()
        self.r_beat = None
        self.b_burst = None
        self.pending_aw_valid = None

    def reset(self):
        """Drops every burst in flight and every response not yet taken."""
        self._clear()
        self._idle_outputs()

    def _idle_outputs(self):
        for name in ("arready", "awready", "wready", "rvalid", "bvalid", "rlast"):
            self.port[name].value = 0
        for name in ("rid", "rdata", "rresp", "bid", "bresp"):
            self.port[name].value = 0

    async def _watch_reset(self):
        while True:
            await FallingEdge(self.reset_signal)
            self.resets += 1
            self.reset()

    # main loop
    def _busy(self):
        return bool(self.reads or self.write_addresses or self.write_data or self.write_beats
                    or self.write_responses or self.r_beat is not None or self.b_burst is not None)

    async def _sleep_while_idle(self):
        """Skips clock edges while nothing is in flight, because every Python wake-up costs."""
        if self.reset_edges <= 3 or self._busy():
            return
        await ReadOnly()
        if not _bit(self.reset_signal) or any(_bit(self.port[name]) for name in MANAGER_VALIDS):
            return
        await First(*[RisingEdge(self.port[name]) for name in MANAGER_VALIDS], FallingEdge(self.reset_signal))

    def _sample(self):
        sample = {name: _bit(self.port[name]) for name in (
            "arvalid", "arready", "rvalid", "rready", "awvalid", "awready", "wvalid", "wready",
            "bvalid", "bready")}
        if sample["arvalid"]:
            sample.update({name: int(self.port[name].value) for name in READ_ADDRESS})
        if sample["awvalid"]:
            sample.update({name: int(self.port[name].value) for name in WRITE_ADDRESS})
        if sample["wvalid"]:
            sample.update({name: int(self.port[name].value) for name in WRITE_DATA})
        if sample["rvalid"]:
            sample.update({name: int(self.port[name].value) for name in ("rid", "rresp", "rlast")})
        if sample["bvalid"]:
            sample.update({name: int(self.port[name].value) for name in ("bid", "bresp")})
        return sample

    async def _run(self):
        while True:
            await self._sleep_while_idle()
            await RisingEdge(self.clock)
            cycle = self.cycle
            in_reset = not _bit(self.reset_signal)
            if in_reset:
                self.reset_edges = 0
                if self._busy():
                    self.reset()
                sample = {name: _bit(self.port[name]) for name in MANAGER_VALIDS}
                for observer in self.observers:
                    observer.observe(sample, cycle, in_reset=True, reset_edges=0)
                continue
            self.reset_edges += 1
            sample = self._sample()
            for observer in self.observers:
                observer.observe(sample, cycle, in_reset=False, reset_edges=self.reset_edges)
            self._take(sample, cycle)
            self._drive(cycle)

    def _take(self, sample, cycle):
        timing = self.timing

        # read address
        if sample["arvalid"] and sample["arready"]:
            burst = Burst(kind="read", ident=sample["arid"], address=sample["araddr"], beats=sample["arlen"] + 1,
                          size=sample["arsize"], burst=sample["arburst"], accept_cycle=cycle, valid_cycle=cycle)
            latency = (timing.id_latency or {}).get(burst.ident, timing.read_latency)
            burst.due_cycle = cycle + self.random.randint(*latency)
            burst.responses = self._read_responses(burst)
            self.reads.setdefault(burst.ident, deque()).append(burst)
            self.read_order.append(burst)
            self.read_log.append(burst)

        # read data taken
        if sample["rvalid"] and sample["rready"] and self.r_beat is not None:
            burst = self.r_beat
            if burst.first_data_cycle is None:
                burst.first_data_cycle = cycle
            burst.sent += 1
            self.r_beat = None
            if burst.sent == burst.beats:
                burst.done_cycle = cycle
                burst.last_data_cycle = cycle
                queue = self.reads[burst.ident]
                queue.popleft()
                if not queue:
                    del self.reads[burst.ident]
                self.read_order.remove(burst)
                if self.read_current is burst:
                    self.read_current = None
                for listener in self.listeners:
                    listener.read_done(burst)

        # write address and data
        if sample["awvalid"] and self.pending_aw_valid is None:
            self.pending_aw_valid = cycle
        if sample["awvalid"] and sample["awready"]:
            burst = Burst(kind="write", ident=sample["awid"], address=sample["awaddr"], beats=sample["awlen"] + 1,
                          size=sample["awsize"], burst=sample["awburst"], accept_cycle=cycle,
                          valid_cycle=self.pending_aw_valid)
            self.pending_aw_valid = None
            self.write_addresses.append(burst)
        if sample["wvalid"] and self.write_first_cycle is None:
            self.write_first_cycle = cycle
        if sample["wvalid"] and sample["wready"]:
            self.write_beats.append((sample["wdata"], sample["wstrb"]))
            address_known = len(self.write_data) < len(self.write_addresses)
            expected = self.write_addresses[len(self.write_data)].beats if address_known else None
            if sample["wlast"] or (expected is not None and len(self.write_beats) >= expected):
                self.write_data.append((self.write_beats, self.write_first_cycle, cycle))
                self.write_beats = []
                self.write_first_cycle = None
        while self.write_addresses and self.write_data:
            self._commit(self.write_addresses.popleft(), *self.write_data.popleft(), cycle)

        # write response taken
        if sample["bvalid"] and sample["bready"] and self.b_burst is not None:
            burst = self.b_burst
            burst.done_cycle = cycle
            queue = self.write_responses[burst.ident]
            queue.popleft()
            if not queue:
                del self.write_responses[burst.ident]
            self.write_order.remove(burst)
            self.b_burst = None
            for listener in self.listeners:
                listener.write_done(burst)

    def _commit(self, burst, beats, first_cycle, last_cycle, cycle):
        burst.data = [data for data, _ in beats]
        burst.strobes = [strobe for _, strobe in beats]
        burst.first_data_cycle = first_cycle
        burst.last_data_cycle = last_cycle
        burst.response = self._write_response(burst)
        if burst.response in (OKAY, EXOKAY):
            for beat, (data, strobe) in enumerate(beats[: burst.beats]):
                address = burst.beat_address(beat)
                for lane in range(BEAT_BYTES):
                    if strobe >> lane & 1:
                        self.bytes[address + lane] = (data >> (8 * lane)) & 0xFF
        burst.due_cycle = cycle + self.random.randint(*self.timing.write_latency)
        self.write_responses.setdefault(burst.ident, deque()).append(burst)
        self.write_order.append(burst)
        self.write_log.append(burst)
        for listener in self.listeners:
            listener.write_committed(burst)

    def _pick(self, order, queues, current, cycle):
        """The burst to answer next: a ready head of any ID when reordering, else the oldest."""
        if current is not None:
            return current
        if not self.timing.reorder:
            head = order[0] if order else None
            return head if head is not None and head.due_cycle <= cycle else None
        ready = [queue[0] for queue in queues.values() if queue[0].due_cycle <= cycle]
        if not ready:
            return None
        return self.random.choice(ready)

    def _drive(self, cycle):
        timing = self.timing
        self.port["arready"].value = int(self.random.randrange(100) >= timing.ar_stall)
        self.port["awready"].value = int(self.random.randrange(100) >= timing.aw_stall)
        self.port["wready"].value = int(self.random.randrange(100) >= timing.w_stall)

        # read data: a beat once shown is held until taken
        if self.r_beat is None:
            burst = None
            if not (timing.r_gap and self.random.randrange(100) < timing.r_gap):
                burst = self._pick(self.read_order, self.reads, None if timing.interleave else self.read_current,
                                   cycle)
            if burst is not None:
                if burst.sent == 0 and self.read_order and burst is not self.read_order[0]:
                    self.reordered += 1
                if self.read_current is not None and burst is not self.read_current:
                    self.interleaved += 1
                self.read_current = burst
                beat = burst.sent
                address = burst.beat_address(beat)
                self.port["rid"].value = burst.ident
                self.port["rdata"].value = int.from_bytes(self.read_bytes(address, BEAT_BYTES), "little")
                self.port["rresp"].value = burst.responses[beat]
                self.port["rlast"].value = int(beat == burst.beats - 1)
                self.port["rvalid"].value = 1
                self.r_beat = burst
            else:
                self.port["rvalid"].value = 0
                self.port["rlast"].value = 0

        # write response
        if self.b_burst is None:
            burst = None
            if not (timing.b_gap and self.random.randrange(100) < timing.b_gap):
                burst = self._pick(self.write_order, self.write_responses, None, cycle)
            if burst is not None:
                self.port["bid"].value = burst.ident
                self.port["bresp"].value = burst.response
                self.port["bvalid"].value = 1
                self.b_burst = burst
            else:
                self.port["bvalid"].value = 0


class Axi4ManagerChecker:
    """Protocol rules at the manager outputs of lmt_ul, fed one sample per clock edge by the memory."""

    def __init__(self, llr_outstanding_max=LLR_OUTSTANDING_MAX, raise_on_error=True):
        self.llr_outstanding_max = llr_outstanding_max
        self.raise_on_error = raise_on_error
        self.errors = []
        self.max_outstanding = {}
        self.bursts = {"read": 0, "write": 0}
        self._clear()

    def _clear(self):
        self.held = {"ar": None, "aw": None, "w": None}
        self.outstanding = {}
        self.write_lengths = deque()
        self.data_bursts = deque()
        self.data_beats = 0

    def _fail(self, cycle, message):
        text = f"cycle {cycle}: {message}"
        self.errors.append(text)
        if self.raise_on_error:
            raise Axi4ProtocolError(text)

    def _check_held(self, sample, cycle, channel, fields):
        valid, ready = f"{channel}valid", f"{channel}ready"
        previous = self.held[channel]
        if previous is not None:
            if not sample[valid]:
                self._fail(cycle, f"{valid} dropped before {ready}")
            else:
                value = tuple(sample[name] for name in fields)
                if value != previous:
                    self._fail(cycle, f"{channel} payload changed while {valid} waited: {previous} -> {value}")
        waiting = sample[valid] and not sample[ready]
        self.held[channel] = tuple(sample[name] for name in fields) if waiting else None

    def _check_address(self, sample, cycle, prefix, ids):
        ident, address, length = sample[f"{prefix}id"], sample[f"{prefix}addr"], sample[f"{prefix}len"]
        what = f"{prefix} id {ident} {address:#010x} len {length}"
        if sample[f"{prefix}size"] != BEAT_SIZE:
            self._fail(cycle, f"{what}: {prefix}size {sample[prefix + 'size']}, expected 3")
        if sample[f"{prefix}burst"] != INCR:
            self._fail(cycle, f"{what}: {prefix}burst {sample[prefix + 'burst']}, expected INCR")
        if sample[f"{prefix}cache"] != MANAGER_CACHE:
            self._fail(cycle, f"{what}: {prefix}cache {sample[prefix + 'cache']:#06b}, expected 0b0011")
        if sample[f"{prefix}prot"] != 0:
            self._fail(cycle, f"{what}: {prefix}prot {sample[prefix + 'prot']}, expected 0")
        if length + 1 > MAX_BEATS:
            self._fail(cycle, f"{what}: longer than {MAX_BEATS} beats")
        if address % BEAT_BYTES:
            self._fail(cycle, f"{what}: address not 8-byte aligned")
        if (address % PAGE_BYTES) + (length + 1) * BEAT_BYTES > PAGE_BYTES:
            self._fail(cycle, f"{what}: crosses a 4 KB boundary")
        if ident not in ids:
            self._fail(cycle, f"{what}: ID {ident} not in {sorted(ids)}")

    def observe(self, sample, cycle, in_reset, reset_edges):
        if in_reset or reset_edges <= 2:
            for name in MANAGER_VALIDS:
                if sample[name]:
                    where = "while rst_n is low" if in_reset else f"{reset_edges} edge(s) after rst_n rose"
                    self._fail(cycle, f"m_axi_{name} high {where}")
            if in_reset:
                self._clear()
            return

        self._check_held(sample, cycle, "ar", READ_ADDRESS)
        self._check_held(sample, cycle, "aw", WRITE_ADDRESS)
        self._check_held(sample, cycle, "w", WRITE_DATA)

        # read bursts
        if sample["arvalid"] and sample["arready"]:
            self._check_address(sample, cycle, "ar", (DESCRIPTOR_ID, LLR_ID))
            ident = sample["arid"]
            self.outstanding[ident] = self.outstanding.get(ident, 0) + 1
            self.max_outstanding[ident] = max(self.max_outstanding.get(ident, 0), self.outstanding[ident])
            if ident == LLR_ID and self.outstanding[ident] > self.llr_outstanding_max:
                self._fail(cycle, f"{self.outstanding[ident]} LLR read bursts outstanding, "
                                  f"at most {self.llr_outstanding_max}")
            self.bursts["read"] += 1
        if sample["rvalid"] and sample["rready"] and sample["rlast"]:
            ident = sample["rid"]
            if self.outstanding.get(ident, 0) == 0:
                self._fail(cycle, f"read data of ID {ident} with no burst outstanding")
            else:
                self.outstanding[ident] -= 1

        # write bursts: W may lead AW, so lengths are matched in order
        if sample["awvalid"] and sample["awready"]:
            self._check_address(sample, cycle, "aw", (WRITE_ID,))
            self.write_lengths.append(sample["awlen"] + 1)
            self.bursts["write"] += 1
        if sample["wvalid"] and sample["wready"]:
            if sample["wstrb"] != FULL_STROBE:
                self._fail(cycle, f"wstrb {sample['wstrb']:#04x}, expected full strobes")
            self.data_beats += 1
            if sample["wlast"]:
                self.data_bursts.append(self.data_beats)
                self.data_beats = 0
        while self.write_lengths and self.data_bursts:
            expected, seen = self.write_lengths.popleft(), self.data_bursts.popleft()
            if expected != seen:
                self._fail(cycle, f"write burst of {expected} beats had wlast after beat {seen}")
        if self.write_lengths and len(self.data_bursts) == 0 and self.data_beats > self.write_lengths[0]:
            self._fail(cycle, f"write burst of {self.write_lengths[0]} beats ran to {self.data_beats} without wlast")


@dataclass
class JobWindow:
    """Where one job's descriptor, LLRs, result record and status word live, in ring order."""
    sequence: int
    ring_index: int
    descriptor_address: int
    llr_start: int
    llr_end: int
    result_start: int
    result_words: int
    result_window: int
    status_address: int
    attempts: list = field(default_factory=list)
    status_writes: list = field(default_factory=list)
    status_ok_cycle: int = None
    fetch_cycles: list = field(default_factory=list)
    llr_last_cycles: list = field(default_factory=list)

    @property
    def result_end(self):
        return self.result_start + 8 * self.result_words


@dataclass
class ResultAttempt:
    start_cycle: int
    bursts: list = field(default_factory=list)
    words: set = field(default_factory=set)


class OrderingMonitor:
    """Write order per job: result record, its OKAY response, then the status word, in ring order."""

    def __init__(self, raise_on_error=True):
        self.raise_on_error = raise_on_error
        self.errors = []
        self.jobs = []
        self.last_result = -1
        self.status_ok = []

    def _fail(self, cycle, message):
        text = f"cycle {cycle}: {message}"
        self.errors.append(text)
        if self.raise_on_error:
            raise Axi4ProtocolError(text)

    def add(self, window):
        self.jobs.append(window)

    def restart(self, sequence):
        """After a halt the engine replays from the halted job, so ring order restarts there."""
        self.last_result = min(self.last_result, sequence)

    def forget(self):
        """A reset discards every job in flight."""
        self.jobs = [job for job in self.jobs if job.status_ok_cycle is not None]
        self.last_result = -1
        self.status_ok = []

    def _find(self, burst):
        for job in reversed(self.jobs):
            if burst.overlaps(job.status_address, job.status_address + 8):
                return job, "status"
            if burst.overlaps(job.result_start, job.result_start + job.result_window):
                return job, "result"
        return None, None

    def _find_read(self, burst):
        for job in reversed(self.jobs):
            if burst.ident == DESCRIPTOR_ID and burst.overlaps(job.descriptor_address, job.descriptor_address + 32):
                return job
            if burst.ident == LLR_ID and burst.overlaps(job.llr_start, job.llr_end):
                return job
        return None

    def read_done(self, burst):
        job = self._find_read(burst)
        cycle = burst.done_cycle
        if job is None:
            self._fail(cycle, f"{burst} reads no pending descriptor or LLR span")
            return
        if burst.ident == DESCRIPTOR_ID:
            if burst.address < job.descriptor_address or burst.end > job.descriptor_address + 32:
                self._fail(cycle, f"{burst} reaches past descriptor {job.ring_index}")
            if job.status_ok_cycle is not None:
                self._fail(cycle, f"{burst} fetches ring index {job.ring_index}, which is already done")
            job.fetch_cycles.append(burst.accept_cycle)
        else:
            if not job.fetch_cycles:
                self._fail(cycle, f"{burst} reads LLRs of ring index {job.ring_index} before its descriptor")
            if burst.address < job.llr_start or burst.end > job.llr_end:
                self._fail(cycle, f"{burst} reaches past the LLR span {job.llr_start:#x}..{job.llr_end:#x} "
                                  f"of ring index {job.ring_index}")
            job.llr_last_cycles.append(burst.last_data_cycle)

    def write_committed(self, burst):
        job, kind = self._find(burst)
        cycle = burst.last_data_cycle
        if job is None:
            self._fail(cycle, f"{burst} writes outside every result record and status word")
            return
        if kind == "status":
            if burst.address != job.status_address or burst.beats != 1:
                self._fail(cycle, f"{burst}: status word of ring index {job.ring_index} is one beat at "
                                  f"{job.status_address:#010x}")
            self._check_status_order(job, burst)
            job.status_writes.append(burst)
            return

        if burst.address < job.result_start or burst.end > job.result_end:
            self._fail(cycle, f"{burst}: result record of ring index {job.ring_index} is {job.result_words} "
                              f"word(s) at {job.result_start:#010x}")
        if burst.address == job.result_start or not job.attempts:
            job.attempts.append(ResultAttempt(start_cycle=burst.first_activity))
            if job.sequence < self.last_result:
                self._fail(cycle, f"result of ring index {job.ring_index} written after a later job's result")
            self.last_result = job.sequence
        job.attempts[-1].bursts.append(burst)

    def _check_status_order(self, job, burst):
        cycle = burst.first_activity
        if not job.attempts:
            self._fail(cycle, f"status of ring index {job.ring_index} written with no result record")
            return
        for result in job.attempts[-1].bursts:
            if result.done_cycle is None or result.done_cycle >= cycle:
                self._fail(cycle, f"status of ring index {job.ring_index} issued before the response to "
                                  f"result write {result}")
                return
            if result.response not in (OKAY, EXOKAY):
                self._fail(cycle, f"status of ring index {job.ring_index} issued after result write {result} "
                                  f"was answered {RESPONSE_NAMES[result.response]}")
                return
        previous = [other for other in self.jobs if other.sequence < job.sequence and other.status_ok_cycle is None]
        if previous:
            self._fail(cycle, f"status of ring index {job.ring_index} written before that of ring index "
                              f"{previous[0].ring_index}")

    def write_done(self, burst):
        job, kind = self._find(burst)
        if kind == "status" and burst.response in (OKAY, EXOKAY):
            if job.status_ok_cycle is not None:
                self._fail(burst.done_cycle, f"second status word for ring index {job.ring_index}")
            job.status_ok_cycle = burst.done_cycle
            self.status_ok.append((burst.done_cycle, job.sequence))

    def status_responses_before(self, cycle):
        return sum(1 for done, _ in self.status_ok if done < cycle)

    def consumer_seen(self, consumed, cycle):
        """Jobs counted by CONS_IDX since reset, at a read answered in cycle, must each have an OKAY status."""
        acknowledged = self.status_responses_before(cycle)
        if consumed > acknowledged:
            self._fail(cycle, f"CONS_IDX counts {consumed} job(s) done but only {acknowledged} status "
                              "write(s) were answered OKAY")
