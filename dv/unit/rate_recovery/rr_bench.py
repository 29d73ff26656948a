"""LLR buffer, fetch and decoder models around lmt_rate_recovery, shared by the unit testbenches that drive it."""

import math
from collections import deque

import numpy as np

from cocotb.triggers import ClockCycles, FallingEdge, Timer

import lmt_structs as fields
from ul_layout import triangle_layout
from lmt_model import construct, encode, ratemat, tables

LANES = 8
WIDE_LANES = 16
BANKS = 8
BUF_SIZE = 8192
# a channel write presented in cycle t is visible from cycle t + 2
WRITE_LATENCY = 2
LLR_MAX = 127
N_MAX = 1024
CH_ROW = 64
WIDE_N_MIN = 512
MODE_NAMES = {
    fields.RM_REPEAT: construct.REPETITION,
    fields.RM_PUNCTURE: construct.PUNCTURING,
    fields.RM_SHORTEN: construct.SHORTENING,
}

BANK_DEPTH_UL = 1152
ALL_LOADED = (1 << 14) - 1


def recover_ilv(n_size, mode, jmap, received):
    """Rate recovery of an interleaved job, repetitions combined from the last copy to the first."""
    e_size = len(received)
    e_seq = np.empty(e_size, dtype=np.int64)
    e_seq[encode.coded_bit_interleaver(e_size)] = np.clip(received, -31, 31)
    d = np.zeros(n_size, dtype=np.int64)
    if mode == fields.RM_REPEAT:
        seen = np.zeros(n_size, dtype=bool)
        for index in range(e_size - 1, -1, -1):
            target = jmap[index % n_size]
            if seen[target]:
                d[target] = max(-LLR_MAX, min(LLR_MAX, d[target] + e_seq[index]))
            else:
                d[target] = e_seq[index]
                seen[target] = True
    elif mode == fields.RM_PUNCTURE:
        d[jmap[n_size - e_size:]] = e_seq
    else:
        d[jmap[:e_size]] = e_seq
        d[jmap[e_size:]] = LLR_MAX
    return d


class Job:
    """One prep token and the channel LLRs the model expects from it."""

    def __init__(self, seq, n_log, e_size, mode, base, buffer, share=None, ilv=False):
        self.seq = seq
        self.n_log = n_log
        self.n_size = 1 << n_log
        self.e_size = e_size
        self.mode = mode
        self.base = base
        self.ilv = ilv
        self.share = share is not None
        # wide gather cycles, port A reads and the wide cases they met
        self.gather_cycles = 0
        self.wide_cycles = 0
        self.port_a_reads = 0
        self.covered = set()
        self.last_row = None
        if share is not None:
            self.expected = share.expected
        elif ilv:
            # the job's LLRs f come from the buffer array and sit in the triangle layout at base 0
            self.received = buffer[base : base + e_size].copy()
            self.places, self.words = triangle_layout(e_size)
            self.expected = recover_ilv(self.n_size, mode, tables.subblock_map(self.n_size), self.received)
        else:
            code = construct.Code(link="ul", k_size=0, e_size=e_size, crc_length=0)
            code.n_size = self.n_size
            code.mode = MODE_NAMES[mode]
            code.jmap = tables.subblock_map(self.n_size)
            self.expected = ratemat.recover(code, buffer[base : base + e_size])[0].astype(int)
        self.prep = {
            "job": {
                "id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": seq % 1024,
                "e": e_size, "llr_base": 0 if ilv else base, "rnti": (seq * 7919) % 65536,
                "share_llr": int(self.share), "bit_ilv": int(ilv),
            },
            "code": {"n_log2": n_log, "mode": mode, "fill": abs(self.n_size - e_size) % 2048},
            "tbl_half": seq % 2,
            "msg_half": (seq // 2) % 2,
        }

    @property
    def ideal_cycles(self):
        return 1 if self.share else math.ceil(max(self.e_size, self.n_size) / LANES)

    def need(self, bank, address):
        """Received LLRs that must be loaded before this buffer entry is read, None outside the job's layout."""
        if self.ilv:
            index = self.entry_index.get((bank, address))
            return None if index is None else index + 1
        return address * BANKS + bank - self.base + 1

    def load_layout(self):
        self.entries = {}
        self.entry_index = {}
        for index, place in enumerate(self.places):
            assert place not in self.entries, f"E={self.e_size}: two LLRs at bank {place[0]} address {place[1]}"
            assert place[1] < BANK_DEPTH_UL, f"E={self.e_size}: address {place[1]} past the bank"
            self.entries[place] = int(self.received[index])
            self.entry_index[place] = index


def mode_for(n_size, e_size, rng):
    if e_size >= n_size:
        return fields.RM_REPEAT
    return rng.choice([fields.RM_PUNCTURE, fields.RM_SHORTEN])


class Bench:
    def __init__(self, dut, rng, ready_rate=1.0, release_delay=(0, 0), load_rate=None):
        self.dut = dut
        self.rng = rng
        # GATHER_WIDE builds have a sixteen-lane channel write port
        self.ch_lanes = len(dut.rr_ch_wr_en)
        self.wide = self.ch_lanes == WIDE_LANES
        self.load_rate = load_rate
        self.loaded = ALL_LOADED
        self.reading = deque()
        self.max_address = [0] * BANKS
        self.ready_rate = ready_rate
        self.release_delay = release_delay
        self.buffer = np.array([rng.randint(-32, 31) for _ in range(BUF_SIZE)], dtype=np.int64)
        # saturated stretches with equal magnitudes
        self.buffer[1024:2048] = [rng.choice([-31, 31]) for _ in range(1024)]
        self.buffer[2048:2560] = 31
        self.buffer[2560:3072] = -32
        self.channel = np.zeros((2, N_MAX), dtype=np.int64)
        self.written = np.zeros((2, N_MAX), dtype=bool)
        self.in_flight = deque()
        self.pending = deque()
        self.sent = deque()
        self.accepted = []
        self.releases = deque()
        self.done_ids = []
        self.read_request = None
        self.cycle = 0
        self.accept_cycle = {}
        self.prep_cycle = {}
        self.loaded_cycle = {}
        self.errors = []

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctor_rr_prep_valid.value = 0
        dut.ctor_rr_prep.value = 0
        dut.buf_rr_rd_llr.value = 0
        dut.buf_rr_rd_a_llr.value = 0
        dut.fe_rr_llr_loaded.value = ALL_LOADED
        dut.seq_rr_prep_ready.value = 0
        dut.seq_rr_ch_release.value = 0
        dut.seq_rr_ch_release_half.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    def queue(self, job):
        self.pending.append(job)

    @staticmethod
    def read_word(job, enables, addresses, buffer):
        word = 0
        for bank in range(BANKS):
            if enables >> bank & 1:
                if job.ilv:
                    place = (bank, addresses[bank])
                    assert place in job.entries, f"job {job.seq}: read of an empty entry {place}"
                    value = job.entries[place]
                else:
                    position = addresses[bank] * BANKS + bank
                    assert position < BUF_SIZE, f"bank {bank} read past the buffer"
                    value = int(buffer[position])
                word |= (value & 0x3F) << (6 * bank)
        return word

    def fetch_writing(self):
        """The fetch may write a beat in any cycle before the reading job's count reaches E."""
        return self.load_rate is not None and bool(self.reading) and self.loaded < self.reading[0].e_size

    def drive_buffer(self):
        """Port B reads for lanes 0 to 7 and port A reads for lanes 8 to 15, both with one cycle of latency.
        Port A shares its address with the fetch's writes, so a read there in a write cycle is refused."""
        dut = self.dut
        words = [0, 0]
        if self.read_request is not None:
            job, requests = self.read_request
            words = [self.read_word(job, enables, addresses, self.buffer) for enables, addresses in requests]
        dut.buf_rr_rd_llr.value = words[0]
        dut.buf_rr_rd_a_llr.value = words[1]
        requests = [(int(dut.rr_buf_rd_en.value), fields.lanes(int(dut.rr_buf_rd_addr.value), BANKS, 11)),
                    (int(dut.rr_buf_rd_a_en.value), fields.lanes(int(dut.rr_buf_rd_a_addr.value), BANKS, 11))]
        self.read_request = None
        if not requests[0][0] and not requests[1][0]:
            return
        assert self.reading, f"cycle {self.cycle}: buffer read with no job in flight"
        job = self.reading[0]
        for port, (enables, addresses) in zip("BA", requests):
            for bank in range(BANKS):
                if enables >> bank & 1:
                    self.max_address[bank] = max(self.max_address[bank], addresses[bank])
                    need = job.need(bank, addresses[bank])
                    if need is None:
                        self.errors.append(f"cycle {self.cycle}: job {job.seq} read bank {bank} address "
                                           f"{addresses[bank]} port {port} outside its layout")
                    elif need > self.loaded:
                        self.errors.append(f"cycle {self.cycle}: job {job.seq} read bank {bank} address "
                                           f"{addresses[bank]} port {port} before it was loaded ({self.loaded})")
        if requests[1][0]:
            job.port_a_reads += 1
            if not self.wide:
                self.errors.append(f"cycle {self.cycle}: port A read without GATHER_WIDE")
            if self.fetch_writing():
                self.errors.append(f"cycle {self.cycle}: job {job.seq} read port A while the fetch may write "
                                   f"({self.loaded} of {job.e_size} loaded)")
            if job.n_size < WIDE_N_MIN:
                self.errors.append(f"cycle {self.cycle}: job {job.seq} read port A at N = {job.n_size}")
            if requests[0][0] != (1 << BANKS) - 1:
                self.errors.append(f"cycle {self.cycle}: port A read without all eight port B reads")
        if job.ilv and self.wide:
            self.watch_gather(job)
        self.read_request = (job, requests)

    def watch_gather(self, job):
        """Notes where the wide gather of an interleaved job starts and where it is cut at the first copies."""
        dut = self.dut
        if not int(dut.walk_go.value) or not int(dut.walk_gather_q.value):
            return
        row = int(dut.gather_row_q.value)
        job.gather_cycles += 1
        if int(dut.gather_wide.value):
            if job.wide_cycles == 0 and job.last_row == row:
                job.covered.add("mid_row")
            job.wide_cycles += 1
            column, count = int(dut.gather_col_q.value), int(dut.gather_count.value)
            if count < min(column + 1, WIDE_LANES):
                job.covered.add("cut")
        job.last_row = row

    def drive_loaded(self):
        """Plays the fetch: the current job's LLRs arrive a beat at a time after its predecessor is read."""
        if self.load_rate is None:
            return
        if self.reading and self.loaded < self.reading[0].e_size and self.rng.random() < self.load_rate:
            self.loaded += BANKS
            if self.loaded >= self.reading[0].e_size:
                self.loaded_cycle[self.reading[0].seq] = self.cycle
        self.dut.fe_rr_llr_loaded.value = self.loaded

    async def watch_writes(self):
        """Samples the write port late in every cycle, after the buffer data has settled,
        because the port follows the buffer read data combinationally."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await Timer(3, unit="ns")
            enables = int(dut.rr_ch_wr_en.value)
            if not enables:
                self.in_flight.append(None)
                continue
            addresses = fields.lanes(int(dut.rr_ch_wr_addr.value), self.ch_lanes, 10)
            used = [addresses[lane] for lane in range(self.ch_lanes) if enables >> lane & 1]
            if len(set(used)) != len(used):
                self.errors.append(f"cycle {self.cycle}: two lanes write one position")
            if len(set(address // CH_ROW for address in used)) > 2:
                self.errors.append(f"cycle {self.cycle}: one write into more than two channel memory rows")
            self.in_flight.append((enables, int(dut.rr_ch_wr_half.value), int(dut.rr_ch_wr_acc.value), addresses,
                                   fields.lanes(int(dut.rr_ch_wr_llr.value), self.ch_lanes, 8, signed=True)))

    def apply_writes(self):
        """Stores the writes sampled WRITE_LATENCY or more cycles ago, as the memory
        shows them to a read in this cycle."""
        while len(self.in_flight) > WRITE_LATENCY - 1:
            self.store(self.in_flight.popleft())

    def store(self, write):
        if write is None:
            return
        enables, half, accumulate, addresses, values = write
        for lane in range(self.ch_lanes):
            if not enables >> lane & 1:
                continue
            address = addresses[lane]
            if accumulate:
                total = self.channel[half, address] + values[lane]
                self.channel[half, address] = max(-LLR_MAX, min(LLR_MAX, total))
            else:
                self.channel[half, address] = values[lane]
            self.written[half, address] = True

    def check_half(self, job, half, when):
        got = self.channel[half, : job.n_size]
        if not np.array_equal(got, job.expected):
            wrong = np.nonzero(got != job.expected)[0]
            self.errors.append(
                f"job {job.seq} (N={job.n_size} E={job.e_size} mode={job.mode} base={job.base} "
                f"share={job.share}) {when}: {len(wrong)} positions differ, first {wrong[:4]} "
                f"got {got[wrong[:4]]} expected {job.expected[wrong[:4]]}"
            )

    def drive_prep(self):
        # Inputs driven at a falling edge and outputs read there meet at the
        # next rising edge, so a transfer seen here completes at that edge.
        dut = self.dut
        if self.pending:
            dut.ctor_rr_prep_valid.value = 1
            dut.ctor_rr_prep.value = fields.pack(fields.PREP, self.pending[0].prep)
            if int(dut.rr_ctor_prep_ready.value):
                job = self.pending.popleft()
                self.sent.append(job)
                if job.ilv:
                    job.load_layout()
                if not job.share:
                    if not self.reading and self.load_rate is not None:
                        self.loaded = 0
                    self.reading.append(job)
                self.accept_cycle[job.seq] = self.cycle
        else:
            dut.ctor_rr_prep_valid.value = 0

    def consume_prep(self):
        dut = self.dut
        ready = int(self.rng.random() < self.ready_rate)
        dut.seq_rr_prep_ready.value = ready
        if int(dut.rr_seq_prep_valid.value) and ready:
            prep = fields.unpack(fields.PREP, int(dut.rr_seq_prep.value))
            if not self.sent:
                self.errors.append(f"cycle {self.cycle}: prep out with no job in flight")
                return
            job = self.sent.popleft()
            self.prep_cycle[job.seq] = self.cycle
            expected = dict(job.prep, ch_half=prep["ch_half"])
            if prep != fields.unpack(fields.PREP, fields.pack(fields.PREP, expected)):
                self.errors.append(f"job {job.seq}: prep token changed on the way")
            if job.share and self.accepted and prep["ch_half"] != self.accepted[-1][1]:
                self.errors.append(f"job {job.seq}: shared job got another half")
            if job.seq % 16 not in self.done_ids[-16:]:
                self.errors.append(f"job {job.seq}: prep out before its LLR span was read")
            self.check_half(job, prep["ch_half"], "at hand-over")
            self.accepted.append((job, prep["ch_half"]))
            delay = self.rng.randint(*self.release_delay)
            self.releases.append([delay, job, prep["ch_half"]])

    def release(self):
        dut = self.dut
        dut.seq_rr_ch_release.value = 0
        if self.releases:
            entry = self.releases[0]
            if entry[0] > 0:
                entry[0] -= 1
                return
            self.releases.popleft()
            _, job, half = entry
            self.check_half(job, half, "at release")
            dut.seq_rr_ch_release.value = 1
            dut.seq_rr_ch_release_half.value = half

    def watch_done(self):
        if int(self.dut.rr_fe_llr_done.value):
            self.done_ids.append(int(self.dut.rr_fe_llr_done_id.value))
            if self.reading and self.reading[0].seq % 16 == self.done_ids[-1]:
                self.reading.popleft()
                if self.load_rate is not None:
                    self.loaded = 0

    async def tick(self):
        """One cycle of the neighbours, driven from the falling edge."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        # the loaded count feeds the read enables, so it settles before they are sampled
        self.drive_loaded()
        await Timer(1, unit="ns")
        self.drive_buffer()
        self.apply_writes()
        self.watch_done()
        self.drive_prep()
        self.consume_prep()
        self.release()

    async def drain_tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive_buffer()
        self.apply_writes()
        self.release()

    async def run(self, max_cycles):
        dut = self.dut
        total = len(self.pending)
        while len(self.accepted) < total:
            await self.tick()
            assert self.cycle < max_cycles, f"only {len(self.accepted)} of {total} jobs after {self.cycle} cycles"
            assert not self.errors, "\n".join(self.errors[:8])
        # drain the releases so the halves are free for the next run
        while self.releases:
            await self.drain_tick()
        await FallingEdge(dut.clk)
        self.dut.seq_rr_ch_release.value = 0
        assert not self.errors, "\n".join(self.errors[:8])
        expected_done = [job.seq % 16 for job, _ in self.accepted]
        assert self.done_ids[-len(expected_done):] == expected_done, "LLR done pulses out of order"


def random_job(bench, seq, previous):
    rng = bench.rng
    if previous is not None and rng.random() < 0.1:
        return Job(seq, previous.n_log, previous.e_size, previous.mode, previous.base,
                   bench.buffer, share=previous)
    n_log = rng.randint(5, 10)
    n_size = 1 << n_log
    shape = rng.random()
    if shape < 0.3:
        e_size = n_size + rng.choice([-8, -3, -1, 0, 1, 7, 8])
    elif shape < 0.55:
        e_size = rng.randint(max(1, n_size // 2), n_size - 1)
    elif shape < 0.9:
        e_size = rng.randint(n_size, min(8 * n_size, BUF_SIZE))
    else:
        e_size = rng.randint(BUF_SIZE - 64, BUF_SIZE)
    e_size = max(1, min(e_size, BUF_SIZE))
    base = rng.randint(0, BUF_SIZE - e_size)
    return Job(seq, n_log, e_size, mode_for(n_size, e_size, rng), base, bench.buffer)
