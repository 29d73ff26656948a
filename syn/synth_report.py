#!/usr/bin/env python3
"""Summary of one top's synthesis and slow-corner timing, from the reports of make synth."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

PERIOD_NS = 15.625
FLOP = re.compile(r"^sg13g2_s?df\w+$")
LATCH = re.compile(r"^sg13g2_dl[hl]\w*$")
MACRO = re.compile(r"^RM_IHPSG13_\w+$")

SECTION = re.compile(r"^=== (.+) ===$")
# count, area or "-", then the label, two spaces deeper for the items of a group
COUNT_LINE = re.compile(r"^\s+(\d+|-)\s+(-|\d+(?:\.\d*)?(?:[eE][-+]?\d+)?) (  )?(\S.*)$")
SUMMARY_PATH = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+\.\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace").splitlines()


def module_name(raw):
    """Readable module name: the base name and the parameters of a parameterized copy."""
    raw = raw.lstrip("\\")
    if raw.startswith("$paramod"):
        parts = raw.split("\\")
        base = parts[1] if len(parts) > 1 else raw
        params = ",".join(part.replace("'", "") for part in parts[2:])
        return f"{base}({params})" if params else base
    return raw


def parse_stat(lines):
    """Local cells and submodules per module, and the top module with its total area."""
    modules = {}
    current = None
    group = None
    top = None
    in_hierarchy = False
    for line in lines:
        header = SECTION.match(line)
        if header:
            name = header.group(1).lstrip("\\")
            in_hierarchy = name == "design hierarchy"
            current = None if in_hierarchy else modules.setdefault(name, {"cells": {}, "subs": {}})
            group = None
            continue
        if in_hierarchy:
            found = re.match(r"^\s+Chip area for top module '(.+)': ([\d.]+)$", line)
            if found:
                top = (found.group(1).lstrip("\\"), float(found.group(2)))
            continue
        text = line.strip()
        if current is None or not text or text.startswith(("+", "|", "Chip area", "of which")):
            continue
        entry = COUNT_LINE.match(line)
        if not entry:
            raise ReportError(f"synth_stat: cannot parse {line!r}")
        count, area, indent, label = entry.groups()
        if not indent:
            group = label
            continue
        if count == "-":
            raise ReportError(f"synth_stat: an item without a count: {line!r}")
        if group == "cells":
            current["cells"][label.lstrip("\\")] = (int(count), 0.0 if area == "-" else float(area))
        elif group == "submodules":
            current["subs"][label.lstrip("\\")] = int(count)
    if top is None:
        raise ReportError("synth_stat: the design hierarchy section or its top area is missing")
    if not modules:
        raise ReportError("synth_stat: no module sections")
    return modules, top


def roll_up(modules, name, memo):
    """Cells, flip-flops, latches, macros and area of a module with everything below it."""
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f"synth_stat: module {name} is instantiated but has no section")
    total = defaultdict(float)
    for cell, (count, area) in modules[name]["cells"].items():
        total["cells"] += count
        total["area"] += area
        if FLOP.match(cell):
            total["flops"] += count
        elif LATCH.match(cell):
            total["latches"] += count
        if MACRO.match(cell):
            total["macros"] += count
            total["macro_area"] += area
    for sub, count in modules[name]["subs"].items():
        below = roll_up(modules, sub, memo)
        for key, value in below.items():
            total[key] += count * value
    memo[name] = total
    return total


def instance_counts(modules, top):
    counts = defaultdict(int)

    def walk(name, times):
        counts[name] += times
        for sub, count in modules[name]["subs"].items():
            walk(sub, times * count)

    walk(top, 1)
    return counts


def parse_summary_paths(lines, what):
    if len(lines) < 2 or not lines[0].startswith("Startpoint") or not lines[1].startswith("---"):
        raise ReportError(f"{what}: the path table header is missing")
    paths = []
    for line in lines[2:]:
        if not line.strip():
            continue
        found = SUMMARY_PATH.match(line.strip())
        if not found:
            raise ReportError(f"{what}: cannot parse {line!r}")
        start, start_kind, end, end_kind, slack = found.groups()
        paths.append({"start": start, "end": end, "end_kind": end_kind, "slack": float(slack)})
    return paths


def unit_of(pin):
    """Hierarchical instance that holds a pin, or the top for a port."""
    parts = pin.split("/")
    return "/".join(parts[:-2]) if len(parts) > 2 else "(top)"


def one_value(lines, pattern, what):
    for line in lines:
        found = re.match(pattern, line.strip())
        if found:
            return float(found.group(1))
    raise ReportError(f"{what}: no line matches {pattern!r}")


def report(top, folder, list_failing):
    base = folder / "reports" / "ihp-sg13g2" / top / "base"
    sta = folder / "sta"
    modules, (top_module, top_area) = parse_stat(read(base / "synth_stat.txt"))
    top_module = top_module if top_module in modules else next(
        (name for name in modules if module_name(name) == top), None)
    if top_module is None:
        raise ReportError(f"synth_stat: no section for {top}")
    memo = {}
    total = roll_up(modules, top_module, memo)
    if abs(total["area"] - top_area) > 0.01 * top_area + 1:
        raise ReportError(f"synth_stat: module areas add up to {total['area']:.0f}, the top reports {top_area:.0f}")
    instances = instance_counts(modules, top_module)

    worst = one_value(read(sta / "sta_worst_slack.rpt"), r"^worst slack max (-?[\d.]+)$", "sta_worst_slack")
    tns = one_value(read(sta / "sta_tns.rpt"), r"^tns max (-?[\d.]+)$", "sta_tns")
    worst_paths = parse_summary_paths(read(sta / "sta_worst_paths.rpt"), "sta_worst_paths")
    failing = parse_summary_paths(read(sta / "sta_failing_paths.rpt"), "sta_failing_paths") if worst < 0 else []
    if worst < 0 and not failing:
        raise ReportError("sta_failing_paths: the worst slack is negative but no failing path is listed")

    print(f"== {top}: synthesis at full size, slow corner (1.08 V, 125 C), clock {PERIOD_NS} ns")
    print(f"cells {int(total['cells'])} (flip-flops {int(total['flops'])}, latches {int(total['latches'])}), "
          f"area {total['area']:.0f} um2, macros {int(total['macros'])} ({total['macro_area']:.0f} um2), "
          f"standard cells {total['area'] - total['macro_area']:.0f} um2")
    print(f"worst setup slack {worst:.3f} ns, total negative slack {tns:.3f} ns, "
          f"failing endpoints {len(failing)}")

    print("\nten worst paths")
    print(f"{'slack':>8}  {'unit':30} start -> end")
    for path in worst_paths[:10]:
        print(f"{path['slack']:8.3f}  {unit_of(path['end']):30} {path['start']} -> {path['end']}")

    if failing:
        by_unit = defaultdict(list)
        for path in failing:
            by_unit[unit_of(path["end"])].append(path)
        print("\nfailing endpoints by unit")
        for unit, paths in sorted(by_unit.items(), key=lambda item: min(p["slack"] for p in item[1])):
            print(f"{min(p['slack'] for p in paths):8.3f}  {len(paths):6} endpoints  {unit}")
        if list_failing:
            print("\nevery failing endpoint")
            for path in failing:
                print(f"{path['slack']:8.3f}  {unit_of(path['end']):30} {path['start']} -> {path['end']}")

    print("\nunits, one instance with everything below it, and the share of all instances in the top's area")
    print(f"{'module':58} {'inst':>4} {'cells':>8} {'flops':>7} {'area um2':>11} {'share':>6}")
    rows = sorted(memo.items(), key=lambda item: -item[1]["area"])
    for name, numbers in rows:
        if MACRO.match(name.lstrip("\\")):
            continue
        print(f"{module_name(name)[:58]:58} {instances[name]:4} {int(numbers['cells']):8} {int(numbers['flops']):7} "
              f"{numbers['area']:11.0f} {100 * instances[name] * numbers['area'] / total['area']:5.1f}%")
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="the top's folder under build/synth")
    parser.add_argument("--top", required=True)
    parser.add_argument("--failing", action="store_true", help="list every failing endpoint")
    args = parser.parse_args()
    try:
        report(args.top, args.folder, args.failing)
    except ReportError as error:
        sys.exit(f"synth_report.py: FAILED, {error}")


if __name__ == "__main__":
    main()
