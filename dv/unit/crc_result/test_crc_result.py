"""CRC unit and result writer testbench: decision, table, log and row models around both units."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "rate_recovery"))

import lmt_structs as fields  # noqa: E402
from lmt_model import channel, construct, crc, decoder, encode, job as model_job  # noqa: E402

L_MAX = 8
SLOT_ORDER = [0, 4, 2, 6, 1, 5, 3, 7]
LANES = 8
LEAF_MAX = 32
# the build's variant: lmt_ul has no interleaved CRC and N_MAX = 1,024, lmt_dl has it on every job
VARIANTS = {"ul": (0, 1024), "dl": (1, 512)}
CRC_ILV = int(os.environ.get("CRC_ILV", "0"))
N_MAX = int(os.environ.get("N_MAX", "1024"))
LINK = "dl" if CRC_ILV else "ul"
PM_MAX = 1023
RES_OK, RES_FAIL, RES_EARLY = 0, 1, 2

# Cycles from the final choice to the last beat of (K = 512, E = 1,060) at L = 8 with special
# leaves, as Lumut-SCL microarchitecture, Traceback and payload, gives them. The bench is
# deterministic, so we check the figure exactly.
FINAL_TO_LAST_BEAT = {("ul", 512, 1060, True): 51}
CRC_CODE = {6: 0, 11: 1, 24: 2}

DEC = [
    ("slot_valid", L_MAX), ("src_slot", 3 * L_MAX), ("bits", LEAF_MAX * L_MAX),
    ("info_mask", LEAF_MAX), ("first_info", 10), ("first_bit", 10), ("last", 1),
]
HDR = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("a_len", 10), ("status", 2),
    ("pm_gap", 10), ("cycles", 16), ("attempt", 4),
]


def join(values, size):
    return sum(int(value) << (size * index) for index, value in enumerate(values))


def frozen_words(rng, n_size, info_positions):
    """Frozen map words, 1 = frozen; at N = 32 the upper half of the word is not defined."""
    frozen = np.ones(max(64, n_size), dtype=np.uint8)
    frozen[np.asarray(info_positions, dtype=np.int64)] = 0
    frozen[n_size:] = [rng.randrange(2) for _ in range(len(frozen) - n_size)]
    return [join(frozen[64 * w : 64 * w + 64], 1) for w in range(len(frozen) // 64)]


class Job:
    """Decisions, tables, log and rows of one job, and the record the model expects."""

    def __init__(self, seq, rng, link, k_size, e_size, list_size, early_stop, flip, herd=False,
                 noise=0.15, synthetic=None, leaf_log=False):
        self.seq = seq
        synthetic = list_size > 1 if synthetic is None else synthetic
        # slots in use at each list size, in the order the path manager hands them out
        allowed = SLOT_ORDER[:list_size]
        code = construct.build(link, k_size, e_size)
        self.code = code
        length = code.crc_length
        self.length = length
        a_size = code.a_size
        rnti = rng.randrange(1 << 16) if link == "dl" else 0
        mask = construct.rnti_mask(rnti, length)
        self.early = link == "dl" and early_stop

        # columns with their single check bit
        self.columns = []
        for index, column in enumerate(code.columns):
            final = int(code.final_mask[index])
            assert final & (final - 1) == 0 or not self.early, "two checks on one column"
            check_bit = final.bit_length() - 1 if final else 0
            self.columns.append((int(column), int(final != 0 and final & (final - 1) == 0), check_bit))

        # transmitted codeword in decoding order
        payload = np.array([rng.randrange(2) for _ in range(a_size)], dtype=np.uint8)
        parity = crc.crc_bits(payload[None, :], length, prefix_ones=24 if link == "dl" else 0)[0]
        parity ^= crc.int_to_bits(mask, length)
        c_bits = np.concatenate([payload, parity])
        truth = c_bits[code.crc_order]

        self.decisions = []
        syndromes = [code.init_syndrome] * L_MAX
        valid = 1
        checked = 0
        self.abort_at = None
        self.aborted = False
        self.failed_survivors = 0
        self.late_abort = False
        self.path_bits = {}
        rows = np.array([[rng.randrange(2) for _ in range(N_MAX)] for _ in range(L_MAX)], dtype=np.uint8)
        first = 0
        while first < k_size and not self.aborted:
            if not synthetic:
                count = 1
            else:
                count = min(k_size - first, rng.choice([1, 1, 1, 3, 8, 9, 16, 17, 32]))
            positions = sorted(rng.sample(range(LEAF_MAX), count)) if count > 1 else [0]
            info_mask = sum(1 << p for p in positions)
            new_valid = valid
            if list_size > 1:
                grow = [s for s in allowed if not valid >> s & 1]
                for slot in grow[: rng.randint(0, len(grow))]:
                    new_valid |= 1 << slot
            parents = [s for s in range(L_MAX) if valid >> s & 1]
            src = [0] * L_MAX
            bits = [0] * L_MAX
            for slot in range(L_MAX):
                if not new_valid >> slot & 1:
                    src[slot] = rng.randrange(L_MAX)
                    bits[slot] = rng.getrandbits(LEAF_MAX)
                    continue
                src[slot] = slot if (valid >> slot & 1 and rng.random() < 0.5) else rng.choice(parents)
                if herd and (syndromes[0] ^ mask) & checked:
                    src[slot] = 0
                word = 0
                for offset, position in enumerate(positions):
                    bit = int(truth[first + offset])
                    if list_size > 1 and slot != 0 and rng.random() < noise:
                        bit ^= 1
                    if slot == 0 and flip == first + offset:
                        bit ^= 1
                    word |= bit << position
                word |= rng.getrandbits(LEAF_MAX) & ~info_mask
                bits[slot] = word
            # slot 0 keeps the transmitted path
            if list_size > 1:
                src[0] = 0
            # Paths copy their syndromes, and a path has failed once a checked bit
            # disagrees with the mask. The abort is judged only after a decision
            # that checks a bit, on every valid slot, and failed slots stay valid.
            current = [syndromes[src[slot]] for slot in range(L_MAX)]
            dec_check = False
            for lane in range(count):
                column, check, check_bit = self.columns[first + lane]
                for slot in range(L_MAX):
                    if bits[slot] >> positions[lane] & 1:
                        current[slot] ^= column
                if check:
                    checked |= 1 << check_bit
                    dec_check = True
            syndromes = current
            failed = sum(1 << slot for slot in range(L_MAX) if (current[slot] ^ mask) & checked)
            if self.early and (new_valid & ~failed) == 0 and not dec_check:
                self.late_abort = True
            if self.early and dec_check and (new_valid & ~failed) == 0:
                self.aborted = True
                self.abort_at = len(self.decisions)
            last = first + count == k_size
            self.decisions.append({
                "slot_valid": new_valid, "src_slot": join(src, 3), "bits": join(bits, LEAF_MAX),
                "info_mask": info_mask, "first_info": first,
                "first_bit": int(code.info_positions[first]), "last": int(last),
            })
            valid = new_valid
            first += count
        if self.early and not self.aborted:
            self.failed_survivors = bin(valid & failed).count("1")
        if not self.aborted and rng.random() < 0.3:
            # a last R0 leaf without information
            self.decisions[-1]["last"] = 0
            self.decisions.append({"slot_valid": valid, "src_slot": join(range(L_MAX), 3),
                                   "first_info": k_size, "first_bit": code.n_size - 1, "last": 1})

        # end of job: PMs, list order and the final choice
        live = [s for s in range(L_MAX) if valid >> s & 1]
        order = list(live)
        rng.shuffle(order)
        self.list_pos = [0] * L_MAX
        for position, slot in enumerate(order):
            self.list_pos[slot] = position
        self.pm = [rng.choice([0, 0, 5, 17, rng.randrange(PM_MAX + 1), PM_MAX]) for _ in range(L_MAX)]
        self.slot_valid = valid
        if list_size > 1 and not self.early:
            draw = rng.random()
            if draw < 0.7:
                mask = syndromes[rng.choice(live)]
            elif draw < 0.85:
                mask = rng.randrange(1 << length)
        self.mask = mask
        matches = [s for s in live if syndromes[s] == mask]
        if self.aborted:
            status, winner, gap = RES_EARLY, 0, 0
        elif not matches:
            status, winner, gap = RES_FAIL, order[0], 0
        else:
            winner = min(matches, key=lambda s: (self.pm[s], self.list_pos[s]))
            others = [self.pm[s] for s in live if s != winner]
            gap = PM_MAX if not others else max(0, min(others) - self.pm[winner])
            status = RES_OK
        self.winner = winner

        # slot log, rows and information positions
        halves = seq % 2
        self.tbl_half = halves
        self.msg_half = halves
        if leaf_log:
            # one entry per forking leaf of the real special-leaf schedule
            forking = [first for cls, first, _ in code.schedule("special") if cls != construct.R0]
            self.log = [(start, [0] * L_MAX if index == 0 else
                         [rng.randrange(L_MAX) for _ in range(L_MAX)])
                        for index, start in enumerate(forking)]
            self.info = code.info_positions
            self.map = [int(p) for p in code.payload_map]
        elif synthetic:
            # An entry owns its leaf's 32-bit block from its first bit up to the
            # next entry, and payload bits sit only on owned positions. Every path
            # comes from slot 0 at the first entry.
            starts = {0}
            while True:
                extra = rng.randint(1, min(code.n_size, 3 * k_size))
                starts |= set(rng.sample(range(code.n_size), min(extra, code.n_size)))
                ordered = sorted(starts)
                owned = []
                for index, start in enumerate(ordered):
                    end = ordered[index + 1] if index + 1 < len(ordered) else N_MAX
                    owned += range(start, min(end, (start // 32 + 1) * 32, code.n_size))
                if len(owned) >= k_size:
                    break
            self.log = [(start, [0] * L_MAX if index == 0 else
                         [rng.randrange(L_MAX) for _ in range(L_MAX)])
                        for index, start in enumerate(ordered)]
            # The information bits sit only on owned positions, and the model's CRC
            # order says which payload bit each rank carries.
            info = np.array(sorted(rng.sample(owned, k_size)), dtype=np.int64)
            inverse = np.empty(k_size, dtype=np.int64)
            inverse[code.crc_order] = np.arange(k_size)
            self.info = info
            self.map = [int(p) for p in info[inverse[:a_size]]]
        else:
            self.log = [(int(p), list(range(L_MAX))) for p in code.info_positions]
            self.info = code.info_positions
            self.map = [int(p) for p in code.payload_map]
            for index, position in enumerate(code.info_positions):
                rows[0, position] = self.decisions[index]["bits"] & 1 if index < len(self.decisions) else 0
        self.rows = rows
        self.frozen = frozen_words(rng, code.n_size, self.info)
        self.pay = [int(index) for index in code.crc_order]
        owner = np.full(N_MAX, -1)
        slot = winner
        end = N_MAX
        for start, parent in reversed(self.log):
            owner[start:end] = slot
            slot = parent[slot]
            end = start
        if status == RES_EARLY:
            payload_bits = [0] * a_size
        else:
            payload_bits = [int(rows[owner[p], p]) for p in self.map]
        beats = max(1, -(-a_size // 64))
        self.beats = [sum(bit << i for i, bit in enumerate(payload_bits[64 * b : 64 * b + 64]))
                      for b in range(beats)]

        self.prep = {
            "job": {"id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": k_size,
                    "e": e_size, "crc": CRC_CODE[length], "crc_ilv": int(link == "dl"),
                    "rnti": rnti, "early_stop": int(early_stop)},
            "code": {"n_log2": code.n_log, "crc_init": int(code.init_syndrome),
                     "crc_mask": int(self.mask), "a_len": a_size},
            "tbl_half": self.tbl_half, "msg_half": self.msg_half,
        }
        self.cycles = rng.randrange(1 << 16)
        self.hdr = {"id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": k_size,
                    "a_len": a_size, "status": status, "pm_gap": gap, "cycles": self.cycles, "attempt": 0}
        self.flip_count = 0


class ModelJob:
    """A job decoded by the model at L = 2, 4 or 8 with bit leaves: its fork steps become slot
    decisions through the path manager's slot rule, and the model's result is the expected record."""

    def __init__(self, seq, rng, link, k_size, e_size, list_size, early_stop, snr_db):
        self.seq = seq
        crc_length = 24 if link == "dl" else (11 if k_size - 11 >= 20 else 6)
        code = model_job.code_for(link, k_size, e_size, crc_length)
        self.code = code
        generator = np.random.default_rng(rng.randrange(1 << 30))
        rnti = rng.randrange(1, 1 << 16) if link == "dl" else 0
        payload = channel.random_payloads(generator, 1, code.a_size)
        if link == "dl":
            bits, _ = encode.dci_encode(payload, rnti, e_size)
        else:
            bits, _ = encode.uci_encode(payload, e_size, crc_length)
        llr = channel.quantize(channel.awgn_llr(generator, bits[0], snr_db))
        mask = construct.rnti_mask(rnti, crc_length)
        early = link == "dl" and early_stop
        result = model_job.run(link, k_size, e_size, crc_length, llr, list_size=list_size,
                               early_stop=early, mask=mask, leaves="bit", trace=True)
        decode = result.decode

        self.columns = []
        for index, column in enumerate(code.columns):
            final = int(code.final_mask[index])
            check_bit = final.bit_length() - 1 if final else 0
            self.columns.append((int(column), int(final != 0 and final & (final - 1) == 0), check_bit))

        # The first child of a parent in list order keeps its slot, the others take free
        # slots in the path manager's order.
        pos_slot = [0] * list_size
        slot_valid = 1
        self.decisions = []
        self.log = []
        self.rows = np.array([[rng.randrange(2) for _ in range(N_MAX)] for _ in range(L_MAX)],
                             dtype=np.uint8)
        self.aborted = result.status == decoder.EARLY_TERMINATED
        self.abort_at = None
        stop_bit = int(decode.stop_bit[0])
        rank = 0
        schedule = code.schedule("bit")
        for step in decode.trace:
            if step["fork"] is None:
                continue
            parent = step["parent"][0].tolist()
            valid = step["valid"][0].tolist()
            bit = step["bit"][0].tolist()
            keeper = {}
            for position in range(list_size):
                if valid[position] and parent[position] not in keeper:
                    keeper[parent[position]] = position
            new_slot = [None] * list_size
            for old, position in keeper.items():
                new_slot[position] = pos_slot[old]
            free = [slot for slot in SLOT_ORDER[:list_size] if slot not in new_slot]
            src = list(range(L_MAX))
            word = [rng.getrandbits(LEAF_MAX) for _ in range(L_MAX)]
            slot_valid = 0
            for position in range(list_size):
                if not valid[position]:
                    continue
                if new_slot[position] is None:
                    new_slot[position] = free.pop(0)
                slot = new_slot[position]
                src[slot] = pos_slot[parent[position]]
                word[slot] = (word[slot] & ~1) | int(bit[position])
                slot_valid |= 1 << slot
                self.rows[slot, step["first"]] = bit[position]
            pos_slot = [slot if slot is not None else 0 for slot in new_slot]
            first = step["first"]
            self.decisions.append({
                "slot_valid": slot_valid, "src_slot": join(src, 3), "bits": join(word, LEAF_MAX),
                "info_mask": 1, "first_info": rank, "first_bit": first,
                "last": int(first == schedule[-1][1]),
            })
            self.log.append((first, src))
            rank += 1
            if self.aborted and first == stop_bit:
                self.abort_at = len(self.decisions) - 1
                break
        if not self.aborted and schedule[-1][0] == construct.R0:
            self.decisions.append({"slot_valid": slot_valid, "src_slot": join(range(L_MAX), 3),
                                   "first_info": k_size, "first_bit": schedule[-1][1], "last": 1})

        # end of job by slot
        self.pm = [0] * L_MAX
        self.list_pos = [0] * L_MAX
        self.slot_valid = 0
        for position in range(list_size):
            if decode.valid[0][position]:
                slot = pos_slot[position]
                self.pm[slot] = int(decode.pm[0][position])
                self.list_pos[slot] = position
                self.slot_valid |= 1 << slot
        self.frozen = frozen_words(rng, code.n_size, code.info_positions)
        self.pay = [int(index) for index in code.crc_order]
        a_size = code.a_size
        payload_bits = [int(b) for b in result.payload]
        beats = max(1, -(-a_size // 64))
        self.beats = [sum(b << i for i, b in enumerate(payload_bits[64 * n : 64 * n + 64]))
                      for n in range(beats)]
        self.tbl_half = self.msg_half = seq % 2
        self.prep = {
            "job": {"id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": k_size,
                    "e": e_size, "crc": CRC_CODE[crc_length], "crc_ilv": int(link == "dl"),
                    "rnti": rnti, "early_stop": int(early_stop)},
            "code": {"n_log2": code.n_log, "crc_init": int(code.init_syndrome),
                     "crc_mask": int(mask), "a_len": a_size},
            "tbl_half": self.tbl_half, "msg_half": self.msg_half,
        }
        self.cycles = rng.randrange(1 << 16)
        self.hdr = {"id": seq % 16, "tag": seq % 256, "cand": seq % 64, "k": k_size,
                    "a_len": a_size, "status": result.status, "pm_gap": result.pm_gap,
                    "cycles": self.cycles, "attempt": 0}
        self.flip_count = 0


def set_retries(job, flips, flip_count):
    """Gives a job its flips and the PM unit's candidate count. Every attempt of the bench repeats
    the same decisions, so a failing job fails each attempt and ends after min(flips, count) retries."""
    job.prep["job"]["flips"] = flips
    job.flip_count = flip_count
    job.hdr["attempt"] = min(flips, flip_count) if job.hdr["status"] != RES_OK else 0


class Bench:
    def __init__(self, dut, rng, jobs, ready_rate, dec_rate, serial=False):
        self.dut = dut
        self.serial = serial
        self.started = 0
        self.rng = rng
        self.jobs = deque(jobs)
        self.ready_rate = ready_rate
        self.dec_rate = dec_rate
        self.tables = [None, None]
        self.msg = [None, None]
        self.busy = [False, False]
        self.col_req = self.frz_req = self.pay_req = self.log_req = self.row_req = None
        # users of the downlink column table, oldest first, and the K it holds
        self.cols_users = deque()
        self.cols_k = None
        self.expect_aborts = deque()
        self.accept_cycle = {}
        self.expect_records = deque()
        self.beats = []
        self.records = 0
        self.errors = []
        self.cycle = 0
        self.current = None
        self.phase = "next"
        self.dec_index = 0
        self.wait = 0
        self.tail = 0
        self.end_cycle = {}
        self.dec_hold = False
        self.res_ready = False
        self.final_cycles = deque()
        # attempt of the current job, and the verdicts still to come: job, end cycle, retry
        self.attempt = 0
        self.expect_verdicts = deque()
        self.verdicts = {"retry": 0, "retry_early": 0, "final": 0}

    @staticmethod
    def table_column(job, index):
        if job is None or index >= len(job.columns):
            return 0
        column, check, check_bit = job.columns[index]
        return column << 6 | check << 5 | check_bit

    def respond(self):
        dut = self.dut
        # columns of the job in the CRC unit, by rank
        word = 0
        if self.col_req is not None:
            job, addr = self.col_req
            word = join([self.table_column(job, addr + lane) for lane in range(LANES)], 30)
        dut.cols_crc_col.value = word
        # Frozen-map words of the half, and payload indices of the table's oldest
        # user. A released half or table reads as noise, and so do lanes past K.
        word = self.rng.getrandbits(64)
        if self.frz_req is not None:
            half, addr = self.frz_req
            job = self.tables[half]
            if job is not None and addr < len(job.frozen):
                word = job.frozen[addr]
        dut.ctor_rw_frz_data.value = word
        word = self.rng.getrandbits(8 * LANES)
        if self.pay_req is not None:
            job = self.cols_users[0] if self.cols_users else None
            if job is not None:
                addr = self.pay_req
                word = join([job.pay[addr + lane] if addr + lane < len(job.pay)
                             else self.rng.randrange(256) for lane in range(LANES)], 8)
        dut.cols_rw_pay.value = word
        word = 0
        if self.log_req is not None:
            half, addr = self.log_req
            job = self.msg[half]
            for index in (2 * addr, 2 * addr + 1):
                if job is not None and index < len(job.log):
                    start, parent = job.log[index]
                    entry = start << 24 | join(parent, 3)
                else:
                    entry = self.rng.getrandbits(34)
                word |= entry << (34 * (index % 2))
        dut.psum_rw_log.value = word
        half = int(dut.rw_psum_log_half.value)
        dut.psum_rw_log_count.value = len(self.msg[half].log) if self.msg[half] else 0
        word = 0
        if self.row_req is not None:
            half, slots, blocks = self.row_req
            job = self.msg[half]
            if job is not None:
                word = join([join(job.rows[slots[r], 32 * blocks[r] : 32 * blocks[r] + 32], 1)
                             for r in range(2)], 32)
            else:
                word = self.rng.getrandbits(64)
        dut.psum_rw_blk_bits.value = word

    def sample_requests(self):
        dut = self.dut
        self.col_req = ((self.current, int(dut.crc_cols_rd_addr.value))
                        if int(dut.crc_cols_rd_en.value) else None)
        self.frz_req = ((int(dut.rw_ctor_frz_half.value), int(dut.rw_ctor_frz_addr.value))
                        if int(dut.rw_ctor_frz_rd_en.value) else None)
        self.pay_req = int(dut.rw_cols_pay_addr.value) if int(dut.rw_cols_pay_rd_en.value) else None
        if self.pay_req is not None and not self.cols_users:
            self.errors.append(f"cycle {self.cycle}: payload indices read with no table user")
        self.log_req = ((int(dut.rw_psum_log_half.value), int(dut.rw_psum_log_addr.value))
                        if int(dut.rw_psum_log_rd_en.value) else None)
        if int(dut.rw_psum_blk_rd_en.value):
            self.row_req = (int(dut.rw_psum_blk_half.value),
                            fields.lanes(int(dut.rw_psum_blk_slot.value), 2, 3),
                            fields.lanes(int(dut.rw_psum_blk_index.value), 2, 5))
        else:
            self.row_req = None

    def releases(self):
        dut = self.dut
        # a released half is scribbled over at once, so a late read shows up
        if int(dut.rw_ctor_tbl_release.value):
            half = int(dut.rw_ctor_tbl_release_half.value)
            if self.tables[half] is None:
                self.errors.append(f"cycle {self.cycle}: table half {half} released twice")
            self.tables[half] = None
        if int(dut.rw_psum_msg_release.value):
            half = int(dut.rw_psum_msg_release_half.value)
            if self.msg[half] is None:
                self.errors.append(f"cycle {self.cycle}: message half {half} released twice")
            self.msg[half] = None
        if int(dut.rw_cols_release.value):
            if not self.cols_users:
                self.errors.append(f"cycle {self.cycle}: column table released with no user")
            else:
                self.cols_users.popleft()

    def drive_sequencer(self):
        dut = self.dut
        dut.seq_crc_start.value = 0
        dut.seq_crc_end.value = 0
        dut.pm_crc_dec_valid.value = 0
        if self.phase == "verdict":
            return
        if self.phase == "retry":
            self.wait -= 1
            if self.wait > 0:
                return
            job = self.current
            self.attempt += 1
            # the attempt takes the same decisions again
            self.accept_cycle = {key: cycle for key, cycle in self.accept_cycle.items() if key[0] != job.seq}
            if job.aborted:
                self.expect_aborts.append(job)
            dut.seq_crc_start.value = 1
            dut.seq_crc_prep.value = fields.pack(fields.PREP, job.prep)
            dut.seq_dp_attempt.value = self.attempt
            self.phase = "decs"
            self.dec_index = 0
            return
        if self.phase == "next":
            if not self.jobs:
                return
            job = self.jobs[0]
            if self.tables[job.tbl_half] is not None or self.msg[job.msg_half] is not None:
                return
            if self.serial and self.records < self.started:
                return
            # The column table is rebuilt for another K only once every user has released it.
            if CRC_ILV and self.cols_users and self.cols_k != job.code.k_size:
                return
            self.started += 1
            self.jobs.popleft()
            self.current = job
            self.tables[job.tbl_half] = job
            self.msg[job.msg_half] = job
            if CRC_ILV:
                self.cols_users.append(job)
                self.cols_k = job.code.k_size
            if job.aborted:
                self.expect_aborts.append(job)
            self.expect_records.append(job)
            self.attempt = 0
            dut.seq_crc_start.value = 1
            dut.seq_crc_prep.value = fields.pack(fields.PREP, job.prep)
            dut.seq_dp_attempt.value = 0
            dut.pm_crc_flip_count.value = job.flip_count
            self.phase = "decs"
            self.dec_index = 0
            self.tail = 2 if job.aborted else 0
        elif self.phase == "decs":
            job = self.current
            if self.dec_index >= len(job.decisions) + self.tail:
                self.phase = "end"
                self.wait = self.rng.randint(1, 4)
                return
            if self.dec_hold or self.rng.random() < self.dec_rate:
                index = min(self.dec_index, len(job.decisions) - 1)
                dut.pm_crc_dec_valid.value = 1
                dut.pm_crc_dec.value = fields.pack(DEC, job.decisions[index])
                self.dec_hold = True
        elif self.phase == "end":
            self.wait -= 1
            if self.wait <= 0:
                job = self.current
                dut.seq_crc_end.value = 1
                self.end_cycle[job.seq] = self.cycle
                dut.seq_crc_cycles.value = job.cycles
                dut.pm_crc_slot_valid.value = job.slot_valid
                dut.pm_crc_pm.value = join(job.pm, 10)
                dut.pm_crc_list_pos.value = join(job.list_pos, 3)
                # A job with flips waits for its verdict, as the sequencer does, and the
                # verdict comes in the end cycle after an early termination and two
                # cycles later otherwise.
                retry = self.attempt < job.hdr["attempt"]
                self.expect_verdicts.append((job, self.cycle + (0 if job.aborted else 2), retry))
                self.phase = "verdict" if job.prep["job"].get("flips", 0) else "next"

    def sample_outputs(self):
        dut = self.dut
        if int(dut.crc_seq_verdict.value):
            retry = int(dut.crc_seq_retry.value)
            if not self.expect_verdicts:
                self.errors.append(f"cycle {self.cycle}: verdict with no attempt ended")
            else:
                job, cycle, expect_retry = self.expect_verdicts.popleft()
                if self.cycle != cycle or retry != expect_retry:
                    self.errors.append(f"cycle {self.cycle}: verdict of job {job.seq} attempt {self.attempt} with "
                                       f"retry {retry}, expected at cycle {cycle} with retry {int(expect_retry)}")
                if self.phase == "verdict" and job is self.current:
                    self.phase = "retry" if retry else "next"
                    # the sequencer starts a retry two cycles after the verdict, and the
                    # bench also tries one and three to meet the unit's end states
                    self.wait = self.rng.choice([1, 2, 2, 3])
                if retry:
                    self.verdicts["retry_early" if job.aborted else "retry"] += 1
                else:
                    self.verdicts["final"] += 1
        elif int(dut.crc_seq_retry.value):
            self.errors.append(f"cycle {self.cycle}: retry without a verdict")
        for job, cycle, _ in self.expect_verdicts:
            if self.cycle > cycle:
                self.errors.append(f"cycle {self.cycle}: no verdict for job {job.seq} at cycle {cycle}")
                break
        if int(dut.crc_rw_final_valid.value) and int(dut.rw_crc_final_ready.value):
            self.final_cycles.append(self.cycle)
        if self.phase == "decs" and self.dec_hold and int(dut.crc_pm_dec_ready.value):
            self.dec_hold = False
            self.accept_cycle[(self.current.seq, self.dec_index)] = self.cycle
            self.dec_index += 1
        # the abort comes two cycles after the aborting decision is taken
        if int(dut.crc_seq_abort.value):
            job = self.expect_aborts[0] if self.expect_aborts else None
            if job is None or job is not self.current:
                self.errors.append(f"cycle {self.cycle}: unexpected abort in job {self.current.seq}")
            else:
                self.expect_aborts.popleft()
                taken = self.accept_cycle.get((job.seq, job.abort_at))
                if taken is None or self.cycle != taken + 2:
                    self.errors.append(f"cycle {self.cycle}: abort of job {job.seq}, decision "
                                       f"{job.abort_at} taken at cycle {taken}")
        elif self.expect_aborts and self.expect_aborts[0] is self.current:
            taken = self.accept_cycle.get((self.current.seq, self.current.abort_at))
            if taken is not None and self.cycle > taken + 2:
                self.errors.append(f"cycle {self.cycle}: job {self.current.seq} not aborted "
                                   f"after decision {self.current.abort_at}")
        if int(dut.core_fe_res_valid.value) and self.res_ready:
            self.beats.append((int(dut.core_fe_res_hdr.value), int(dut.core_fe_res_data.value)))
            if int(dut.core_fe_res_last.value):
                self.check_record()

    def check_record(self):
        if not self.expect_records:
            self.errors.append(f"cycle {self.cycle}: record with no job")
            return
        job = self.expect_records.popleft()
        headers = {hdr for hdr, _ in self.beats}
        data = [word for _, word in self.beats]
        self.beats = []
        self.records += 1
        job.latency = self.cycle - self.end_cycle[job.seq]
        job.final_latency = self.cycle - self.final_cycles.popleft()
        if len(headers) != 1:
            self.errors.append(f"job {job.seq}: header changed within the record")
        hdr = fields.unpack(HDR, headers.pop())
        if hdr != job.hdr:
            self.errors.append(f"job {job.seq}: header {hdr}, expected {job.hdr}")
        if data != job.beats:
            self.errors.append(f"job {job.seq}: payload {[hex(w) for w in data]}, "
                               f"expected {[hex(w) for w in job.beats]}")

    async def run(self, total, max_cycles):
        dut = self.dut
        self.dec_hold = False
        while self.records < total:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.respond()
            self.drive_sequencer()
            self.res_ready = self.rng.random() < self.ready_rate
            dut.fe_core_res_ready.value = int(self.res_ready)
            await ReadOnly()
            self.sample_requests()
            self.sample_outputs()
            self.releases()
            assert self.cycle < max_cycles, f"{self.records} of {total} records after {self.cycle} cycles"
            assert not self.errors, "\n".join(self.errors[:6])
        assert not self.expect_aborts, f"{len(self.expect_aborts)} aborts never came"
        assert not self.expect_verdicts, f"{len(self.expect_verdicts)} verdicts never came"
        assert self.tables == [None, None] and self.msg == [None, None], "a half was never released"
        assert not self.cols_users, f"{len(self.cols_users)} column table users never released"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("seq_crc_start", "seq_crc_end", "pm_crc_dec_valid", "cols_crc_col",
                 "psum_rw_log", "psum_rw_log_count", "psum_rw_blk_bits", "ctor_rw_frz_data", "cols_rw_pay",
                 "fe_core_res_ready", "seq_crc_prep", "pm_crc_dec", "seq_crc_cycles",
                 "pm_crc_slot_valid", "pm_crc_pm", "pm_crc_list_pos", "seq_dp_attempt", "pm_crc_flip_count"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


def covered(jobs):
    """Statuses of the jobs; every one must come up, early termination only on the downlink."""
    statuses = [job.hdr["status"] for job in jobs]
    wanted = (RES_OK, RES_FAIL, RES_EARLY) if LINK == "dl" else (RES_OK, RES_FAIL)
    return statuses, all(statuses.count(s) for s in wanted)


@cocotb.test()
async def list_one_codes(dut):
    """L = 1 bit-leaf jobs on real codes: CRC pass, CRC fail, downlink early termination."""
    await start(dut)
    rng = random.Random(11)
    jobs = []
    for seq in range(40):
        if LINK == "dl":
            k_size, e_size = rng.choice([(64, 108), (64, 216), (64, 432), (100, 864), (164, 432)])
        else:
            k_size, e_size = rng.choice([(18, 32), (18, 64), (40, 200), (120, 1600), (370, 1600),
                                         (512, 1060)])
        flip = rng.randrange(k_size) if rng.random() < 0.4 else -1
        jobs.append(Job(seq, rng, LINK, k_size, e_size, 1, rng.random() < 0.6, flip))
    bench = Bench(dut, rng, jobs, ready_rate=0.7, dec_rate=0.8)
    await bench.run(len(jobs), 200_000)
    statuses, complete = covered(jobs)
    dut._log.info(f"statuses ok/fail/early: {statuses.count(0)}/{statuses.count(1)}/{statuses.count(2)}")
    assert complete, "a status was not covered"


@cocotb.test()
async def list_eight_synthetic(dut):
    """L = 8: multi-chunk decisions, slot copies, ties on PM, failed paths, traceback through moves."""
    await start(dut)
    rng = random.Random(12)
    jobs = []
    for seq in range(40):
        if LINK == "dl":
            k_size, e_size = rng.choice([(64, 432), (140, 864)])
        else:
            k_size, e_size = rng.choice([(18, 32), (40, 200), (120, 1600), (512, 1060)])
        # Slot 0 carries the transmitted path, unless a flip makes it fail too. In a
        # quiet herd job the other paths keep the transmitted bits and copy slot 0
        # once it has failed, so all of them can fail at a decision that checks no bit.
        flip = rng.randrange(k_size) if rng.random() < 0.5 else -1
        quiet = rng.random() < 0.3
        jobs.append(Job(seq, rng, LINK, k_size, e_size, 8, rng.random() < 0.5, flip,
                        herd=quiet, noise=0.0 if quiet else 0.15))
    if LINK == "dl":
        for seq in range(40, 50):
            k_size, e_size = rng.choice([(64, 432), (140, 864)])
            jobs.append(Job(seq, rng, "dl", k_size, e_size, 8, True, rng.randrange(k_size // 2),
                            herd=True, noise=0.0))
    bench = Bench(dut, rng, jobs, ready_rate=0.5, dec_rate=0.9)
    await bench.run(len(jobs), 400_000)
    statuses, complete = covered(jobs)
    dut._log.info(f"statuses ok/fail/early: {statuses.count(0)}/{statuses.count(1)}/{statuses.count(2)}")
    if LINK == "ul":
        assert complete, "a status was not covered"
        return
    kept = [job for job in jobs if job.failed_survivors]
    late = [job for job in jobs if job.late_abort]
    dut._log.info(f"early-stop jobs that end with failed valid paths: {len(kept)}, "
                  f"aborts after a decision without a check: {len(late)}")
    assert statuses.count(RES_EARLY) >= 2, "too few early terminations at L = 8"
    assert late, "no abort after a decision without a check"
    assert [job for job in kept if job.hdr["status"] == RES_OK], "no hit beside failed valid paths"


@cocotb.test()
async def list_sizes_synthetic(dut):
    """L = 1, 2 and 4: leaves of up to 32 bits, slot copies among the first L slots, failed marks,
    early termination, traceback through random parent maps."""
    await start(dut)
    rng = random.Random(14)
    jobs = []
    for seq in range(48):
        list_size = [1, 2, 4][seq % 3]
        if LINK == "dl":
            k_size, e_size = rng.choice([(64, 432), (140, 864), (40, 108)])
        else:
            k_size, e_size = rng.choice([(18, 32), (40, 200), (120, 1600), (512, 1060)])
        flip = rng.randrange(k_size) if rng.random() < 0.5 else -1
        quiet = rng.random() < 0.3
        jobs.append(Job(seq, rng, LINK, k_size, e_size, list_size, rng.random() < 0.5, flip,
                        herd=quiet, noise=0.0 if quiet else 0.15, synthetic=True))
    bench = Bench(dut, rng, jobs, ready_rate=0.6, dec_rate=0.85)
    await bench.run(len(jobs), 400_000)
    statuses, complete = covered(jobs)
    dut._log.info(f"statuses ok/fail/early: {statuses.count(0)}/{statuses.count(1)}/{statuses.count(2)}")
    assert complete, "a status was not covered"


@cocotb.test()
async def model_lists(dut):
    """L = 2, 4 and 8 against the model: its fork steps as slot decisions, its record as the result."""
    await start(dut)
    rng = random.Random(15)
    jobs = []
    for seq in range(36):
        list_size = [2, 4, 8][seq % 3]
        if LINK == "dl":
            k_size, e_size = rng.choice([(64, 108), (64, 216), (40, 108), (100, 432)])
        else:
            k_size, e_size = rng.choice([(18, 32), (40, 200), (120, 1600), (60, 120)])
        jobs.append(ModelJob(seq, rng, LINK, k_size, e_size, list_size, rng.random() < 0.6,
                             rng.choice([-2.0, 0.0, 1.0, 2.0, 4.0])))
    bench = Bench(dut, rng, jobs, ready_rate=0.7, dec_rate=0.9)
    await bench.run(len(jobs), 400_000)
    statuses, complete = covered(jobs)
    gaps = [job.hdr["pm_gap"] for job in jobs if job.hdr["status"] == RES_OK]
    dut._log.info(f"statuses ok/fail/early: {statuses.count(0)}/{statuses.count(1)}/{statuses.count(2)}, "
                  f"gaps of hits: {sorted(gaps)}")
    assert complete, "a status was not covered"
    assert any(gap < PM_MAX for gap in gaps), "no hit with a finite PM gap"


@cocotb.test()
async def retries(dut):
    """Jobs with flips: a failed or early-terminated attempt is retried while attempts and candidates
    last, with no final in between, and the record carries the last attempt. Jobs without flips and
    passing jobs go between them."""
    await start(dut)
    rng = random.Random(17)
    jobs = []
    for seq in range(48):
        if LINK == "dl":
            k_size, e_size = rng.choice([(64, 108), (64, 432), (100, 864), (40, 108)])
        else:
            k_size, e_size = rng.choice([(18, 32), (40, 200), (120, 1600), (512, 1060)])
        list_size = rng.choice([1, 2, 4, 8])
        flip = rng.randrange(k_size) if rng.random() < 0.7 else -1
        quiet = rng.random() < 0.3
        job = Job(seq, rng, LINK, k_size, e_size, list_size, rng.random() < 0.6, flip,
                  herd=quiet, noise=0.0 if quiet else 0.15, synthetic=list_size > 1)
        if seq % 6 != 5:
            set_retries(job, rng.choice([1, 2, 3, 8]), rng.choice([0, 1, 2, 5, 8]))
        jobs.append(job)
    bench = Bench(dut, rng, jobs, ready_rate=0.6, dec_rate=0.9)
    await bench.run(len(jobs), 800_000)
    attempts = [job.hdr["attempt"] for job in jobs]
    dut._log.info(f"verdicts {bench.verdicts}, last attempts {attempts}")
    assert bench.verdicts["retry"] and bench.verdicts["final"], "no retry after a CRC failure"
    assert any(job.hdr["status"] == RES_OK and job.prep["job"].get("flips") for job in jobs), "no pass with flips"
    assert any(job.hdr["status"] != RES_OK and job.prep["job"].get("flips") and not job.flip_count
               for job in jobs), "no failed job without candidates"
    if LINK == "dl":
        assert bench.verdicts["retry_early"], "no retry after early termination"


@cocotb.test()
async def back_to_back_cycles(dut):
    """Traceback and assembly time with an always-ready result queue."""
    await start(dut)
    rng = random.Random(13)
    if LINK == "dl":
        cases = [(164, 432, 8, False), (64, 108, 8, False), (164, 864, 1, False), (40, 108, 1, False),
                 (140, 864, 8, False), (164, 432, 8, True), (100, 432, 8, True), (64, 216, 8, True)]
    else:
        cases = [(512, 1060, 8, False), (120, 1600, 8, False), (512, 1060, 1, False),
                 (40, 200, 1, False), (370, 1600, 8, False), (512, 1060, 8, True),
                 (370, 1600, 8, True), (120, 1600, 8, True)]
    jobs = [Job(seq, rng, LINK, k_size, e_size, list_size, False, -1, leaf_log=leaf_log)
            for seq, (k_size, e_size, list_size, leaf_log) in enumerate(cases)]
    bench = Bench(dut, rng, jobs, ready_rate=1.0, dec_rate=1.0, serial=True)
    await bench.run(len(jobs), 100_000)
    for job in jobs:
        # two log entries a cycle, a chunk of eight payload bits a cycle, then the beats
        estimate = -(-len(job.log) // 2) + -(-job.code.a_size // 8) + len(job.beats)
        dut._log.info(f"K={job.code.k_size} A={job.code.a_size} log entries={len(job.log)}: "
                      f"{job.latency} cycles from the end of decode to the last beat, "
                      f"entries/2 + A/8 + beats = {estimate}")
        assert job.latency <= estimate + 12, "traceback and assembly slower than budgeted"


@cocotb.test()
async def final_to_last_beat(dut):
    """Cycles from the accepted final choice to the last beat, special-leaf and bit-leaf logs."""
    await start(dut)
    rng = random.Random(16)
    if LINK == "dl":
        cases = [(64, 108, True), (64, 216, True), (100, 432, True), (140, 864, True),
                 (164, 432, True), (164, 864, False)]
    else:
        cases = [(18, 32, True), (40, 200, True), (120, 1600, True), (370, 1600, True),
                 (512, 1060, True), (1023, 1100, True), (120, 1600, False), (512, 1060, False)]
    jobs = [Job(seq, rng, LINK, k_size, e_size, 8 if leaf_log else 1, False, -1, synthetic=False,
                leaf_log=leaf_log)
            for seq, (k_size, e_size, leaf_log) in enumerate(cases)]
    bench = Bench(dut, rng, jobs, ready_rate=1.0, dec_rate=1.0, serial=True)
    await bench.run(len(jobs), 100_000)
    errors = []
    for job, (k_size, e_size, leaf_log) in zip(jobs, cases):
        dut._log.info(f"{LINK} K={k_size} E={e_size} N={job.code.n_size} "
                      f"{'special' if leaf_log else 'bit'} log entries={len(job.log)}: "
                      f"{job.final_latency} cycles from final accept to last beat")
        documented = FINAL_TO_LAST_BEAT.get((LINK, k_size, e_size, leaf_log))
        if documented is not None and job.final_latency != documented:
            errors.append(f"K={k_size} E={e_size}: {job.final_latency} cycles from the final choice to the last "
                          f"beat, the microarchitecture gives {documented}")
    assert not errors, "\n".join(errors)


@pytest.mark.parametrize("variant", sorted(VARIANTS))
def test_crc_result(variant):
    from cocotb_tools.runner import get_results

    import build

    crc_ilv, n_max = VARIANTS[variant]
    sources = [
        ROOT / "rtl" / "lmt_pkg.sv",
        ROOT / "rtl" / "gen" / "lmt_tables_pkg.sv",
        ROOT / "rtl" / "lmt_fifo.sv",
        ROOT / "rtl" / "lmt_crc_min_tree.sv",
        ROOT / "rtl" / "lmt_crc_unit.sv",
        ROOT / "rtl" / "lmt_rw_trace.sv",
        ROOT / "rtl" / "lmt_rw_compact.sv",
        ROOT / "rtl" / "lmt_rw_payload.sv",
        ROOT / "rtl" / "lmt_result_writer.sv",
        ROOT / "rtl" / "chk" / "lmt_fifo_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_crc_unit_chk.sv",
        ROOT / "rtl" / "chk" / "lmt_result_writer_chk.sv",
        HERE / "lmt_crc_rw_harness.sv",
    ]
    build_dir = ROOT / "build" / "unit_crc_result" / variant
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_crc_rw_harness",
        sources,
        parameters={"N_MAX": n_max, "CRC_ILV": crc_ilv},
        build_args=build.UNIT_ARGS + ["-O2", str(build.WAIVERS)],
        timescale=("1ns", "1ps"),
    )
    python_path = os.pathsep.join([str(HERE), str(ROOT / "dv" / "model"),
                                   str(ROOT / "dv" / "unit" / "rate_recovery"),
                                   os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        hdl_toplevel="lmt_crc_rw_harness",
        test_module="test_crc_result",
        build_dir=runner.build_dir,
        test_dir=build_dir,
        plusargs=build.init_plusargs(f"crc_result_{variant}"),
        extra_env={"PYTHONPATH": python_path, "CRC_ILV": str(crc_ilv), "N_MAX": str(n_max)},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} CRC and result writer tests failed"
