#!/usr/bin/env python3
"""Summary of make pnr builds, read from the OpenROAD flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECK_LINE = re.compile(r"^corner (\w+) (setup|hold) worst (-?\d+\.\d+) total (-?\d+\.\d+)$")
RESET_LINE = re.compile(r"^corner (\w+) (recovery|removal) worst (-?\d+\.\d+) pins (\d+)$")
RESET_NONE_LINE = re.compile(r"^corner (\w+) (recovery|removal) none (no asynchronous reset pin|no reset port|reset cut at rst_n)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
GRID_LINE = re.compile(r"^power grid (VDD|VSS) connected ([01])$")
# one violation in the detailed router's marker report
DRC_MARKER = re.compile(r"^violation type: ")
DRC_OTHER = re.compile(r"^\s*(srcs: .*|congestion information: .*|bbox = .*|layer: .*|)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace").splitlines()


def unique_keys(pairs):
    """The flow writes some metrics twice with different values, so a repeated key is kept apart."""
    metrics = {}
    for key, value in pairs:
        metrics[key] = ReportError if key in metrics else value
    return metrics


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    if metrics[key] is ReportError:
        raise ReportError(f"{path}: {key} is given more than once")
    return metrics[key]


def build_summary(folder):
    build = read(folder / "build.txt")[0].split()
    top = build[0]
    base = f"ihp-sg13g2/{top}/base"
    reports = folder / "reports" / base
    logs = folder / "logs" / base

    report_json = logs / "6_report.json"
    metrics = json.loads("\n".join(read(report_json)), object_pairs_hook=unique_keys)
    cells = metric(metrics, "finish__design__instance__count__stdcell", report_json)
    macros = metric(metrics, "finish__design__instance__count__macros", report_json)
    area = metric(metrics, "finish__design__instance__area__stdcell", report_json)
    macro_area = metric(metrics, "finish__design__instance__area__macros", report_json)
    core_area = metric(metrics, "finish__design__core__area", report_json)
    utilization = metric(metrics, "finish__design__instance__utilization", report_json)

    slack = {}
    reset = {}
    unrouted = None
    grid = {}
    checks = reports / "6_lmt_checks.rpt"
    for line in read(checks):
        found = CHECK_LINE.match(line)
        if found:
            corner, check, worst, total = found.groups()
            slack[(corner, check)] = (float(worst), float(total))
            continue
        found = RESET_LINE.match(line)
        if found:
            corner, check, worst, _ = found.groups()
            reset[(corner, check)] = float(worst)
            continue
        found = RESET_NONE_LINE.match(line)
        if found:
            corner, check, reason = found.groups()
            reset[(corner, check)] = reason
            continue
        found = GRID_LINE.match(line)
        if found:
            grid[found.group(1)] = found.group(2) == "1"
            continue
        found = UNROUTED_LINE.match(line)
        if found:
            unrouted = int(found.group(1))
            continue
        raise ReportError(f"{checks}: cannot parse {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{checks}: no {check} slack at the {corner} corner")
        for check in ("recovery", "removal"):
            if (corner, check) not in reset:
                raise ReportError(f"{checks}: no {check} check at the {corner} corner")
    if unrouted is None:
        raise ReportError(f"{checks}: no unrouted net count")
    if set(grid) != {"VDD", "VSS"}:
        raise ReportError(f"{checks}: no power grid check of VDD and VSS")

    drc = 0
    drc_report = reports / "5_route_drc.rpt"
    for line in read(drc_report):
        if DRC_MARKER.match(line):
            drc += 1
        elif not DRC_OTHER.match(line):
            raise ReportError(f"{drc_report}: cannot parse {line!r}")

    wall = read(folder / "wall_seconds")[0].strip()
    if not wall.isdigit():
        raise ReportError(f"{folder / 'wall_seconds'}: cannot parse {wall!r}")

    reset_met = all(isinstance(worst, str) or worst >= 0 for worst in reset.values())
    passed = (drc == 0 and unrouted == 0 and all(grid.values()) and all(worst >= 0 for worst, _ in slack.values())
              and reset_met)
    return {"name": folder.name, "top": top, "params": " ".join(build[2:]) or "-", "cells": cells,
            "macros": macros, "area": area, "macro_area": macro_area, "core_area": core_area, "utilization": utilization, "slack": slack, "reset": reset, "drc": drc,
            "unrouted": unrouted, "grid": all(grid.values()), "minutes": int(wall) / 60, "passed": passed}


def reset_text(worst):
    if isinstance(worst, str):
        return "cut" if "cut" in worst else "none"
    return f"{worst:.3f}"


def main():
    folders = [Path(argument) for argument in sys.argv[1:]]
    if not folders:
        print("pnr_report: no build folder given")
        return 1
    rows = []
    failed = False
    for folder in folders:
        try:
            rows.append(build_summary(folder))
        except (ReportError, ValueError, IndexError) as error:
            print(f"{folder.name}: FAILED, {error}")
            failed = True

    corners = " | ".join(f"{corner} setup WNS/TNS | {corner} hold WNS/TNS | {corner} recovery / removal"
                         for corner in CORNERS)
    print(f"| build | top | parameters | cells | cell area um2 | macros | macro area um2 | core um2 | util % "
          f"| {corners} | DRC | unrouted | grid | minutes | result |")
    print("|" + "---|" * (15 + 3 * len(CORNERS)))
    for row in rows:
        slacks = " | ".join(
            " | ".join([f"{row['slack'][(corner, check)][0]:.3f} / {row['slack'][(corner, check)][1]:.3f}"
                        for check in ("setup", "hold")]
                       + [" / ".join(reset_text(row["reset"][(corner, check)]) for check in ("recovery", "removal"))])
            for corner in CORNERS)
        print(f"| {row['name']} | {row['top']} | {row['params']} | {row['cells']} | {row['area']:.0f} | {row['macros']} | "
              f"{row['macro_area']:.0f} | {row['core_area']:.0f} | {row['utilization'] * 100:.1f} | {slacks} | {row['drc']} | {row['unrouted']} | "
              f"{'connected' if row['grid'] else 'OPEN'} | "
              f"{row['minutes']:.1f} | {'pass' if row['passed'] else 'FAIL'} |")
        failed = failed or not row["passed"]
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
