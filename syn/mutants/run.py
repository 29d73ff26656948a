#!/usr/bin/env python3
"""Applies each mutant of doc/mutants.rst to a copy of the tree and runs its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

ROOT = draw.ROOT
WORK = ROOT / "build" / "mutants"
# the test runners find their sources relative to their own files, so a copy of these is a whole tree
TREE = ["rtl", "dv", "syn", "sw", "Makefile", "pytest.ini"]

# Verilator and C++ errors only appear while building, never in simulation
BUILD_ERROR = re.compile(r"%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:|make(\[\d+\])?: \*\*\* .*Error",
                         re.MULTILINE)
ASSERTION = re.compile(r"Assertion failed in ([^\s:]+)")
WATCHDOG = re.compile(r"watchdog", re.IGNORECASE)
KNOWN_ISSUE = "known issue"
# test files whose rows take longest, longest first
LONG_TESTS = ["dv/tests/", "dv/unit/dl_frontend/", "dv/unit/ul_frontend/", "dv/unit/core/"]
# a corrected test choice is noted after the outcome and kept across runs
CORRECTION = re.compile(r"; (test corrected\b.*)$")


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in TREE:
        source = ROOT / name
        if not source.exists():
            raise FileNotFoundError(f"{name} is missing from the repository")
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore)
        else:
            shutil.copy2(source, destination / name)


class LineGone(LookupError):
    pass


def find_line(lines, row):
    """Index of the row's line in lines and a note when it moved; raises LineGone or LookupError."""
    occurrence, count = draw.parse_occurrence(row["occurrence"])
    matches = draw.matching_lines(lines, row["old"])
    if not matches:
        raise LineGone(f"line gone from {row['file']}")
    if len(matches) != count:
        places = ", ".join(str(number + 1) for number in matches)
        raise LookupError(f"the old text is on {len(matches)} lines of {row['file']} ({places}), "
                          f"the row says {row['occurrence']}")
    index = matches[occurrence - 1]
    return index, "" if index + 1 == row["line"] else f"line moved to {index + 1}"


def resolve(row):
    """The row's line number in the repository; raises LookupError as find_line does."""
    path = ROOT / row["file"]
    if not path.is_file():
        raise LineGone(f"{row['file']} is gone")
    index, _ = find_line(path.read_text().splitlines(), row)
    return index + 1


def apply(row, tree):
    """Writes the mutant into the copy; returns a note, or raises LookupError when the line is not found once."""
    path = tree / row["file"]
    if not path.is_file():
        raise LineGone(f"{row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    index, note = find_line(lines, row)
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return note


def junit_counts(path):
    root = ElementTree.parse(path).getroot()
    suites = [root] if root.tag == "testsuite" else root.findall("testsuite")
    counts = {key: sum(int(suite.get(key, 0)) for suite in suites) for key in ("tests", "failures", "errors", "skipped")}
    return counts


def build_logs(tree):
    text = ""
    for log in (tree / "build").rglob("build.log"):
        text += log.read_text(errors="replace")
    return text


def kill_reason(output):
    assertion = ASSERTION.search(output)
    if assertion:
        return f"assertion in {assertion.group(1)}"
    if WATCHDOG.search(output):
        return "cycle watchdog"
    return "test failed"


def run_test(row, tree, log, timeout):
    """Runs the row's test in the tree and returns its outcome and a detail."""
    environment = dict(os.environ, TMPDIR="/tmp")
    for name in ("LMT_BUILD", "LMT_RTL_ROOT", "PYTEST_ADDOPTS"):
        environment.pop(name, None)
    junit = tree / "junit.xml"
    # -x ends the run at the first failing case, which already kills the mutant
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-rfE", "-x",
               f"--junitxml={junit}", row["test"]]
    with log.open("w") as stream:
        process = subprocess.Popen(command, cwd=tree, env=environment, stdout=stream, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timed out", f"no result within {timeout} s"
    output = log.read_text(errors="replace")
    if not junit.is_file():
        return "no result", f"pytest exited with {process.returncode} and wrote no result file"
    counts = junit_counts(junit)
    if counts["tests"] == 0:
        return "no result", "the test id selected no test"
    if counts["failures"] + counts["errors"] == 0:
        if counts["skipped"]:
            return "no result", "the test is skipped or expected to fail"
        return "survived", ""
    if BUILD_ERROR.search(output) or BUILD_ERROR.search(build_logs(tree)):
        return "does not build", ""
    return "killed", kill_reason(output + build_logs(tree))


def run_row(row, timeout, baseline=False):
    name = "baseline_" + re.sub(r"\W+", "_", row["test"]) if baseline else row["id"]
    folder = WORK / name
    tree = folder / "tree"
    start = time.monotonic()
    copy_tree(tree)
    note = ""
    if not baseline:
        # the rows were checked against the tree before the run, so this only catches an edit during it
        try:
            note = apply(row, tree)
        except LookupError as error:
            return row, "not applied", str(error), 0.0
    outcome, detail = run_test(row, tree, folder / "pytest.log", timeout)
    detail = "; ".join(part for part in (detail, note) if part)
    seconds = time.monotonic() - start
    # a passing copy is not needed again, a failing one is kept for its logs
    if outcome in ("survived",) or baseline:
        shutil.rmtree(tree / "build", ignore_errors=True)
    return row, outcome, detail, seconds


def result_text(outcome, detail, previous):
    """Result cell of a row; a waiver, equivalence or known-issue note on a survivor is kept."""
    if outcome in ("survived", "timed out") and previous.startswith(KNOWN_ISSUE):
        return previous
    if outcome == "not applied":
        return previous
    if outcome == "survived" and re.search(r"\b(waived|equivalent)\b", previous):
        return previous
    if outcome in ("does not build", "line gone"):
        return f"{outcome}, leaves the table" + (f" ({detail})" if detail else "")
    correction = CORRECTION.search(previous)
    return outcome + (f" ({detail})" if detail else "") + (f"; {correction.group(1)}" if correction else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="*", help="run only these rows, for example M03 M17")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one test, in seconds")
    parser.add_argument("--baseline", action="store_true",
                        help="run each named test once on an unchanged copy; every one must pass")
    parser.add_argument("--no-update", action="store_true", help="leave the result column as it is")
    parser.add_argument("--lines", action="store_true", help="print the line that each row finds and run nothing")
    args = parser.parse_args()

    if not draw.TABLE.is_file():
        sys.exit("run.py: doc/mutants.rst is missing; draw the lines first")
    rows, seeds = draw.read_table()
    selected = [row for row in rows
                if (not args.ids or row["id"] in args.ids) and (not args.units or row["unit"] in args.units)
                and "leaves the table" not in row["result"]]
    if args.ids and len(selected) != len(set(args.ids)):
        sys.exit("run.py: some ids are not in the table or have left it")
    if not selected:
        sys.exit("run.py: no rows selected")

    # every row must find exactly its own line before any copy is made
    gone = []
    unresolved = []
    for row in [] if args.baseline else selected:
        try:
            number = resolve(row)
        except LineGone as error:
            gone.append(row["id"])
            row["result"] = result_text("line gone", str(error), row["result"])
            print(f"{row['id']} {row['where']:32} {row['result']}")
            continue
        except LookupError as error:
            unresolved.append(row["id"])
            print(f"{row['id']} {row['where']:32} not applied: {error}")
            continue
        if args.lines:
            print(f"{row['id']} {row['file'] + ':' + str(number):32} {row['occurrence']:7}  {row['old']}")
    if gone and not args.lines and not args.no_update:
        draw.write_table(rows, seeds)
    if gone:
        print(f"run.py: FAILED, line gone from the RTL, so the row leaves the table: {' '.join(gone)}")
    if unresolved:
        print("run.py: FAILED, the old text is not on the number of lines that the occurrence column says, "
              f"so the row must be checked by hand: {' '.join(unresolved)}")
    if args.lines or gone or unresolved:
        sys.exit(1 if gone or unresolved else 0)

    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    if args.baseline:
        tests = sorted({row["test"] for row in selected})
        jobs = [{"id": "baseline", "test": test} for test in tests]
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda row: run_row(row, args.timeout, baseline=True), jobs))
        failed = 0
        for row, outcome, detail, seconds in results:
            passed = outcome == "survived"
            failed += not passed
            print(f"{'pass' if passed else 'FAIL'} {seconds:6.0f} s  {row['test']}" + ("" if passed else f"  {outcome} {detail}"))
        print(f"run.py: baseline of {len(tests)} tests in {time.monotonic() - start:.0f} s")
        sys.exit(1 if failed else 0)

    # Rows likely to run longest start first, so that no long row is left for the end. A row that
    # survived before runs its whole test, where a killed row stops at its first failure, and whole
    # tops and the frontends simulate the most. The builds come mostly from ccache, which the test
    # stage has filled, because the copies generate the same C++ as the tree.
    def rank(row):
        survivor = re.search(r"\b(waived|equivalent|survived)\b|^known issue", row["result"]) is not None
        family = next((index for index, prefix in enumerate(LONG_TESTS) if row["test"].startswith(prefix)),
                      len(LONG_TESTS))
        return not survivor, family

    order = sorted(selected, key=rank)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        finished = {row["id"]: result for row, result in zip(order, pool.map(lambda row: run_row(row, args.timeout), order))}
    results = [finished[row["id"]] for row in selected]

    counts = {}
    unaddressed = []
    known = []
    waived = 0
    for row, outcome, detail, seconds in results:
        row["result"] = result_text(outcome, detail, row["result"])
        counts[outcome] = counts.get(outcome, 0) + 1
        text = row["result"]
        # a listed known issue does not fail the run, but it counts as a waiver
        if outcome in ("survived", "timed out") and text.startswith(KNOWN_ISSUE):
            known.append(row["id"])
            waived += 1
            text = f"{outcome}, {text}"
        elif outcome == "survived" and "waived" in text:
            waived += 1
        elif outcome in ("survived", "timed out", "no result") and "equivalent" not in text:
            unaddressed.append(row["id"])
        print(f"{row['id']} {seconds:6.0f} s  {row['where']:32} {row['class']:8} {text}")
    if not args.no_update:
        draw.write_table(rows, seeds)

    print(f"run.py: {len(results)} mutants in {time.monotonic() - start:.0f} s: "
          + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    if known:
        print(f"run.py: known issues, counted as waivers: {' '.join(known)}")
    if waived > 2:
        print(f"run.py: FAILED, {waived} survivors are waived and at most two may be")
    if unaddressed:
        print(f"run.py: FAILED, not killed and neither waived nor proved equivalent: {' '.join(unaddressed)}")
    if counts.get("not applied"):
        print("run.py: FAILED, a row did not find its line in its copy, so the RTL changed during the run")
    sys.exit(1 if unaddressed or waived > 2 or counts.get("no result") or counts.get("not applied") else 0)


if __name__ == "__main__":
    main()
