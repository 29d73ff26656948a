#!/usr/bin/env python3
"""Draws RTL lines for mutation and writes the mutant table doc/mutants.rst."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "doc" / "mutants.rst"
RANDOM_SOURCE = ROOT / "build" / "mutants" / "random_source.bin"
FIRST_SEED = 1

# seeds that draw only from the files of one revision, which the earlier
# draws could not reach
SEED_FILES = {5: ("lmt_core_dispatch.sv", "lmt_llr_port.sv")}

# seeds that draw only from the lines that a revision added or changed since
# the named commit, each with the test that exercises that revision, or with
# one such test per file where no one test reaches all its files (a file not
# named keeps its unit's test)
SEED_SINCE = {
    6: ("d796514", "bit-flip retry", "dv/unit/core/test_core.py::test_core_retry"),
    7: ("f481626", "wide row gather", {
        "lmt_rate_recovery.sv": "dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery[1]",
        "lmt_ram_2p.sv": "dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[2p_read_a]",
        "lmt_ch_mem.sv": "dv/unit/ch_mem/test_ch_mem_lanes.py::test_ch_mem_lanes[random_traffic-1024-16]",
        "lmt_ch_pack.sv": "dv/unit/ch_mem/test_ch_mem_lanes.py::test_ch_mem_lanes[random_traffic-1024-16]",
        "lmt_ch_slice.sv": "dv/unit/ch_mem/test_ch_mem_lanes.py::test_ch_mem_lanes[random_traffic-1024-16]",
    }),
}

# packages only declare, so they have no statements to mutate
PACKAGES = {"lmt_pkg.sv", "lmt_dl_pkg.sv", "lmt_ul_pkg.sv", "lmt_ilv_pkg.sv", "lmt_leaf_pkg.sv"}

# unit of each file and the test that runs it
CODE_CTOR = ("code_ctor", "dv/unit/code_ctor/test_code_ctor.py::test_code_ctor")
RATE_RECOVERY = ("rate_recovery", "dv/unit/rate_recovery/test_rate_recovery.py::test_rate_recovery")
CRC_RESULT = ("crc_result", "dv/unit/crc_result/test_crc_result.py::test_crc_result")
CORE = ("core", "dv/unit/core/test_core.py::test_core_random")
DL_FRONTEND = ("dl_frontend", "dv/unit/dl_frontend/test_dl_frontend.py::test_dl_frontend")
UL_FRONTEND = ("ul_frontend", "dv/unit/ul_frontend/test_ul_frontend.py::test_ul_frontend")
# units that act only above list size 1 or with multi-bit leaves
CORE_LIST = ("core", "dv/unit/core/test_core.py::test_core_list[special_leaves_l8-512-special]")
SURVIVOR_SEL = ("survivor_sel", "dv/unit/survivor_sel/test_survivor_sel.py::test_survivor_sel[random_lists]")
LEAF = ("leaf", "dv/unit/leaf/test_leaf.py::test_leaf_reduce")
CH_MEM = ("ch_mem", "dv/unit/ch_mem/test_ch_mem.py::test_ch_mem")
UNITS = {
    "lmt_code_ctor.sv": CODE_CTOR,
    "lmt_code_params.sv": CODE_CTOR,
    "lmt_info_walk.sv": CODE_CTOR,
    "lmt_info_scan.sv": CODE_CTOR,
    "lmt_crc_cols.sv": ("code_ctor", "dv/unit/code_ctor/test_code_ctor.py::test_crc_cols"),
    "lmt_crc_cols_ctrl.sv": ("code_ctor", "dv/unit/code_ctor/test_code_ctor.py::test_crc_cols"),
    "lmt_rom.sv": CODE_CTOR,
    "lmt_rate_recovery.sv": RATE_RECOVERY,
    "lmt_fifo.sv": RATE_RECOVERY,
    "lmt_crc_unit.sv": CRC_RESULT,
    "lmt_crc_min_tree.sv": CRC_RESULT,
    "lmt_result_writer.sv": CRC_RESULT,
    "lmt_rw_trace.sv": CRC_RESULT,
    "lmt_rw_compact.sv": CRC_RESULT,
    "lmt_rw_payload.sv": CRC_RESULT,
    "lmt_core_idle.sv": CORE,
    "lmt_core.sv": CORE,
    "lmt_tree_seq.sv": CORE,
    "lmt_pe_array.sv": CORE,
    "lmt_llr_mem.sv": CORE,
    "lmt_llr_ctrl.sv": CORE,
    "lmt_llr_slice.sv": CORE,
    "lmt_psum.sv": CORE,
    "lmt_psum_slot.sv": CORE,
    "lmt_psum_ptr.sv": CORE,
    "lmt_psum_log.sv": CORE,
    "lmt_msg_rows.sv": ("msg_rows", "dv/unit/msg_rows/test_msg_rows.py::test_msg_rows"),
    "lmt_ch_mem.sv": CH_MEM,
    "lmt_ch_pack.sv": CH_MEM,
    "lmt_ch_slice.sv": CH_MEM,
    "lmt_pm_ctrl.sv": CORE_LIST,
    "lmt_pm_unit.sv": CORE_LIST,
    "lmt_pm_lane.sv": CORE_LIST,
    "lmt_pm_commit.sv": CORE_LIST,
    "lmt_path_mgr.sv": CORE_LIST,
    "lmt_flip_list.sv": CORE_LIST,
    "lmt_child_sort.sv": SURVIVOR_SEL,
    "lmt_survivor_sel.sv": SURVIVOR_SEL,
    "lmt_leaf_reduce.sv": LEAF,
    "lmt_leaf_group.sv": LEAF,
    "lmt_leaf_fold.sv": LEAF,
    "lmt_leaf_eval.sv": ("leaf", "dv/unit/leaf/test_leaf.py::test_leaf_eval"),
    "lmt_sched_build.sv": CODE_CTOR,
    "lmt_ilv_geom.sv": RATE_RECOVERY,
    "lmt_dl.sv": DL_FRONTEND,
    "lmt_csr_dl.sv": DL_FRONTEND,
    "lmt_llr_ingest.sv": DL_FRONTEND,
    "lmt_search_ctrl.sv": DL_FRONTEND,
    "lmt_search_cand.sv": DL_FRONTEND,
    "lmt_search_order.sv": DL_FRONTEND,
    "lmt_search_issue.sv": DL_FRONTEND,
    "lmt_search_rec.sv": DL_FRONTEND,
    "lmt_search_dup.sv": DL_FRONTEND,
    "lmt_core_dispatch.sv": ("core_dispatch", "dv/unit/core_dispatch/test_core_dispatch.py::test_core_dispatch"),
    "lmt_llr_port.sv": DL_FRONTEND,
    "lmt_ul_fetch.sv": UL_FRONTEND,
    "lmt_ul_writeback.sv": UL_FRONTEND,
    "lmt_csr_ul.sv": UL_FRONTEND,
    "lmt_axi_mgr.sv": UL_FRONTEND,
    "lmt_llr_buffer.sv": UL_FRONTEND,
    "lmt_reset_sync.sv": UL_FRONTEND,
    "lmt_ul.sv": ("ul_top", "dv/tests/test_ul_jobs.py::test_ul_jobs[firmware_example]"),
    "lmt_ram_1p.sv": ("ram_wrappers", "dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[1p]"),
    "lmt_ram_2p.sv": ("ram_wrappers", "dv/unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[2p]"),
}

# statement forms, on one line with any trailing comment removed
NAME = r"[A-Za-z_]\w*(?:\[[^;=]*?\])*(?:\.[A-Za-z_]\w*(?:\[[^;=]*?\])*)*"
ASSIGN = re.compile(rf"^(?P<head>\s*assign\s+(?P<lhs>{NAME})\s*=\s*)(?P<rhs>.*);$")
NONBLOCKING = re.compile(rf"^(?P<head>\s*(?P<lhs>{NAME})\s*<=\s*)(?P<rhs>.*);$")
BLOCKING = re.compile(rf"^(?P<head>\s*(?P<lhs>{NAME})\s*=\s*)(?P<rhs>.*);$")
IF = re.compile(r"^(?P<head>\s*(?:end\s+)?(?:else\s+)?if\s*\()")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|"
                         r"inout|genvar|for|case|unique|priority|return|automatic|static|const)\b")

# names that mark a line as control: state, handshakes, counters and enables
CONTROL = re.compile(r"state|fsm|valid|ready|_en\b|_en_|enable|_we\b|cnt|count|busy|done|start|_go\b|go_|"
                     r"req|ack|grant|full|empty|pend|last|stall|idle|run|halt|err|irq|ptr|credit|fire|push|"
                     r"pop|phase|step|first|flag|kill|stop|bound|ended|missing|released|elig|stale|active|"
                     r"issue|head|tail|wait|hold|restart|abort|drain|doorbell|_cmd|mode")

STATEMENT_ENDS = (";", "begin", "else", "endcase", "endfunction", "endgenerate", "endmodule", ")")


def strip_comment(text):
    return text.split("//")[0].rstrip()


def matching_lines(lines, text):
    """Indices of the lines whose code, without its comment, is text."""
    return [number for number, line in enumerate(lines) if strip_comment(line).strip() == text]


def parse_occurrence(text):
    """(k, n) of an occurrence cell such as "2 of 3"."""
    match = re.fullmatch(r"(\d+) of (\d+)", text.strip())
    if not match or not 1 <= int(match.group(1)) <= int(match.group(2)):
        raise LookupError(f"occurrence {text!r} is not of the form 'k of n' with 1 <= k <= n")
    return int(match.group(1)), int(match.group(2))


def matching_paren(text, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def top_level_ternary(text):
    """Positions of a single top-level '?' and its ':' in text, or None."""
    depth = 0
    question = None
    colon = None
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "?":
            if question is not None:
                return None
            question = index
        elif depth == 0 and char == ":" and question is not None and colon is None:
            colon = index
    if question is None or colon is None:
        return None
    return question, colon


# operators in the order they are tried: name, pattern, replacement
BINARY = [
    ("eq-to-ne", re.compile(r" == "), " != "),
    ("ne-to-eq", re.compile(r" != "), " == "),
    ("and-to-or", re.compile(r" && "), " || "),
    ("or-to-and", re.compile(r" \|\| "), " && "),
    ("lt-to-le", re.compile(r" < "), " <= "),
    ("le-to-lt", re.compile(r" <= "), " < "),
    ("gt-to-ge", re.compile(r" > "), " >= "),
    ("ge-to-gt", re.compile(r" >= "), " > "),
    ("add-to-sub", re.compile(r" \+ "), " - "),
    ("sub-to-add", re.compile(r" - "), " + "),
]
STUCK = [
    ("stuck-at-0", re.compile(r"1'b1"), "1'b0"),
    ("stuck-at-1", re.compile(r"1'b0"), "1'b1"),
]


def constant_positions(text):
    """Positions inside bit selects and width casts, where an operator only changes a constant."""
    inside = set()
    stack = []
    for index, char in enumerate(text):
        if char in "([{":
            stack.append(index)
        elif char in ")]}" and stack:
            start = stack.pop()
            if char == "]" or (char == ")" and text[index + 1:index + 2] == "'"):
                inside.update(range(start, index + 1))
    return inside


def mutate_expression(text):
    """First operator that applies to an expression: (operator, new expression) or None."""
    constant = constant_positions(text)
    for name, pattern, replacement in BINARY:
        for match in pattern.finditer(text):
            if match.start() not in constant:
                return name, text[:match.start()] + replacement + text[match.end():]
    ternary = top_level_ternary(text)
    if ternary:
        question, colon = ternary
        first = text[question + 1:colon].strip()
        second = text[colon + 1:].strip()
        if first != second:
            return "swap-ternary", f"{text[:question + 1]} {second} : {first}"
    for name, pattern, replacement in STUCK:
        match = pattern.search(text)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None


def mutate_line(code):
    """(kind, name, operator, new code) for a statement line, or None."""
    if DECLARATION.match(code):
        return None
    match = IF.match(code)
    if match:
        open_at = match.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at is None:
            return None
        tail = code[close_at + 1:].strip()
        if tail not in ("", "begin") and not tail.startswith("begin :"):
            return None
        condition = code[open_at + 1:close_at]
        if "rst_n" in condition:
            return None
        mutated = mutate_expression(condition)
        if mutated:
            operator, new_condition = mutated
        else:
            operator, new_condition = "invert-condition", f"!({condition})"
        return "if", condition, operator, code[:open_at + 1] + new_condition + code[close_at:]
    for kind, pattern in (("assign", ASSIGN), ("nonblocking", NONBLOCKING), ("blocking", BLOCKING)):
        match = pattern.match(code)
        if not match:
            continue
        lhs = match.group("lhs")
        if lhs.startswith("unused"):
            return None
        rhs = match.group("rhs")
        mutated = mutate_expression(rhs)
        if mutated:
            operator, new_rhs = mutated
        elif kind == "nonblocking" and rhs.strip() != lhs:
            operator, new_rhs = "hold", lhs
        elif rhs.strip() not in ("'0", "0"):
            operator, new_rhs = "stuck-at-zero", "'0"
        else:
            return None
        return kind, lhs, operator, match.group("head") + new_rhs + ";"
    return None


def candidates():
    """Every mutable statement line of the unit modules."""
    found = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in PACKAGES:
            continue
        if path.name not in UNITS:
            sys.exit(f"draw.py: {path.name} has no unit, add it to UNITS")
        lines = path.read_text().splitlines()
        previous = ";"
        for number, line in enumerate(lines, start=1):
            code = strip_comment(line)
            if not code.strip():
                continue
            # a continuation line of a longer statement is never drawn
            continued = not (previous.endswith(STATEMENT_ENDS) or re.search(r"\bend\b(\s*:\s*\w+)?$", previous)
                             or previous.endswith(":"))
            previous = code.strip()
            if continued or not code.endswith((";", "begin", ")")):
                continue
            mutated = mutate_line(code)
            if not mutated:
                continue
            kind, subject, operator, new_code = mutated
            control = kind == "if" or bool(CONTROL.search(subject.lower()))
            unit, test = UNITS[path.name]
            same = matching_lines(lines, code.strip())
            found.append({
                "file": f"rtl/{path.name}",
                "line": number,
                "occurrence": f"{same.index(number - 1) + 1} of {len(same)}",
                "unit": unit,
                "class": "control" if control else "datapath",
                "operator": operator,
                "old": code.strip(),
                "new": new_code.strip(),
                "test": test,
                "result": "not run",
            })
    return found


def changed_lines(commit):
    """(file, line) of every RTL line added or changed since commit."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", commit, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[len("+++ b/"):] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            added = re.search(r"\+(\d+)(?:,(\d+))?", line)
            start, count = int(added.group(1)), int(added.group(2) or 1)
            changed.update((path, number) for number in range(start, start + count))
    return changed


def random_source(seed):
    """A fixed byte stream for shuf, so the same seed draws the same lines."""
    RANDOM_SOURCE.parent.mkdir(parents=True, exist_ok=True)
    with RANDOM_SOURCE.open("wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"lumut-scl mutants {seed} {counter}".encode()).digest())
    return RANDOM_SOURCE


def shuf(keys, count, source):
    if count > len(keys):
        sys.exit(f"draw.py: asked for {count} lines from a pool of {len(keys)}")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(pool, count, seed):
    """count lines from pool with shuf, half of them control."""
    source = random_source(seed)
    chosen = []
    for kind, share in (("control", count // 2), ("datapath", count - count // 2)):
        keyed = {f"{row['file']}:{row['line']}": row for row in pool if row["class"] == kind}
        chosen += [keyed[key] for key in shuf(sorted(keyed), share, source)]
    return sorted(chosen, key=lambda row: (row["file"], row["line"]))


# table
COLUMNS = ["Id", "Line", "Occurrence", "Unit", "Class", "Operator", "Old text", "New text", "Test", "Result"]
KEYS = ["id", "where", "occurrence", "unit", "class", "operator", "old", "new", "test", "result"]
LITERAL = {"old", "new", "test"}

HEADER = """\
Mutants
=======

Every row of this table is a deliberate test bug: a one-line fault applied to a copy of the RTL under
build/mutants/, never to the product, to show that the named test notices it.

The lines were drawn with ``shuf`` by syn/mutants/draw.py, half in control logic (state machines,
handshakes, counters and enables, and every ``if`` condition) and half in the datapath, from the statement
lines of every module in rtl/ except the packages, the generated tables and the bound checkers.{scope} The script
feeds ``shuf --random-source`` a byte stream made from SHA-256 of a fixed seed ({seeds}), so the same RTL
and the same GNU coreutils ({coreutils}) draw the same lines again. Each line gets the first operator of a
fixed list that applies to it: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` and ``<=``
swapped (likewise ``>`` and ``>=``), binary ``+`` and ``-`` swapped, the arms of a top-level ternary
swapped, ``1'b0`` and ``1'b1`` swapped, then an ``if`` condition inverted, a register made to hold its
value (its right-hand side replaced by its own left-hand side) or a combinational value stuck at zero.

``make mutants`` (syn/mutants/run.py) applies each row to its own copy and runs the named test against it.
A mutant is killed when the test fails in simulation: a scoreboard mismatch, an assertion or the cycle
watchdog. A build error and a wall-clock time-out are not kills. The table was written before the first
run. A row leaves it only if its mutant does not build or its line is gone from the RTL, and later draws
only add rows. At most two survivors may be waived, each with its reason in the result column. A survivor or
time-out whose result begins with "known issue" is listed with its reason and the test that would kill it. It
does not fail the run, but it counts as one of the two waivers. No row is a known issue. A test column
may be corrected when the row's test was the wrong pick, and the result
says so. It may also be narrowed to one case of its test when that case alone kills the row, which saves a
build, and the result says that too. The run of a row stops at its first failing case.

A row finds its line by the old text, with any comment ignored. The line column is only where the line was
when the row was drawn or last checked, and the run notes when the line has moved. The occurrence column
says which of the lines with that text in the file is meant, counted from the top (2 of 2 is the second of
two). Before any copy is made, ``make mutants`` checks every row against the RTL and fails when a row's text
is gone, and that row then leaves the table. It also fails when the text occurs a different number of times
than the occurrence column says, because an added or removed copy of the line could move the mutant to
another place. Such a row is checked by hand and its occurrence set again. ``syn/mutants/run.py --lines``
prints the line that every row finds and runs nothing.

A survivor whose result begins with "equivalent" has been proved to behave as the RTL at every output its
neighbours read, so no test can kill it. ``make mutant-proofs`` runs these proofs outside CI, one target for each row
(``make mutant-proofs-M17``). Each applies its row to a copy of the module file alone under
build/mutant-proofs/, with the module renamed, and proves the copy against the unchanged RTL with eqy. The row's
eqy file in formal/mutants/ (M17.eqy) builds a small wrapper twice, with the RTL module as gold and the mutant
copy as gate. A file beside it (M17.free.eqy) is a check of the same wrapper that must find the two builds
different, to show that the proof reaches the mutant and that its environment matters. A proof that fails, errs,
times out or stays undecided fails its target, as does a check that ends in anything but a difference, and the
row then goes back to a waiver with its reason.

"""


def cell(key, value):
    value = str(value)
    if key in LITERAL:
        return f"``{value}``"
    return value


def write_table(rows, seeds):
    coreutils = subprocess.run(["shuf", "--version"], capture_output=True, text=True).stdout.split("\n")[0]
    scope = "".join(f" Seed {seed} drew only from {' and '.join(SEED_FILES[seed])}, which were added after the"
                    f" earlier draws." for seed in seeds if seed in SEED_FILES)
    scope += "".join(f" Seed {seed} drew only from the lines that the {SEED_SINCE[seed][1]} revision added or"
                     f" changed since commit {SEED_SINCE[seed][0]}, each against the test of that revision"
                     + ("." if isinstance(SEED_SINCE[seed][2], str) else " that exercises its file.")
                     for seed in seeds if seed in SEED_SINCE)
    lines = [HEADER.format(seeds=", ".join(str(seed) for seed in seeds), coreutils=coreutils, scope=scope),
             ".. list-table::", "   :header-rows: 1", "", "   * - " + COLUMNS[0]]
    lines += [f"     - {column}" for column in COLUMNS[1:]]
    for row in rows:
        lines.append(f"   * - {cell(KEYS[0], row[KEYS[0]])}")
        lines += [f"     - {cell(key, row[key])}" for key in KEYS[1:]]
    TABLE.write_text("\n".join(lines) + "\n")


def read_table():
    """Rows and seeds of doc/mutants.rst."""
    text = TABLE.read_text()
    seeds = [int(seed) for seed in re.search(r"fixed seed \(([\d, ]+)\)", text).group(1).split(",")]
    rows = []
    current = None
    for line in text.splitlines():
        if line.startswith("   * - "):
            current = [line[len("   * - "):]]
            rows.append(current)
        elif line.startswith("     - ") and current is not None:
            current.append(line[len("     - "):])
    table = []
    for values in rows[1:]:
        row = {}
        for key, value in zip(KEYS, values):
            if key in LITERAL and value.startswith("``") and value.endswith("``"):
                value = value[2:-2]
            row[key] = value
        row["file"], row["line"] = row["where"].rsplit(":", 1)
        row["line"] = int(row["line"])
        table.append(row)
    return table, seeds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="lines to draw")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table with a new seed")
    parser.add_argument("--seed", type=int, default=FIRST_SEED)
    parser.add_argument("--list", action="store_true", help="print the pool and draw nothing")
    args = parser.parse_args()

    pool = candidates()
    if args.list:
        for row in pool:
            print(f"{row['file']}:{row['line']} {row['class']:8} {row['operator']:16} {row['old']}  ->  {row['new']}")
        print(f"{len(pool)} lines, {sum(row['class'] == 'control' for row in pool)} control")
        return

    if TABLE.exists() and not args.add:
        sys.exit("draw.py: doc/mutants.rst exists and the lines are drawn once; use --add with a new seed")
    rows, seeds = read_table() if args.add else ([], [])
    if args.seed in seeds:
        sys.exit(f"draw.py: seed {args.seed} was used already")
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [row for row in pool if (row["file"], row["old"]) not in taken]
    if args.seed in SEED_FILES:
        pool = [row for row in pool if Path(row["file"]).name in SEED_FILES[args.seed]]
    if args.seed in SEED_SINCE:
        commit, _, tests = SEED_SINCE[args.seed]
        changed = changed_lines(commit)
        pool = [dict(row, test=tests if isinstance(tests, str) else tests.get(Path(row["file"]).name, row["test"]))
                for row in pool if (row["file"], row["line"]) in changed]
    first = len(rows) + 1
    for index, row in enumerate(draw(pool, args.count, args.seed)):
        row["id"] = f"M{first + index:02d}"
        row["where"] = f"{row['file']}:{row['line']}"
        rows.append(row)
    write_table(rows, seeds + [args.seed])
    print(f"draw.py: {args.count} rows written to doc/mutants.rst")


if __name__ == "__main__":
    main()
