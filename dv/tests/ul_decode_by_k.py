#!/usr/bin/env python3
"""Decode cycles of lmt_ul over K at E = 8,192, ilv = 1, L = 8, one job at a time on an idle engine.

Run by hand, outside make test, for example
    python3 dv/tests/ul_decode_by_k.py --k 65:371:10
    python3 dv/tests/ul_decode_by_k.py --k 330:371 --name ul_decode_by_k_fine
Every record is checked against the model. The table goes to stdout and to build/<name>/decode_by_k.json.
"""

import argparse
import json
import os
import sys
from pathlib import Path

import cocotb

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv" / "tests", ROOT / "dv" / "tb", ROOT / "dv" / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import build  # noqa: E402
from test_ul_jobs import LARGEST_E, magnitude_job, run_jobs  # noqa: E402
from ul_env import MemoryTiming, mother_length, start_env  # noqa: E402

TOP = "lmt_ul"
MODULE = "ul_decode_by_k"
CASE = "decode_cycles_by_k"


@cocotb.test()
async def decode_cycles_by_k(dut):
    k_sizes = [int(value) for value in os.environ["LMT_K_SIZES"].split(",")]
    # the trace monitor is left out for speed, and the scoreboard still checks every record
    env, generator = await start_env(dut, 31, ring_size=4, timing=MemoryTiming(), watchdog_cycles=2_000_000,
                                     trace=False)
    rows = []
    for k_size in k_sizes:
        work = magnitude_job(generator, k_size, LARGEST_E, crc_length=11, ilv=True, list_size=8)
        await run_jobs(env, [work])
        rows.append({"k": k_size, "n": mother_length(k_size, LARGEST_E), "status": work.expectation().status,
                     "decode_cycles": env.decode_cycles(work), "latency": env.latency(work)})
        cocotb.log.info(f"K {k_size}: decode {rows[-1]['decode_cycles']}, latency {rows[-1]['latency']}")
    Path(os.environ["LMT_RUN_DIR"], "decode_by_k.json").write_text(json.dumps(rows, indent=1))


def k_sizes(text):
    """"first:stop[:step]" or a comma-separated list."""
    if ":" in text:
        return list(range(*[int(value) for value in text.split(":")]))
    return [int(value) for value in text.split(",")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--k", required=True, type=k_sizes, help="first:stop[:step] or a list of K")
    parser.add_argument("--name", default="ul_decode_by_k", help="folder under build/ for the run")
    args = parser.parse_args()
    runner = build.build(TOP, args.name)
    output = build.build_dir(args.name) / "decode_by_k.json"
    output.unlink(missing_ok=True)
    build.run(runner, TOP, args.name, MODULE, CASE, extra_env={"LMT_K_SIZES": ",".join(map(str, args.k))})
    rows = json.loads(output.read_text())
    for row in rows:
        print(f"K {row['k']:4} N {row['n']:4} status {row['status']:#04x}: decode {row['decode_cycles']:5} cycles, "
              f"last LLR beat to result response {row['latency']}")
    slowest = max(rows, key=lambda row: row["decode_cycles"])
    print(f"slowest: K {slowest['k']}, {slowest['decode_cycles']} decode cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
