#!/usr/bin/env python3
"""Applies each deliberate test bug of syn/planted/bugs.toml to a copy of the tree and runs its test."""

import argparse
import importlib.util
import re
import shutil
import sys
import time
import tomllib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "bugs.toml"
WORK = ROOT / "build" / "planted"
FIELDS = ("id", "file", "change", "test", "check", "old", "new")

# the mutant runner's tree copy and test run, so both judge a failure alike
_spec = importlib.util.spec_from_file_location("mutant_run", ROOT / "syn" / "mutants" / "run.py")
mutant_run = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(mutant_run)

# what each line of a failing case's report is, first match wins
PROBLEM_KINDS = [
    ("assertion", re.compile(r"Assertion failed in ([^\s:]+)")),
    ("cycle watchdog", re.compile(r"watchdog", re.IGNORECASE)),
    ("trace {}", re.compile(r"^\[\w+\] .*?: (llr|sel|leaf|crc|commit) (?:at leaf|stream ends)")),
    ("trace pairing", re.compile(r"^trace: ")),
]
PROBLEM_COUNT = re.compile(r"(\d+) problem\(s\):")


def read_table(path):
    rows = tomllib.loads(path.read_text()).get("bug", [])
    for row in rows:
        missing = [name for name in FIELDS if not row.get(name)]
        if missing:
            sys.exit(f"run.py: {row.get('id', 'a row')} of {path.name} lacks {' '.join(missing)}")
    return rows


def normalized(line):
    return " ".join(line.split())


def apply(row, tree):
    """Replaces the row's old lines by its new text; returns the line numbers, or raises LookupError.

    old and new are one text each, or lists of texts applied in turn.
    """
    path = tree / row["file"]
    if not path.is_file():
        raise LookupError(f"{row['file']} is gone")
    olds, news = row["old"], row["new"]
    if isinstance(olds, str):
        olds, news = [olds], [news]
    if len(olds) != len(news):
        raise LookupError(f"{len(olds)} old texts and {len(news)} new texts")
    lines = path.read_text().splitlines(keepends=True)
    numbers = []
    for old_text, new_text in zip(olds, news):
        old = [normalized(line) for line in old_text.strip("\n").splitlines()]
        found = [start for start in range(len(lines) - len(old) + 1)
                 if all(normalized(lines[start + k]) == old[k] for k in range(len(old)))]
        if len(found) != 1:
            raise LookupError(f"an old text occurs {len(found)} times in {row['file']}, expected once")
        start = found[0]
        lines[start:start + len(old)] = [new_text.strip("\n") + "\n"]
        numbers.append(str(start + 1))
    path.write_text("".join(lines))
    return ",".join(numbers)


def simulation_logs(tree):
    return "".join(log.read_text(errors="replace") for log in sorted((tree / "build").glob("*/logs/*.log")))


def problems(text):
    """The problem lines of the testbench's final report, and the kinds of check that fired, in order."""
    lines = text.splitlines()
    found = []
    for index, line in enumerate(lines):
        count = PROBLEM_COUNT.search(line)
        if count:
            # the report lists at most 20 problems, one a line
            found = [entry.strip() for entry in lines[index + 1:index + 1 + min(int(count.group(1)), 20)]]
            break
    assertion = PROBLEM_KINDS[0][1].search(text)
    if assertion:
        found.insert(0, assertion.group(0))
    kinds = []
    for line in found:
        kind = "record or register check"
        for name, pattern in PROBLEM_KINDS:
            match = pattern.search(line)
            if match:
                kind = name.format(*match.groups()) if "{}" in name else name
                break
        kinds.append(kind)
    return found, kinds


def run_row(row, timeout, baseline=False):
    folder = WORK / (f"baseline_{row['id']}" if baseline else row["id"])
    tree = folder / "tree"
    start = time.monotonic()
    mutant_run.copy_tree(tree)
    where = ""
    if not baseline:
        try:
            where = f"{row['file']}:{apply(row, tree)}"
        except LookupError as error:
            return row, "not applied", str(error), [], [], time.monotonic() - start
    outcome, detail = mutant_run.run_test(row, tree, folder / "pytest.log", timeout)
    text = (folder / "pytest.log").read_text(errors="replace") + simulation_logs(tree)
    found, kinds = problems(text) if outcome == "killed" else ([], [])
    if outcome == "killed" and not baseline:
        outcome = "caught" if re.search(row["check"], text, re.MULTILINE) else "failed otherwise"
    detail = "; ".join(part for part in (detail, where) if part)
    # the logs of an expected outcome are kept, its top builds are not
    if outcome in ("caught", "survived"):
        for build in (tree / "build").glob("sim_*"):
            if build.is_dir():
                shutil.rmtree(build, ignore_errors=True)
    return row, outcome, detail, found, kinds, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="*", help="run only these rows, for example P01")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test, in seconds")
    parser.add_argument("--baseline", action="store_true",
                        help="run each row's test on an unchanged copy instead; every one must pass")
    args = parser.parse_args()

    rows = read_table(args.table)
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    if args.ids and len(selected) != len(set(args.ids)):
        sys.exit(f"run.py: some ids are not in {args.table.name}")
    if not selected:
        sys.exit("run.py: no rows selected")

    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, args.timeout, args.baseline), selected))

    failed = []
    for row, outcome, detail, found, kinds, seconds in results:
        wanted = "survived" if args.baseline else "caught"
        if outcome != wanted:
            failed.append(row["id"])
        shown = "test passed" if args.baseline and outcome == "survived" else outcome
        print(f"{row['id']} {seconds:6.0f} s  {'pass' if outcome == wanted else 'FAIL'}  {shown}"
              + (f" ({detail})" if detail else "") + f"  {row['test']}")
        if found:
            print(f"    first problem: {found[0]}")
            order = []
            for kind in kinds:
                if kind not in order:
                    order.append(kind)
            print("    checks that fired, in report order: "
                  + ", ".join(f"{kind} ({kinds.count(kind)})" for kind in order))
        if outcome == "failed otherwise":
            print(f"    the test failed without matching: {row['check']}")
    print(f"run.py: {len(results)} {'baselines' if args.baseline else 'planted bugs'} in "
          f"{time.monotonic() - start:.0f} s" + (f", FAILED: {' '.join(failed)}" if failed else ", all as expected"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
