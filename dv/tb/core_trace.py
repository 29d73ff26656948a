"""Trace monitor of lmt_core: leaf LLRs, selections, leaf PMs and CRC state against the model's trace."""

import os
import re
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge
from lmt_model import construct, decoder

ROOT = Path(__file__).resolve().parents[2]
# LMT_RTL_ROOT points the build at a copy of the tree, for example a mutant
RTL_ROOT = Path(os.environ.get("LMT_RTL_ROOT", ROOT))


def package_params():
    text = (RTL_ROOT / "rtl" / "lmt_pkg.sv").read_text()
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

CLASS_CODES = {construct.R0: 0, construct.BIT: 1, construct.REP: 2, construct.SPC: 3, construct.R1: 4}
CLASS_NAMES = {code: name for name, code in CLASS_CODES.items()}

# packed structs of lmt_pkg, most significant field first
JOB = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", PKG["K_W"]), ("e", PKG["E_W"]), ("llr_base", PKG["BUF_ADDR_W"]),
    ("crc", 2), ("crc_ilv", 1), ("rnti", 16), ("list_log2", PKG["LIST_LOG_W"]), ("early_stop", 1),
    ("pm_gap_min", PM_W), ("bit_ilv", 1), ("share_llr", 1),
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


def read_array(handle, count, width):
    """Entries 0 .. count-1 of a packed or unpacked array."""
    try:
        value = int(handle.value)
    except (TypeError, ValueError):
        return [int(handle[index].value) for index in range(count)]
    return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


# expected streams
def expected_streams(result, list_size, leaves, commits=False):
    """Events of every stream of one decode in order, and the count an early-terminated decode must reach.

    result is the model's JobResult of a run with trace=True.
    """
    trace = result.decode.trace
    code = result.code
    last_leaf = len(code.schedule(leaves)) - 1
    terminated = result.status == decoder.EARLY_TERMINATED
    stop_bit = int(result.decode.stop_bit[0])
    u = result.decode.u[0]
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
    return streams, needed


class TraceJob:
    """One decode as the monitor sees it: the model's streams and where an early stop may end them."""

    def __init__(self, result, list_size, leaves, commits=False, label=""):
        self.model = result
        self.code = result.code
        self.list_size = list_size
        self.leaves = leaves
        self.label = label
        self.expected, self.needed = expected_streams(result, list_size, leaves, commits)
        self.cut = False

    @property
    def terminated(self):
        return self.cut or self.model.status == decoder.EARLY_TERMINATED

    def cut_short(self):
        """A reset ended this decode, so any prefix of its events is right."""
        self.cut = True
        self.needed = {name: 0 for name in self.expected}

    def describe(self):
        code = self.code
        return (f"{self.label} (K={code.k_size}, E={code.e_size}, CRC={code.crc_length}, L={self.list_size}, "
                f"N={code.n_size} {code.mode}, leaves={self.leaves})")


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
    # trace_list_pos is sampled when the decision is applied, and decisions can wait behind later fork
    # steps, so we compare the valid slots' state as a multiset and only require distinct positions
    slots = [slot for slot in range(L_MAX) if got["slot_valid"][slot]]
    positions = [got["list_pos"][slot] for slot in slots]
    expected_positions = [p for p, ok in enumerate(want["valid"]) if ok]
    if len(slots) != len(expected_positions) or len(set(positions)) != len(positions):
        return f"valid slots {slots} at list positions {positions}, expected {len(expected_positions)} distinct"
    observed = sorted((int(got["failed"][slot]), int(got["syndrome"][slot])) for slot in slots)
    expected = sorted((int(want["failed"][p]), int(want["syndrome"][p])) for p in expected_positions)
    if observed != expected:
        return (f"(failed, syndrome) of the valid paths expected {[(f, hex(v)) for f, v in expected]} "
                f"observed {[(f, hex(v)) for f, v in observed]}")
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
        want = item.expected[name][counts[j]]
        counts[j] += 1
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

    def __init__(self, core, commits=False, tokens=False):
        self.core = core
        self.cycle = 0
        self.starts = []
        self.tokens = []
        self.ends = []
        self.events = {name: [] for name in STREAMS}
        self.sample_commits = commits
        self.sample_tokens = tokens
        self.leaf_llr = {}
        self.pm_pending = None

        pm_unit = find(core, "u_pm_unit")
        crc_unit = find(core, "u_crc_unit")
        self.sel = {name: find(pm_unit, f"sel_{name}") for name in
                    ("valid", "first_bit", "step", "parent", "alt", "pm", "pos_valid")}
        self.leaf = {name: find(pm_unit, f"leaf_{name}") for name in ("valid", "first_bit", "pm", "pos_valid")}
        self.crc = {name: find(crc_unit, f"trace_{name}") for name in
                    ("valid", "first_bit", "failed", "syndrome", "list_pos", "slot_valid")}
        self.present = {name: all(h is not None for h in group.values())
                        for name, group in (("sel", self.sel), ("leaf", self.leaf), ("crc", self.crc))}
        self.has_trace = all(self.present.values())
        self.pm_q = find(pm_unit, "pm_q")

    def sample(self, cycle):
        core = self.core
        self.cycle = cycle
        if self.pm_pending is not None:
            # the PM of a bit leaf shows on pm_q the cycle after its commit
            self.pm_pending["pm"] = int(self.pm_q.value) & ((1 << PM_W) - 1)
            self.pm_pending = None
        if self.sample_tokens and int(core.fe_core_job_valid.value) and int(core.core_fe_job_ready.value):
            self.tokens.append((cycle, unpack(JOB, int(core.fe_core_job.value))))
        if int(core.seq_dp_start.value):
            self.starts.append(cycle)
            self.leaf_llr = {}

        # leaf LLRs by list position and index, over the blocks of the leaf step
        if int(core.seq_dp_step_valid_s1.value) and int(core.seq_dp_step_leaf_s1.value):
            path_log2 = int(core.pm_seq_path_log2.value)
            groups = int(core.seq_dp_grp_valid_s1.value)
            chunks = read_array(core.seq_dp_grp_chunk_s1, PE_GROUPS, CHUNK_W)
            llrs = read_array(core.pe_dp_llr, PE_GROUPS * PE_PER_GROUP, LLR_W)
            for group in range(PE_GROUPS):
                if (groups >> group) & 1:
                    position = group >> (3 - path_log2)
                    for lane in range(PE_PER_GROUP):
                        self.leaf_llr[(position, chunks[group] * PE_PER_GROUP + lane)] = \
                            signed(llrs[group * PE_PER_GROUP + lane], LLR_W)
            if int(core.seq_dp_step_last_s1.value):
                leaf = unpack(LEAF, int(core.seq_dp_leaf_s1.value))
                self.events["llr"].append((cycle, {
                    "first": leaf["first_bit"], "size": 1 << leaf["size_log2"],
                    "cls": CLASS_NAMES.get(leaf["cls"], leaf["cls"]), "llr": self.leaf_llr}))
                self.leaf_llr = {}

        if self.sample_commits and int(core.pm_dp_commit_valid.value):
            dec = unpack(DEC, int(core.pm_dp_commit.value))
            event = {"first": dec["first_bit"], "bit": dec["bits"] & 1,
                     "fork": int(core.pm_dp_commit_fork.value), "last": dec["last"]}
            self.events["commit"].append((cycle, event))
            if not self.present["leaf"] and self.pm_q is not None:
                self.pm_pending = event

        if self.present["sel"] and int(self.sel["valid"].value):
            self.events["sel"].append((cycle, {
                "first": int(self.sel["first_bit"].value), "step": int(self.sel["step"].value),
                "parent": read_array(self.sel["parent"], L_MAX, SLOT_W),
                "alt": read_array(self.sel["alt"], L_MAX, 1),
                "pm": read_array(self.sel["pm"], L_MAX, PM_W),
                "valid": [bool(v) for v in read_array(self.sel["pos_valid"], L_MAX, 1)]}))
        if self.present["leaf"] and int(self.leaf["valid"].value):
            self.events["leaf"].append((cycle, {
                "first": int(self.leaf["first_bit"].value), "pm": read_array(self.leaf["pm"], L_MAX, PM_W),
                "valid": [bool(v) for v in read_array(self.leaf["pos_valid"], L_MAX, 1)]}))
        if self.present["crc"] and int(self.crc["valid"].value):
            self.events["crc"].append((cycle, {
                "first": int(self.crc["first_bit"].value),
                "failed": read_array(self.crc["failed"], L_MAX, 1),
                "syndrome": read_array(self.crc["syndrome"], L_MAX, CRC_MAX),
                "list_pos": read_array(self.crc["list_pos"], L_MAX, SLOT_W),
                "slot_valid": read_array(self.crc["slot_valid"], L_MAX, 1)}))

        if int(core.seq_crc_end.value):
            self.ends.append((cycle, int(core.seq_crc_cycles.value)))

    def stream_errors(self, items, require_trace, commits=False):
        """Errors of every stream; the trace streams only when the design has them or they are required."""
        errors = []
        if require_trace and not self.has_trace:
            missing = [f"{unit}.{prefix}{name}" for unit, prefix, group in
                       (("u_pm_unit", "sel_", self.sel), ("u_pm_unit", "leaf_", self.leaf),
                        ("u_crc_unit", "trace_", self.crc)) for name, h in group.items() if h is None]
            errors.append(f"trace signals missing: {missing}")
        names = ["llr"] + [name for name, present in self.present.items() if present]
        if commits:
            names.append("commit")
        for name in names:
            errors += match_stream(name, items, self.starts, self.events[name])
        return errors


class TopTrace:
    """CoreTrace on the core instance of a top, matched with the decodes the environment expects.

    The environment calls expect() for every job the core is to decode, in the order it hands them over,
    and check() once the jobs are done. Tokens are matched with expectations by key (tag and candidate)
    when the expectation has one, and in order otherwise.
    """

    # a decode that ended this close to a reset may still owe its last trace events
    RESET_MARGIN = 16

    def __init__(self, dut, leaves):
        self.dut = dut
        self.core = dut.u_core
        self.leaves = leaves
        self.trace = CoreTrace(self.core, tokens=True)
        self.expected = []
        self.closed_errors = []
        self.task = cocotb.start_soon(self._run())

    def expect(self, result, label, key=None):
        list_size = result.decode.pm.shape[1]
        self.expected.append((key, TraceJob(result, list_size, self.leaves, label=label)))

    async def _run(self):
        clock = self.dut.clk
        rst_n = self.dut.rst_n
        cycle = 0
        in_reset = False
        while True:
            await FallingEdge(clock)
            cycle += 1
            if not int(rst_n.value):
                if not in_reset:
                    self._close(cycle)
                in_reset = True
                continue
            in_reset = False
            self.trace.sample(cycle)

    def _close(self, cycle):
        """A reset ends the decodes in flight, and the environment drops the jobs it had queued, so we check
        what was seen up to here and start afresh."""
        if self.trace.tokens:
            self.closed_errors += self._compare(reset_cycle=cycle)
        self.trace = CoreTrace(self.core, tokens=True)
        self.expected = []

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _items(self, errors, reset):
        waiting = list(self.expected)
        items = []
        for cycle, token in self.trace.tokens:
            key = (token["tag"], token["cand"])
            index = next((i for i, (want, _) in enumerate(waiting) if want is None or want == key), None)
            if index is None:
                errors.append(f"trace: job token at cycle {cycle} (tag {token['tag']}, candidate {token['cand']}, "
                              f"K {token['k']}, E {token['e']}) matches no expected decode")
                return None
            _, item = waiting.pop(index)
            code = item.code
            seen = (token["k"], token["e"], 1 << token["list_log2"])
            if seen != (code.k_size, code.e_size, item.list_size):
                errors.append(f"trace: job token at cycle {cycle} has (K, E, L) {seen}, expected "
                              f"{item.describe()}")
                return None
            items.append(item)
        if not reset:
            for _, item in waiting:
                errors.append(f"trace: no job token for {item.describe()}")
        return items

    def _compare(self, reset_cycle=None):
        errors = []
        if not self.trace.has_trace:
            return self.trace.stream_errors([], require_trace=True)
        items = self._items(errors, reset_cycle is not None)
        if items is None:
            return errors
        if reset_cycle is None:
            if len(self.trace.starts) != len(items):
                errors.append(f"trace: {len(self.trace.starts)} decode starts for {len(items)} job tokens")
        else:
            complete = len([end for end, _ in self.trace.ends if end + self.RESET_MARGIN < reset_cycle])
            for item in items[complete:]:
                item.cut_short()
            items = items[: len(self.trace.starts)]
        counts = ", ".join(f"{len(events)} {name}" for name, events in self.trace.events.items() if events)
        ending = "up to a reset" if reset_cycle is not None else "to the end"
        cocotb.log.info(f"trace {ending}: {len(items)} jobs, {sum(item.terminated for item in items)} "
                        f"early-terminated or cut by the reset, events compared: {counts}")
        return errors + self.trace.stream_errors(items, require_trace=True)

    def check(self):
        """Error lines of the trace comparison of every job handed to the core so far."""
        return self.closed_errors + self._compare()
