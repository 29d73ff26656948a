#!/usr/bin/env python3
"""Merges the top-level coverage data, reports line and branch coverage per RTL file and checks the cover points."""

import argparse
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
COVER_POINTS = ROOT / "dv" / "cover_points.txt"

# Line points are Verilator's v_line page: statement blocks, case items and
# elsif arms. Branch points are the arms of every decision: the v_branch page
# (if and else of each if, both arms of each ?:) plus the case items and
# if/else arms that Verilator files under v_line.
LINE_BRANCH_KINDS = ("if", "else", "elsif", "case")
POINT_KINDS = ("block", "if", "else", "elsif", "case", "cond_then", "cond_else")


def expected_cases(junit):
    """Data file names of every top-level case that ran, from the pytest report.

    The report may be of the whole suite, whose unit cases build no top and leave no data.
    """
    names = []
    for case in ElementTree.parse(junit).getroot().iter("testcase"):
        if case.find("skipped") is not None or not case.get("classname", "").startswith("dv.tests."):
            continue
        module = case.get("classname").rsplit(".", 1)[-1]
        name = case.get("name")
        if "[" not in name:
            continue
        names.append(f"{module}.{name[name.index('[') + 1:-1]}.dat")
    return names


def read_points(path):
    """Coverage points of a Verilator data file as (keys, count) pairs."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        text, _, count = line[3:].rpartition("' ")
        keys = {}
        for field in text.split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        points.append((keys, int(count)))
    return points


def read_exclusions():
    """Excluded points as {(file, line): [(entry, kind or None)]}, each entry the number and text of its line.

    A reason is required.
    """
    exclusions = defaultdict(list)
    if not EXCLUSIONS.is_file():
        return exclusions
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        location, _, rest = line.partition(" ")
        file, _, lines = location.partition(":")
        kind, _, reason = rest.strip().partition(" ")
        if kind not in POINT_KINDS:
            kind, reason = None, rest.strip()
        if not reason.strip() or not lines or not (ROOT / file).is_file():
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} needs an existing file:line and a reason")
        first, _, last = lines.partition("-")
        entry = (number, f"{location}{' ' + kind if kind else ''}")
        for source_line in range(int(first), int(last or first) + 1):
            exclusions[(file, source_line)].append((entry, kind))
    return exclusions


def read_cover_points():
    """Required cover points as {name: None, or the reason it is excluded}."""
    if not COVER_POINTS.is_file():
        sys.exit(f"coverage: FAILED, {COVER_POINTS.name} is missing")
    points = {}
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        name, _, rest = line.partition(" ")
        word, _, reason = rest.strip().partition(" ")
        if "." not in name or name in points or (rest and (word != "excluded" or not reason.strip())):
            sys.exit(f"coverage: {COVER_POINTS.name} line {number} needs one instance.label, "
                     "and after it nothing or 'excluded' and a reason")
        points[name] = reason.strip() if rest else None
    return points


def cover_point_name(keys):
    """instance.label of a cover property, from its hierarchy and label."""
    scope = keys.get("h", "").split(".")
    return f"{scope[-2] if len(scope) > 1 else '?'}.{keys.get('o', '')}"


def check_cover_points(user_points, data):
    """Writes cover_points.txt of the data folder and returns the problems found."""
    required = read_cover_points()
    problems = []
    rows = []
    for name in sorted(set(user_points) - set(required)):
        problems.append(f"cover point {name} is in the data but not in {COVER_POINTS.name}")
    for name, reason in required.items():
        if name not in user_points:
            problems.append(f"cover point {name} is listed but no build collected it")
            continue
        count = user_points[name]
        if reason is None:
            rows.append(f"{name:52} {count:10}" + ("" if count else "  MISSED"))
            if not count:
                problems.append(f"cover point {name} was never hit")
        else:
            rows.append(f"{name:52} {count:10}  excluded: {reason}" + ("  HIT" if count else ""))
            if count:
                problems.append(f"excluded cover point {name} was hit {count} times, so its exclusion is wrong")
    (data / "cover_points.txt").write_text("\n".join(rows) + "\n")
    return required, problems


def excluded_by(exclusions, source, line, kind):
    """The exclusions that match a point."""
    return [entry for entry, excluded_kind in exclusions.get((source, line), ()) if excluded_kind in (None, kind)]


def check_exclusions(exclusions, matched, hit_points):
    """Problems of the exclusions that match no point or match a point that was hit."""
    problems = []
    for entry in sorted({entry for targets in exclusions.values() for entry, _ in targets}):
        number, text = entry
        name = f"{EXCLUSIONS.name} line {number} ({text})"
        if entry not in matched:
            problems.append(f"exclusion {name} matches no line or branch point, so it is stale")
        elif entry in hit_points:
            problems.append(f"exclusion {name} matches a point that was hit ({', '.join(hit_points[entry])})")
    return problems


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "  n/a"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=Path, help="folder of the per-case .dat files")
    parser.add_argument("--junit", type=Path, help="pytest report; every case in it must have left its data")
    parser.add_argument("--min", type=float, default=0.0, help="fail when the total line or branch figure is lower")
    arguments = parser.parse_args()

    # data files
    files = sorted(arguments.data.glob("test_*.dat")) if arguments.data.is_dir() else []
    if not files:
        sys.exit(f"coverage: FAILED, no coverage data in {arguments.data}")
    if arguments.junit:
        if not arguments.junit.is_file():
            sys.exit(f"coverage: FAILED, pytest report {arguments.junit} is missing")
        missing = sorted(set(expected_cases(arguments.junit)) - {path.name for path in files})
        if missing:
            sys.exit("coverage: FAILED, no data from " + ", ".join(missing))

    # merge and annotate
    merged = arguments.data / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(arguments.data / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    # points per source location, summed over instances
    counts = defaultdict(int)
    user_points = defaultdict(int)
    for keys, count in read_points(merged):
        source = Path(keys.get("f", ""))
        if source.is_absolute() and source.is_relative_to(ROOT):
            source = source.relative_to(ROOT)
        source = source.as_posix()
        if keys.get("page", "").startswith("v_user"):
            user_points[cover_point_name(keys)] += count
            continue
        page = keys.get("page", "").split("/")[0]
        if page not in ("v_line", "v_branch"):
            continue
        # checkers are not design, and the SRAM macro models stand in for hard macros
        if not source.startswith("rtl/") or source.startswith("rtl/chk/"):
            continue
        counts[(source, int(keys.get("l", 0)), keys.get("n", ""), page, keys.get("o", ""))] += count
    if not counts:
        sys.exit(f"coverage: FAILED, {merged} holds no line or branch points of rtl/")

    # per file
    exclusions = read_exclusions()
    table = defaultdict(lambda: [0, 0, 0, 0])
    excluded = 0
    excluded_hit = 0
    matched = set()
    hit_points = defaultdict(list)
    missed_lines = []
    for (source, line, _, page, kind), count in sorted(counts.items()):
        entries = excluded_by(exclusions, source, line, kind)
        if entries:
            excluded += count == 0
            excluded_hit += count > 0
            matched.update(entries)
            if count:
                for entry in entries:
                    hit_points[entry].append(f"{source}:{line} {kind} {count} times")
            continue
        row = table[source]
        if page == "v_line":
            row[0] += count > 0
            row[1] += 1
        if page == "v_branch" or kind in LINE_BRANCH_KINDS:
            row[2] += count > 0
            row[3] += 1
        if not count:
            missed_lines.append(f"{source}:{line} {page} {kind}")
    total = [sum(row[index] for row in table.values()) for index in range(4)]

    report = [f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    for source, row in sorted(table.items()):
        report.append(f"{source:32} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1]):>6} "
                      f"{row[2]:6}/{row[3]:<6} {percent(row[2], row[3]):>6}")
    report.append(f"{'total':32} {total[0]:6}/{total[1]:<6} {percent(total[0], total[1]):>6} "
                  f"{total[2]:6}/{total[3]:<6} {percent(total[2], total[3]):>6}")
    required, cover_problems = check_cover_points(user_points, arguments.data)
    listed = [name for name, reason in required.items() if reason is None]
    report.append(f"{len(files)} cases merged, {excluded + excluded_hit} points excluded ({excluded_hit} of them hit)")
    report.append(f"cover points: {sum(1 for name in listed if user_points.get(name))} of {len(listed)} hit, "
                  f"{len(required) - len(listed)} excluded")
    (arguments.data / "summary.txt").write_text("\n".join(report) + "\n")
    (arguments.data / "missed.txt").write_text("\n".join(missed_lines) + "\n")
    print("\n".join(report))

    exclusion_problems = check_exclusions(exclusions, matched, hit_points)
    for problem in exclusion_problems + cover_problems:
        print(f"coverage: {problem}")
    low = [name for name, (hit, points) in (("line", total[:2]), ("branch", total[2:])) if 100.0 * hit < arguments.min * points]
    failures = []
    if low:
        failures.append(f"total {' and '.join(low)} coverage below {arguments.min:g} %")
    if exclusion_problems:
        failures.append(f"{len(exclusion_problems)} stale or hit exclusion(s)")
    if cover_problems:
        failures.append(f"{len(cover_problems)} cover point problem(s)")
    if failures:
        sys.exit("coverage: FAILED, " + ", ".join(failures))


if __name__ == "__main__":
    main()
