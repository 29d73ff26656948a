#!/usr/bin/env python3
"""Top-level cocotb tests against a synthesized or routed netlist of the top, in one Icarus run."""

import argparse
import sys
import time
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# the downlink case is in dv/tests, the uplink one in dv/gl
PYTHON_PATHS = [ROOT / "dv" / "gl", ROOT / "dv" / "tests", ROOT / "dv" / "tb", ROOT / "dv" / "model"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--cells", required=True, type=Path, nargs="+", help="standard cell models")
    parser.add_argument("--macros", type=Path, nargs="*", default=[], help="SRAM macro models")
    parser.add_argument("--module", required=True, help="cocotb test module in dv/tests or dv/gl")
    parser.add_argument("--case", required=True, nargs="+", help="cocotb tests of that module")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    for path in [args.netlist, *args.cells, *args.macros]:
        if not path.is_file():
            print(f"top_test: FAILED, {path} is missing")
            return 1
    args.out.mkdir(parents=True, exist_ok=True)
    cases = ", ".join(f"{args.module}.{case}" for case in args.case)
    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(sources=[args.netlist, *args.cells, *args.macros], hdl_toplevel=args.top,
                 build_args=["-gno-specify"], build_dir=args.out, timescale=("1ns", "1ps"),
                 log_file=args.out / "build.log")
    built = time.monotonic()
    # the runner takes a relative results path from test_dir, not from here
    results = (args.out / "results.xml").resolve()
    # the runner passes its own sys.path as the simulator's PYTHONPATH
    for path in reversed(PYTHON_PATHS):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    try:
        runner.test(test_module=args.module, hdl_toplevel=args.top, hdl_toplevel_lang="verilog",
                    build_dir=args.out, test_dir=args.out,
                    test_filter=rf"^{args.module}\.({'|'.join(args.case)})$",
                    extra_env={"LMT_GATE_LEVEL": "1"}, results_xml=str(results), timescale=("1ns", "1ps"),
                    log_file=args.out / "test.log")
    except SystemExit as status:
        print(f"top_test: FAILED, {cases} exited with {status.code}, log in {args.out}/test.log")
        return 1
    minutes = f"{(built - start) / 60:.1f} min to compile, {(time.monotonic() - built) / 60:.1f} min to run"
    tests, failed = get_results(results)
    if tests != len(args.case) or failed:
        print(f"top_test: FAILED, {tests} tests ran and {failed} failed ({minutes}), log in {args.out}/test.log")
        return 1

    # Icarus prints a failed assertion of a macro model and goes on, so cocotb never sees it
    log_lines = (args.out / "test.log").read_text(errors="replace").splitlines()
    errors = [line for line in log_lines if line.startswith("ERROR: ")]
    if errors:
        print("\n".join(errors[:20]))
        print(f"top_test: FAILED, {len(errors)} assertion messages from the simulation, log in {args.out}/test.log")
        return 1
    stops = ElementTree.parse(results).findall(".//property[@name='sim_time_stop']")
    simulated = f"{max(float(stop.get('value')) for stop in stops) / 1000:.2f} us simulated, " if stops else ""
    print(f"top_test: {cases} passed on {args.netlist} ({simulated}{minutes})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
