"""Trace monitor of lmt_core: leaf LLRs, selections, leaf PMs and CRC state against the model's trace."""

import os
import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.handle import LogicArrayObject, LogicObject
from cocotb.triggers import FallingEdge, First, RisingEdge
from cocotb.utils import get_sim_time
from lmt_model import construct, decoder
from lmt_model import job as job_model
from ul_layout import triangle_layout

ROOT = Path(__file__).resolve().parents[2]
# LMT_RTL_ROOT points the build at a copy of the tree, for example a mutant
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))


def package_params(name="lmt_pkg.sv"):
    text = (RTL_ROOT / "rtl" / name).read_text()
    return {name: int(value) for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text)}


PKG = package_params()
L_MAX = PKG["L_MAX"]
LEAF_MAX = PKG["LEAF_MAX"]
POS_W = PKG["POS_W"]
PM_W = PKG["PM_W"]
SLOT_W = PKG["SLOT_W"]
CRC_MAX = PKG["CRC_MAX"]
LLR_W = PKG["LLR_W"]
PE_GROUPS = PKG["PE_GROUPS"]
PE_PER_GROUP = PKG["PE_PER_GROUP"]
CHUNK_W = POS_W - 4
BUF_BANKS = PKG["BUF_BANKS"]
BUF_BANK_ADDR_W = PKG["BUF_BANK_ADDR_W"]
LLR_CH_W = PKG["LLR_CH_W"]
JOB_ID_W = PKG["JOB_ID_W"]
FLIPS_W = PKG["FLIPS_W"]
CORES_MAX = package_params("lmt_dl_pkg.sv")["CORES_MAX"]
CHANNEL_MAX = 31
CRC_LENGTHS = {0: 6, 1: 11, 2: 24}
RETRY_SIGNALS = ("seq_dp_attempt", "crc_seq_verdict", "crc_seq_retry")
# ports of the PM unit's candidate list
CANDIDATE_SIGNALS = ("clear", "attempt", "cand_valid", "cand_gap", "cand_step", "count")
FLIP_ENTRIES = PKG["FLIP_ENTRIES"]
# cycles from a failing attempt's verdict to the retry's first decode step
RETRY_START_CYCLES = 8

CLASS_CODES = {construct.R0: 0, construct.BIT: 1, construct.REP: 2, construct.SPC: 3, construct.R1: 4}
CLASS_NAMES = {code: name for name, code in CLASS_CODES.items()}

# packed structs of lmt_pkg, most significant field first
JOB = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", PKG["K_W"]), ("e", PKG["E_W"]), ("llr_base", PKG["BUF_ADDR_W"]),
    ("crc", 2), ("crc_ilv", 1), ("rnti", 16), ("list_log2", PKG["LIST_LOG_W"]), ("early_stop", 1),
    ("pm_gap_min", PM_W), ("bit_ilv", 1), ("share_llr", 1), ("flips", FLIPS_W),
]
DEC = [
    ("slot_valid", L_MAX), ("src_slot", SLOT_W * L_MAX), ("bits", L_MAX * LEAF_MAX), ("info_mask", LEAF_MAX),
    ("first_info", PKG["K_W"]), ("first_bit", POS_W), ("last", 1),
]
LEAF = [("cls", 3), ("size_log2", PKG["LEAF_LOG_W"]), ("first_bit", POS_W), ("last", 1)]


def pack(fields, values):
    word = 0
    for name, size in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << size), f"{name}={value} does not fit in {size} bits"
        word = (word << size) | value
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def find(handle, path):
    """A signal below handle by dotted path, or None when the design has no such signal."""
    for name in path.split("."):
        try:
            handle = getattr(handle, name)
        except AttributeError:
            return None
    return handle


def value_of(handle):
    """A packed signal as an int."""
    return int(handle.value)


def getter(handle):
    """A function that returns value_of(handle), for the signals read every cycle."""
    read = handle.get
    return lambda: int(read())


def read_array(handle, count, width):
    """Entries 0 .. count-1 of a packed or unpacked array."""
    if isinstance(handle, (LogicArrayObject, LogicObject)):
        value = value_of(handle)
    else:
        return [int(handle[index].value) for index in range(count)]
    return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


# expected streams
def attempt_traces(result):
    """The model's trace of every attempt of a job, first to last (one trace for a job without retries)."""
    traces = getattr(result.decode, "attempt_traces", None)
    return list(traces) if traces else [result.decode.trace]


def attempt_stop(trace):
    """The last bit of the leaf at which early termination dropped every path of one attempt, or None."""
    for entry in trace:
        if entry["fork"] is None and not (entry["valid"][0] & ~entry["failed"][0]).any():
            return entry["first"] + entry["size"] - 1
    return None


def attempt_bits(trace, n_size):
    """The decided bits of the one path of an L = 1 attempt, from its selections."""
    u = np.zeros(n_size, dtype=np.uint8)
    for entry in trace:
        if entry["fork"] is not None and entry["bit"] is not None:
            u[entry["first"]] = int(entry["bit"][0][0])
    return u


def expected_streams(result, list_size, leaves, commits=False, attempt=None):
    """Events of every stream of one decode in order, and the count an early-terminated decode must reach.

    result is the model's JobResult of a run with trace=True. attempt picks one attempt of a job with retries,
    whose end and bits come from its own trace.
    """
    code = result.code
    if attempt is None:
        trace = result.decode.trace
        terminated = result.status == decoder.EARLY_TERMINATED
        stop_bit = int(result.decode.stop_bit[0])
        u = result.decode.u[0]
    else:
        trace = attempt_traces(result)[attempt]
        stop = attempt_stop(trace)
        terminated = stop is not None
        stop_bit = -1 if stop is None else stop
        u = attempt_bits(trace, code.n_size) if commits else None
    last_leaf = len(code.schedule(leaves)) - 1
    streams = {"sel": [], "leaf": [], "crc": [], "llr": [], "commit": []}
    needed = {}
    valid = [True] + [False] * (list_size - 1)

    def pad(values, fill=0):
        return list(values) + [fill] * (L_MAX - list_size)

    for entry in trace:
        cls, first, size = entry["class"], entry["first"], entry["size"]
        if entry["fork"] is not None:
            streams["sel"].append({
                "first": first, "step": entry["fork"], "cls": cls, "size": size,
                "parent": pad(entry["parent"][0].tolist()), "alt": pad(entry["kind"][0].tolist()),
                "pm": pad(entry["pm"][0].tolist()), "valid": pad(entry["valid"][0].tolist(), False)})
            continue
        streams["llr"].append({"first": first, "size": size, "cls": cls, "valid": list(valid),
                               "llr": entry["llr"][0].tolist()})
        streams["leaf"].append({"first": first, "size": size, "cls": cls, "pm": pad(entry["pm"][0].tolist()),
                                "valid": pad(entry["valid"][0].tolist(), False)})
        if cls != construct.R0 or entry["leaf"] == last_leaf:
            streams["crc"].append({"first": first, "size": size, "cls": cls,
                                   "valid": entry["valid"][0].tolist(), "failed": entry["failed"][0].tolist(),
                                   "syndrome": entry["syndrome"][0].tolist()})
        if commits:
            streams["commit"].append({"first": first, "size": size, "cls": cls, "bit": int(u[first]),
                                      "fork": int(cls != construct.R0), "last": int(first == code.n_size - 1),
                                      "pm": int(entry["pm"][0][0])})
        valid = entry["valid"][0].tolist()
        if terminated and first <= stop_bit < first + size:
            needed = {name: len(events) for name, events in streams.items()}
    if not terminated:
        needed = {name: len(events) for name, events in streams.items()}
    return streams, needed, terminated


def flip_list(candidates):
    """The candidate list after the given (gap, step) candidates: each goes after every entry whose gap is <= its
    own, and entries past the last fall off."""
    entries = []
    for gap, step in candidates:
        position = sum(1 for entry_gap, _ in entries if entry_gap <= gap)
        if position < FLIP_ENTRIES:
            entries.insert(position, (gap, step))
            del entries[FLIP_ENTRIES:]
    return entries


class TraceJob:
    """One decode as the monitor sees it: the model's streams and where an early stop may end them.

    A job with retries has one Attempt per decode of it, and the monitor compares each on its own.
    """

    def __init__(self, result, list_size, leaves, commits=False, label=""):
        self.model = result
        self.code = result.code
        self.list_size = list_size
        self.leaves = leaves
        self.label = label
        self.expected, self.needed, _ = expected_streams(result, list_size, leaves, commits)
        self.cut = False
        self.slot_maps = {}
        self.absorb = False
        self.flips = 0
        traces = attempt_traces(result)
        if len(traces) == 1:
            self.attempts = [self]
        else:
            self.attempts = [Attempt(self, number, commits) for number in range(len(traces))]

    @property
    def terminated(self):
        return self.cut or self.model.status == decoder.EARLY_TERMINATED

    def cut_short(self):
        """A reset ended this decode, so any prefix of its events is right."""
        self.cut = True
        self.needed = {name: 0 for name in self.expected}
        for attempt in self.attempts:
            if attempt is not self:
                attempt.cut_short()

    def describe(self):
        code = self.code
        return (f"{self.label} (K={code.k_size}, E={code.e_size}, CRC={code.crc_length}, L={self.list_size}, "
                f"N={code.n_size} {code.mode}, leaves={self.leaves})")


class Attempt:
    """One attempt of a job with retries: the model's streams of that attempt and where it may stop."""

    absorb = False

    def __init__(self, job, number, commits):
        self.job = job
        self.number = number
        self.model = job.model
        self.expected, self.needed, self.stopped = expected_streams(job.model, job.list_size, job.leaves, commits,
                                                                    attempt=number)
        self.cut = False
        self.slot_maps = {}

    @property
    def terminated(self):
        return self.cut or self.stopped

    def cut_short(self):
        self.cut = True
        self.needed = {name: 0 for name in self.expected}

    def describe(self):
        return f"{self.job.describe()} attempt {self.number} of {len(self.job.attempts)}"


class SkippedJob:
    """A decode the monitor does not follow. It takes the events between its start and the next job's first."""

    absorb = True
    terminated = True
    cut = False
    flips = 0

    def __init__(self, label, reason):
        self.label = label
        self.reason = reason
        self.expected = {name: [] for name in ("sel", "leaf", "crc", "llr", "commit")}
        self.needed = {name: 0 for name in self.expected}

    def cut_short(self):
        pass

    def describe(self):
        return f"{self.label} (not followed: {self.reason})"


# checks of one event against its expectation
def check_sel(item, want, got):
    if got["step"] != want["step"]:
        return f"fork step expected {want['step']} observed {got['step']}"
    if got["valid"] != [bool(v) for v in want["valid"]]:
        return f"valid positions expected {want['valid']} observed {got['valid']}"
    for name in ("parent", "alt", "pm"):
        expected = [value for value, ok in zip(want[name], want["valid"]) if ok]
        observed = [value for value, ok in zip(got[name], want["valid"]) if ok]
        if expected != observed:
            return f"{name} by list position expected {expected} observed {observed}"
    return None


def check_leaf(item, want, got):
    if got["valid"] != [bool(v) for v in want["valid"]]:
        return f"valid positions expected {want['valid']} observed {got['valid']}"
    expected = [value for value, ok in zip(want["pm"], want["valid"]) if ok]
    observed = [value for value, ok in zip(got["pm"], want["valid"]) if ok]
    if expected != observed:
        return f"PM by list position expected {expected} observed {observed}"
    return None


def check_crc(item, want, got):
    # The CRC unit keeps its state by slot and applies a decision some cycles after the PM unit took it, when
    # later fork steps may already have moved the list. So each slot is mapped to its list position with the
    # PM unit's map of the leaf event, which is the cycle after the decision of that leaf.
    decision = item.slot_maps.get(want["first"])
    if decision is None:
        return "no leaf PM event of this leaf, so its slots cannot be mapped to list positions"
    positions = [p for p, ok in enumerate(want["valid"]) if ok]
    slots = [slot for slot in range(L_MAX) if got["slot_valid"][slot]]
    mapped = [decision[p] for p in positions]
    if sorted(mapped) != slots:
        return f"valid slots {slots}, expected the slots {mapped} of list positions {positions}"
    for position, slot in zip(positions, mapped):
        observed = (int(got["failed"][slot]), int(got["syndrome"][slot]))
        expected = (int(want["failed"][position]), int(want["syndrome"][position]))
        if observed != expected:
            return (f"list position {position} in slot {slot}: (failed, syndrome) expected "
                    f"({expected[0]}, {expected[1]:#x}) observed ({observed[0]}, {observed[1]:#x})")
    return None


def check_llr(item, want, got):
    if got["size"] != want["size"] or got["cls"] != want["cls"]:
        return f"leaf expected {want['cls']} of {want['size']} observed {got['cls']} of {got['size']}"
    for position, ok in enumerate(want["valid"]):
        if not ok:
            continue
        observed = [got["llr"].get((position, index)) for index in range(want["size"])]
        expected = want["llr"][position]
        if observed != expected:
            return f"leaf LLRs of list position {position} expected {expected} observed {observed}"
    return None


def check_commit(item, want, got):
    names = ("bit", "fork", "last", "pm") if "pm" in got else ("bit", "fork", "last")
    observed = {name: got[name] for name in names}
    expected = {name: want[name] for name in names}
    if observed != expected:
        return f"commit expected {expected} observed {observed}"
    return None


STREAMS = {
    # name: (check, owner)
    "llr": (check_llr, "leaves"),
    "sel": (check_sel, "list"),
    "leaf": (check_leaf, "list"),
    "crc": (check_crc, "results"),
    "commit": (check_commit, "list"),
}


def match_stream(name, items, starts, events):
    """Assigns the events of one stream to jobs in order and checks each; returns error lines."""
    check, owner = STREAMS[name]
    errors = []
    failed_jobs = set()
    counts = [0] * len(items)
    j = 0
    for cycle, got in events:
        while j < len(items):
            item = items[j]
            if item.absorb:
                if (j + 1 < len(items) and j + 1 < len(starts) and cycle >= starts[j + 1]
                        and items[j + 1].expected[name] and items[j + 1].expected[name][0]["first"] == got["first"]):
                    j += 1
                    continue
                break
            expected = item.expected[name]
            i = counts[j]
            if i >= len(expected):
                j += 1
                continue
            # an early-terminated job may stop anywhere after its stopping leaf
            if (item.terminated and i >= item.needed[name] and j + 1 < len(items) and j + 1 < len(starts)
                    and cycle >= starts[j + 1] and items[j + 1].expected[name]
                    and items[j + 1].expected[name][0]["first"] == got["first"]):
                j += 1
                continue
            break
        if j >= len(items):
            errors.append(f"{name}: event at cycle {cycle} after the last job: {got}")
            break
        item = items[j]
        if item.absorb:
            continue
        want = item.expected[name][counts[j]]
        counts[j] += 1
        if name == "leaf" and "slot" in got:
            item.slot_maps[got["first"]] = got["slot"]
        if j in failed_jobs:
            continue
        problem = None
        if got["first"] != want["first"]:
            problem = f"first bit expected {want['first']} observed {got['first']}"
        else:
            problem = check(item, want, got)
        if problem:
            failed_jobs.add(j)
            step = f" step {want['step']}" if "step" in want else ""
            errors.append(f"[{owner}] {item.describe()}: {name} at leaf {want['cls']} bits {want['first']}.."
                          f"{want['first'] + want['size'] - 1}{step}: {problem}")
    for j, item in enumerate(items):
        if j in failed_jobs:
            continue
        expected = item.expected[name]
        least = item.needed[name] if item.terminated else len(expected)
        if counts[j] < least:
            missing = expected[counts[j]]
            errors.append(f"[{owner}] {item.describe()}: {name} stream ends after {counts[j]} of {least} "
                          f"events, missing leaf {missing['cls']} at bit {missing['first']}")
    return errors


class CoreTrace:
    """Samples the trace streams of one lmt_core instance; sample() is called once a cycle after the rising edge."""

    def __init__(self, core, commits=False, tokens=False, buffer=False):
        self.core = core
        self.cycle = 0
        self.starts = []
        self.start_attempts = []
        self.verdicts = []
        self.candidates = []
        self.tokens = []
        self.ends = []
        self.events = {name: [] for name in STREAMS}
        self.sample_commits = commits
        self.sample_tokens = tokens
        self.leaf_llr = {}
        # buffer reads of each job by token index, closed by the core's release of the buffer
        self.sample_buffer = buffer
        self.buffer_reads = {}
        self.buffer_pending = []
        self.captures = {}

        pm_unit = find(core, "u_pm_unit")
        crc_unit = find(core, "u_crc_unit")
        self.sel = {name: find(pm_unit, f"sel_{name}") for name in
                    ("valid", "first_bit", "step", "parent", "alt", "pm", "pos_valid")}
        self.leaf = {name: find(pm_unit, f"leaf_{name}") for name in ("valid", "first_bit", "pm", "pos_valid")}
        self.crc = {name: find(crc_unit, f"trace_{name}") for name in
                    ("valid", "first_bit", "failed", "syndrome", "slot_valid")}
        self.present = {name: all(h is not None for h in group.values())
                        for name, group in (("sel", self.sel), ("leaf", self.leaf), ("crc", self.crc))}
        self.has_trace = all(self.present.values())
        self.pos_slot = find(core, "pm_seq_pos_slot")
        every_cycle = ["fe_core_job_valid", "core_fe_job_ready", "seq_dp_start", "seq_dp_step_valid_s1", "seq_crc_end"]
        every_cycle += ["core_buf_rd_en", "core_fe_llr_done"] if buffer else []
        self.read = {name: getter(getattr(core, name)) for name in every_cycle}
        # attempt number and verdicts of the retry, required once a job has flips
        self.retry = {name: find(core, name) for name in RETRY_SIGNALS}
        self.retry.update({name: find(core, f"u_pm_unit.u_flip_list.{name}") for name in CANDIDATE_SIGNALS})
        self.has_retry = all(handle is not None for handle in self.retry.values())
        if self.has_retry:
            for name in ("crc_seq_verdict", "clear", "cand_valid"):
                self.read[name] = getter(self.retry[name])
        for name, group in (("sel", self.sel), ("leaf", self.leaf), ("crc", self.crc)):
            if group["valid"] is not None:
                self.read[f"{name}_valid"] = getter(group["valid"])
        self.present["leaf"] = self.present["leaf"] and self.pos_slot is not None
        self.present["crc"] = self.present["crc"] and self.present["leaf"]
        self.has_trace = all(self.present.values())
        # Every build that runs the monitor has these signals, so one that cannot be reached is
        # missing from the build's public signals and must fail the test rather than drop its stream.
        if not self.has_trace:
            raise AttributeError(f"core trace: {', '.join(self.missing())} not visible through VPI "
                                 f"(dv/tb/public_signals.vlt)")

    def sample(self, cycle):
        core = self.core
        self.cycle = cycle
        read = self.read
        if self.sample_tokens and read["fe_core_job_valid"]() and read["core_fe_job_ready"]():
            self.tokens.append((cycle, unpack(JOB, value_of(core.fe_core_job))))
        if read["seq_dp_start"]():
            self.starts.append(cycle)
            self.start_attempts.append(value_of(self.retry["seq_dp_attempt"]) if self.has_retry else 0)
            self.leaf_llr = {}
        if self.has_retry:
            self._sample_candidates(cycle)

        # leaf LLRs by list position and index, over the blocks of the leaf step
        if read["seq_dp_step_valid_s1"]() and value_of(core.seq_dp_step_leaf_s1):
            path_log2 = value_of(core.pm_seq_path_log2)
            groups = value_of(core.seq_dp_grp_valid_s1)
            chunks = read_array(core.seq_dp_grp_chunk_s1, PE_GROUPS, CHUNK_W)
            llrs = read_array(core.pe_dp_llr, PE_GROUPS * PE_PER_GROUP, LLR_W)
            for group in range(PE_GROUPS):
                if (groups >> group) & 1:
                    position = group >> (3 - path_log2)
                    for lane in range(PE_PER_GROUP):
                        self.leaf_llr[(position, chunks[group] * PE_PER_GROUP + lane)] = \
                            signed(llrs[group * PE_PER_GROUP + lane], LLR_W)
            if value_of(core.seq_dp_step_last_s1):
                leaf = unpack(LEAF, value_of(core.seq_dp_leaf_s1))
                self.events["llr"].append((cycle, {
                    "first": leaf["first_bit"], "size": 1 << leaf["size_log2"],
                    "cls": CLASS_NAMES.get(leaf["cls"], leaf["cls"]), "llr": self.leaf_llr}))
                self.leaf_llr = {}

        if self.sample_commits and value_of(core.pm_dp_commit_valid):
            dec = unpack(DEC, value_of(core.pm_dp_commit))
            event = {"first": dec["first_bit"], "bit": dec["bits"] & 1,
                     "fork": value_of(core.pm_dp_commit_fork), "last": dec["last"]}
            self.events["commit"].append((cycle, event))

        if self.present["sel"] and read["sel_valid"]():
            self.events["sel"].append((cycle, {
                "first": value_of(self.sel["first_bit"]), "step": value_of(self.sel["step"]),
                "parent": read_array(self.sel["parent"], L_MAX, SLOT_W),
                "alt": read_array(self.sel["alt"], L_MAX, 1),
                "pm": read_array(self.sel["pm"], L_MAX, PM_W),
                "valid": [bool(v) for v in read_array(self.sel["pos_valid"], L_MAX, 1)]}))
        if self.present["leaf"] and read["leaf_valid"]():
            self.events["leaf"].append((cycle, {
                "first": value_of(self.leaf["first_bit"]), "pm": read_array(self.leaf["pm"], L_MAX, PM_W),
                "valid": [bool(v) for v in read_array(self.leaf["pos_valid"], L_MAX, 1)],
                "slot": read_array(self.pos_slot, L_MAX, SLOT_W)}))
        if self.present["crc"] and read["crc_valid"]():
            self.events["crc"].append((cycle, {
                "first": value_of(self.crc["first_bit"]),
                "failed": read_array(self.crc["failed"], L_MAX, 1),
                "syndrome": read_array(self.crc["syndrome"], L_MAX, CRC_MAX),
                "slot_valid": read_array(self.crc["slot_valid"], L_MAX, 1)}))

        if read["seq_crc_end"]():
            self.ends.append((cycle, value_of(core.seq_crc_cycles)))
        if self.sample_buffer:
            self._sample_buffer()

    def _sample_candidates(self, cycle):
        """Candidates offered to the list by attempt 0 of each job, its entry count at every verdict."""
        read = self.read
        retry = self.retry
        if read["clear"]():
            self.candidates.append((cycle, []))
        if read["cand_valid"]() and self.candidates and value_of(retry["attempt"]) == 0:
            self.candidates[-1][1].append((value_of(retry["cand_gap"]), value_of(retry["cand_step"])))
        if read["crc_seq_verdict"]():
            self.verdicts.append((cycle, value_of(retry["crc_seq_retry"]), value_of(retry["count"])))

    def _sample_buffer(self):
        """LLR buffer reads of the core, one cycle of read latency, grouped by job until its buffer release."""
        core = self.core
        if self.buffer_pending:
            data = read_array(core.buf_core_rd_llr, BUF_BANKS, LLR_CH_W)
            for reads, bank, address in self.buffer_pending:
                reads[(bank, address)] = signed(data[bank], LLR_CH_W)
            self.buffer_pending = []
        enables = self.read["core_buf_rd_en"]()
        if enables:
            addresses = read_array(core.core_buf_rd_addr, BUF_BANKS, BUF_BANK_ADDR_W)
            self.buffer_pending = [(self.buffer_reads, bank, addresses[bank])
                                   for bank in range(BUF_BANKS) if (enables >> bank) & 1]
        if self.read["core_fe_llr_done"]():
            ident = value_of(core.core_fe_llr_done_id)
            index = next((i for i, (_, token) in enumerate(self.tokens)
                          if i not in self.captures and token["id"] == ident), None)
            if index is not None:
                self.captures[index] = self.buffer_reads
            self.buffer_reads = {}

    def missing(self):
        """Paths of the trace signals that the design does not show."""
        missing = [f"{unit}.{prefix}{name}" for unit, prefix, group in
                   (("u_pm_unit", "sel_", self.sel), ("u_pm_unit", "leaf_", self.leaf),
                    ("u_crc_unit", "trace_", self.crc)) for name, h in group.items() if h is None]
        return missing + (["pm_seq_pos_slot"] if self.pos_slot is None else [])

    def job_starts(self, items):
        """The decode starts grouped by job, each group a list of (cycle, attempt number).

        A start of attempt 0 begins a job. Without the attempt number in the design, each job takes as many
        starts as the model makes attempts of it.
        """
        groups = []
        if self.has_retry:
            for cycle, number in zip(self.starts, self.start_attempts):
                if number == 0 or not groups:
                    groups.append([])
                groups[-1].append((cycle, number))
            return groups
        position = 0
        for item in items:
            if position >= len(self.starts):
                break
            count = len(getattr(item, "attempts", [item]))
            groups.append([(cycle, number) for number, cycle in enumerate(self.starts[position:position + count])])
            position += count
        return groups + [[(cycle, 0)] for cycle in self.starts[position:]]

    def attempt_plan(self, items):
        """Every decode start paired with the job attempt it begins: (attempt items, their starts, errors).

        Jobs that have not started yet follow with their attempts, so that their missing events are reported.
        """
        groups = self.job_starts(items)
        plan, starts, errors = [], [], []
        for index, item in enumerate(items):
            attempts = getattr(item, "attempts", None)
            if index >= len(groups):
                plan += attempts or [item]
                continue
            group = groups[index]
            if attempts is None:
                # a job not followed takes every event up to the next job's first, retries included
                plan.append(item)
                starts.append(group[0][0])
                continue
            numbers = [number for _, number in group]
            if numbers != list(range(len(numbers))):
                errors.append(f"[results] {item.describe()}: attempt numbers {numbers} at its decode starts")
            if len(group) != len(attempts) and not item.cut:
                errors.append(f"[results] {item.describe()}: {len(group)} attempt(s) decoded, the model makes "
                              f"{len(attempts)}")
            for position, (cycle, _) in enumerate(group):
                if position < len(attempts):
                    plan.append(attempts[position])
                elif position == len(attempts):
                    # the extra attempts, reported above, take their events together
                    plan.append(SkippedJob(f"{item.label} attempt {position}", "the model makes no such attempt"))
                else:
                    continue
                starts.append(cycle)
        return plan, starts, errors

    def retry_errors(self, items):
        """Verdicts against the attempts, paired in order: each verdict follows its attempt's start, a retry
        follows exactly where the model retries and starts within RETRY_START_CYCLES of its verdict, and a job
        with flips lets the next job start only after its last verdict."""
        errors = []
        attempts = [(index, number, cycle) for index, group in enumerate(self.job_starts(items))
                    for cycle, number in group]
        for position, (index, number, cycle) in enumerate(attempts):
            item = items[index] if index < len(items) else None
            where = f"[results] {item.describe() if item is not None else 'decode'} attempt {number}"
            if position >= len(self.verdicts):
                if item is not None and not item.cut:
                    errors.append(f"{where}: no verdict")
                break
            verdict, retry, _ = self.verdicts[position]
            if verdict < cycle:
                errors.append(f"{where}: verdict at cycle {verdict}, before its decode start at cycle {cycle}")
                break
            models = getattr(item, "attempts", None)
            if models is not None and not item.cut and retry != int(number < len(models) - 1):
                errors.append(f"{where}: verdict at cycle {verdict} with retry {retry}, the model makes "
                              f"{len(models)} attempt(s)")
            following = attempts[position + 1] if position + 1 < len(attempts) else None
            if retry:
                if following is None or following[:2] != (index, number + 1):
                    errors.append(f"{where}: retry at cycle {verdict} is not followed by attempt {number + 1}")
                elif not 0 < following[2] - verdict <= RETRY_START_CYCLES:
                    errors.append(f"{where}: retry starts {following[2] - verdict} cycles after the verdict at "
                                  f"cycle {verdict}, bound {RETRY_START_CYCLES}")
            elif getattr(item, "flips", 0) and following is not None and following[2] <= verdict:
                errors.append(f"{where}: the next job starts at cycle {following[2]}, not after the verdict at "
                              f"cycle {verdict} of a job with flips {item.flips}")
        return errors

    def candidate_errors(self, items):
        """The candidate list of every job with flips against the model's: the candidates that attempt 0 offered
        after the job's clear, put in order by the list's rule, and the entry count at attempt 0's verdict."""
        errors = []
        attempts = [(index, number) for index, group in enumerate(self.job_starts(items)) for _, number in group]
        for (index, number), (verdict, _, count) in zip(attempts, self.verdicts):
            item = items[index] if index < len(items) else None
            if number or item is None or not item.flips or getattr(item, "attempts", None) is None:
                continue
            want = [tuple(entry) for entry in item.model.decode.flip_list[0]]
            offered = [entries for cycle, entries in self.candidates if cycle <= verdict]
            seen = flip_list(offered[-1] if offered else [])
            where = f"[list] {item.describe()}: candidate list after attempt 0"
            if seen != want:
                first = next(position for position in range(max(len(seen), len(want)))
                             if position >= len(seen) or position >= len(want) or seen[position] != want[position])
                errors.append(f"{where}: (gap, step) entries {seen}, expected {want}, first difference at entry "
                              f"{first}")
            if count != len(want):
                errors.append(f"{where}: entry count {count} at the verdict, expected {len(want)}")
        return errors

    def stream_errors(self, items, require_trace, commits=False):
        """Errors of every stream; the trace streams only when the design has them or they are required.

        Every attempt of a job is compared from its own start, and with retry signals in the design the
        verdicts as well.
        """
        errors = []
        if require_trace and not self.has_trace:
            errors.append(f"trace signals missing: {self.missing()}")
        if any(getattr(item, "flips", 0) for item in items) and not self.has_retry:
            missing = [name for name, handle in self.retry.items() if handle is None]
            errors.append(f"retry signals missing for jobs with flips: {missing}")
        names = ["llr"] + [name for name, present in self.present.items() if present]
        if commits:
            names.append("commit")
        plan, starts, plan_errors = self.attempt_plan(items)
        errors += plan_errors
        for name in names:
            errors += match_stream(name, plan, starts, self.events[name])
        if self.has_retry:
            errors += self.retry_errors(items) + self.candidate_errors(items)
        return errors


def print_report(build_name, testcase):
    """Prints the monitor's report lines from the log of one top-level case, for the pytest side."""
    import build

    log = build.build_dir(build_name) / "logs" / f"{testcase}.log"
    lines = log.read_text(errors="replace").splitlines() if log.is_file() else []
    # the report is cumulative, so the last one covers the whole case
    reports = [line[line.index("core trace:"):] for line in lines if "core trace:" in line]
    print(f"{testcase}: {reports[-1] if reports else 'core trace: no report in the log'}")


def buffer_llrs(token, reads):
    """The job's E channel LLRs as the core read them from the LLR buffer, or the reason they are not defined."""
    e_size = token["e"]
    if token["bit_ilv"]:
        places, _ = triangle_layout(e_size)
    else:
        base = token["llr_base"]
        places = [((base + t) % BUF_BANKS, (base + t) // BUF_BANKS) for t in range(e_size)]
    llrs = []
    for t, place in enumerate(places):
        if place not in reads:
            return None, f"LLR {t} of the job was never read from the buffer"
        value = reads[place]
        if not -CHANNEL_MAX <= value <= CHANNEL_MAX:
            # only a buffer entry that no fetch has written since power-on can hold this value
            return None, "the buffer entries read include one that no fetch has written"
        llrs.append(value)
    return np.array(llrs, dtype=np.int64), None


class Expectation:
    """A job the environment expects the core to decode, and how many decodes of it the monitor has seen."""

    def __init__(self, result, label, key=None, flips=0):
        self.result = result
        self.label = label
        self.key = key
        self.flips = flips
        self.from_buffer = False
        self.decodes = 0


def top_cores(dut):
    """The lmt_core instances of a top, in core order: g_core[c].u_core where the top has a core generate, else
    u_core."""
    cores = []
    generate = find(dut, "g_core")
    if generate is not None:
        for index in range(CORES_MAX):
            try:
                core = generate[index].u_core
            except (AttributeError, IndexError, KeyError):
                break
            cores.append(core)
    if not cores:
        core = find(dut, "u_core")
        if core is not None:
            cores.append(core)
    if not cores:
        raise AttributeError("no lmt_core instance (g_core[0].u_core or u_core) is visible in the top")
    return cores


class TopTrace:
    """CoreTrace on every core instance of a top, matched with the decodes the environment expects.

    The environment calls expect() for every job a core is to decode, in the order it hands them over, and
    check() once the jobs are done. A token is matched with its expectation by key (tag and candidate) when the
    expectation has one, whichever core takes it, and otherwise in ring order, where a restart rewinds the order
    to the halted job. Each core's events are then compared with the decodes of its own tokens. A job whose LLR
    fetch failed is decoded by the model from the LLRs the core read from the buffer.
    """

    # a decode that ended this close to a reset may still owe its last trace events
    RESET_MARGIN = 16

    def __init__(self, dut, leaves, clock_ps, buffer=False):
        self.dut = dut
        self.cores = top_cores(dut)
        self.leaves = leaves
        self.clock_ps = clock_ps
        self.buffer = buffer
        self.traces = self._new_traces()
        self.expected = []
        self.restarts = []
        self.closed_errors = []
        self.counts = {"followed": 0, "cut by a reset": 0, "early-terminated": 0, "from the buffer": 0,
                       "replayed": 0, "retried": 0, "retries": 0}
        self.followed_by_core = [0] * len(self.cores)
        self.skipped = {}
        self.task = cocotb.start_soon(self._run())

    def _new_traces(self):
        return [CoreTrace(core, tokens=True, buffer=self.buffer) for core in self.cores]

    def cycle(self):
        return int(get_sim_time("ps")) // self.clock_ps

    def expect(self, result, label, key=None, flips=0):
        entry = Expectation(result, label, key, flips)
        self.expected.append(entry)
        return entry

    def decode_from_buffer(self, entry):
        """The job's LLR fetch will fail, so the core decodes whatever the buffer holds."""
        entry.from_buffer = True

    def restart(self, entry, replay_cycle):
        """CTRL.RESTART is written. replay_cycle() gives the cycle from which the engine fetches again from the
        halted job, once it has, and None before; tokens before it belong to jobs still draining."""
        self.restarts.append((replay_cycle, entry))

    async def _run(self):
        clock = self.dut.clk
        rst_n = self.dut.rst_n
        in_reset = False
        out_of_reset = getter(rst_n)
        idle = [getter(core.core_fe_idle) for core in self.cores]
        job_valid = [getter(core.fe_core_job_valid) for core in self.cores]
        falling = FallingEdge(clock)
        while True:
            await falling
            cycle = self.cycle()
            if not out_of_reset():
                if not in_reset:
                    self._close(cycle)
                in_reset = True
                continue
            in_reset = False
            for trace in self.traces:
                trace.sample(cycle)
            # idle cores with no token waiting have nothing to sample
            if all(read() for read in idle) and not any(read() for read in job_valid):
                await First(*[RisingEdge(core.fe_core_job_valid) for core in self.cores], FallingEdge(rst_n))

    def _close(self, cycle):
        """A reset ends the decodes in flight, and the environment drops the jobs it had queued, so we check
        what was seen up to here and start afresh."""
        if any(trace.tokens for trace in self.traces):
            self.closed_errors += self._compare(reset_cycle=cycle)
        self.traces = self._new_traces()
        self.expected = []
        self.restarts = []

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _skip(self, entry, reason):
        self.skipped[reason] = self.skipped.get(reason, 0) + 1
        cocotb.log.info(f"trace: {entry.label} not followed, {reason}")
        skipped = SkippedJob(entry.label, reason)
        skipped.flips = entry.flips
        return skipped

    def _core_name(self, core):
        return f" on core {core}" if len(self.cores) > 1 else ""

    def _match(self, errors):
        """For every core, the (token index, expectation, token) of each of its tokens in order, or None after
        an error. Tokens are matched across the cores in the order they were taken."""
        tokens = sorted((cycle, core, index, token) for core, trace in enumerate(self.traces)
                        for index, (cycle, token) in enumerate(trace.tokens))
        matched = [[] for _ in self.traces]
        cursor = 0
        restarts = list(self.restarts)
        keyed = any(entry.key is not None for entry in self.expected)
        for cycle, core, token_index, token in tokens:
            while restarts and restarts[0][0]() is not None and restarts[0][0]() < cycle:
                cursor = self.expected.index(restarts.pop(0)[1])
            fields = (token["k"], token["e"], 1 << token["list_log2"])

            def fits(entry):
                code = entry.result.code
                return (code.k_size, code.e_size, entry.result.decode.pm.shape[1]) == fields

            key = (token["tag"], token["cand"])
            if keyed:
                index = next((i for i, entry in enumerate(self.expected)
                              if entry.decodes == 0 and entry.key == key), None)
            else:
                # a job with a descriptor read error has no token until the restart
                index = next((i for i in range(cursor, len(self.expected)) if fits(self.expected[i])), None)
            where = f"job token at cycle {cycle}{self._core_name(core)}"
            if index is None:
                unseen = [entry.label for replay_cycle, entry in restarts if replay_cycle() is None]
                note = f", and no new descriptor read of {unseen[0]} after the restart" if unseen else ""
                errors.append(f"trace: {where} (tag {token['tag']}, candidate {token['cand']}, "
                              f"K {token['k']}, E {token['e']}, L {fields[2]}) matches no expected decode{note}")
                return None
            entry = self.expected[index]
            if not fits(entry):
                code = entry.result.code
                errors.append(f"trace: {where} has (K, E, L) {fields}, expected {entry.label} "
                              f"(K={code.k_size}, E={code.e_size}, L={entry.result.decode.pm.shape[1]})")
                return None
            # a core without the retry has no flips in its token
            if self.traces[core].has_retry and token["flips"] != entry.flips:
                errors.append(f"trace: {where} has flips {token['flips']}, expected {entry.flips} for {entry.label}")
            if entry.decodes:
                self.counts["replayed"] += 1
            entry.decodes += 1
            cursor = index + 1
            matched[core].append((token_index, entry, token))
        return matched

    def _item(self, core, index, entry, token):
        """The TraceJob of one decode, or None when the monitor cannot follow it (counted with its reason)."""
        result = entry.result
        if entry.from_buffer:
            reads = self.traces[core].captures.get(index)
            if reads is None:
                return self._skip(entry, "its LLR fetch failed and the core had not released the buffer")
            llrs, reason = buffer_llrs(token, reads)
            if llrs is None:
                return self._skip(entry, f"its LLR fetch failed and {reason}")
            code = result.code
            result = job_model.run("ul", code.k_size, code.e_size, code.crc_length, llrs,
                                   list_size=1 << token["list_log2"], early_stop=False, mask=0,
                                   leaves=self.leaves, ilv=bool(token["bit_ilv"]), trace=True,
                                   flips=entry.flips)
            self.counts["from the buffer"] += 1
        item = TraceJob(result, 1 << token["list_log2"], self.leaves, label=entry.label + self._core_name(core))
        item.flips = entry.flips
        return item

    def _compare(self, reset_cycle=None):
        errors = []
        for trace in self.traces:
            if not trace.has_trace:
                return trace.stream_errors([], require_trace=True)
        matched = self._match(errors)
        if matched is None:
            return errors
        if reset_cycle is None:
            for entry in self.expected:
                if not entry.decodes:
                    code = entry.result.code
                    errors.append(f"trace: no job token for {entry.label} (K={code.k_size}, E={code.e_size})")
        for core, (trace, pairs) in enumerate(zip(self.traces, matched)):
            items = [self._item(core, index, entry, token) for index, entry, token in pairs]
            groups = trace.job_starts(items)
            if reset_cycle is None:
                if len(groups) != len(items):
                    errors.append(f"trace: {len(groups)} decode starts of a first attempt for {len(items)} job tokens"
                                  f"{self._core_name(core)}")
            else:
                # a job is complete once its last attempt has ended well before the reset
                for index, item in enumerate(items):
                    group = groups[index] if index < len(groups) else []
                    complete = (len(group) == len(getattr(item, "attempts", group))
                                and any(group[-1][0] <= end and end + self.RESET_MARGIN < reset_cycle
                                        for end, _ in trace.ends))
                    if not complete:
                        item.cut_short()
                items = items[: len(groups)]
            followed = [item for item in items if not item.absorb]
            self.counts["followed"] += len(followed)
            self.followed_by_core[core] += len(followed)
            self.counts["cut by a reset"] += sum(item.cut for item in followed)
            self.counts["early-terminated"] += sum(item.model.status == decoder.EARLY_TERMINATED
                                                   for item in followed)
            self.counts["retried"] += sum(len(item.attempts) > 1 for item in followed)
            self.counts["retries"] += sum(len(item.attempts) - 1 for item in followed)
            counts = ", ".join(f"{len(events)} {name}" for name, events in trace.events.items() if events)
            ending = "up to a reset" if reset_cycle is not None else "to the end"
            cocotb.log.info(f"trace {ending}{self._core_name(core)}: {len(items)} jobs, "
                            f"{sum(item.terminated for item in items)} early-terminated or cut by the reset, "
                            f"events compared: {counts}")
            errors += trace.stream_errors(items, require_trace=True)
        return errors

    def check(self):
        """Error lines of the trace comparison of every job handed to the cores so far."""
        errors = self.closed_errors + self._compare()
        cocotb.log.info(self.report())
        self.closed_errors = []
        self.expected = []
        self.traces = self._new_traces()
        self.restarts = []
        return errors

    def report(self):
        """One line for the test's log: decodes followed, and those not followed with their reasons."""
        followed = ", ".join(f"{count} {name}" for name, count in self.counts.items() if count and name != "followed")
        line = f"core trace: decodes followed {self.counts['followed']}" + (f" ({followed})" if followed else "")
        if len(self.cores) > 1:
            line += ", by core " + " and ".join(str(count) for count in self.followed_by_core)
        skipped = sum(self.skipped.values())
        line += f", not followed {skipped}"
        if skipped:
            line += ": " + "; ".join(f"{count} because {reason}" for reason, count in self.skipped.items())
        return line
