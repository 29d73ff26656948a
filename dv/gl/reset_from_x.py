#!/usr/bin/env python3
"""Reset of a gate-level netlist from X in Icarus: every control output must be known."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

PERIOD_NS = 15.625
RESET_CYCLES = 8
CHECK_CYCLES = 16
# Every one-bit output is taken as control (handshakes, flags, interrupts),
# and a wider one when a word of its name ends in one of these (AXI responses,
# per-bank enables).
CONTROL_WORDS = ("valid", "ready", "irq", "interrupt", "resp", "done", "busy", "en", "we", "req",
                 "start", "last", "error", "err", "ack", "halt")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([\w$\\]+)\s*;")


def ports_of(netlist, top):
    """Direction and width of every port of module top, from its declarations."""
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        if not inside:
            inside = re.match(rf"^\s*module\s+\\?{re.escape(top)}\s*[(;#]", line) is not None
            continue
        if re.match(r"^\s*endmodule", line):
            break
        found = PORT.match(line)
        if found:
            direction, msb, lsb, name = found.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    if not inside:
        raise SystemExit(f"reset_from_x: module {top} is not in {netlist}")
    if not ports:
        raise SystemExit(f"reset_from_x: no port declaration of {top} was understood in {netlist}")
    return ports


def is_control(name, width):
    return width == 1 or any(word.endswith(CONTROL_WORDS) for word in name.lower().split("_"))


def testbench(top, ports):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    if not any(name == "clk" for name, _ in inputs):
        raise SystemExit(f"reset_from_x: {top} has no clk input")
    resets = [name for name, _ in inputs if name == "rst_n" or name.endswith("_rst_n")]
    if not resets:
        raise SystemExit(f"reset_from_x: {top} has no active-low reset input")
    controls = [name for name, width in outputs if is_control(name, width)]
    if not controls:
        raise SystemExit(f"reset_from_x: {top} has no control output to check")

    lines = ["`timescale 1ns/1ps", "module reset_from_x_tb;"]
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = 0;")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in ports)
    lines += [f"  {top} dut (\n{connections}\n  );", "",
              f"  always #{PERIOD_NS / 2} clk = ~clk;", "",
              "  integer unknown = 0;",
              "  task check(input integer cycle);",
              "    begin"]
    for name in controls:
        lines.append(f'      if ((^{name}) === 1\'bx) begin unknown = unknown + 1; '
                     f'$display("unknown %s cycle %0d value %b", "{name}", cycle, {name}); end')
    lines += ["    end", "  endtask", "",
              "  integer cycle;", "  initial begin",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              "    @(negedge clk);"]
    lines += [f"    {name} = 1;" for name in resets]
    lines += [f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);", "      check(cycle);", "    end",
              f'    $display("reset_from_x: %0d control outputs, %0d cycles, %0d unknown", '
              f"{len(controls)}, {CHECK_CYCLES}, unknown);",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines), controls


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--cells", required=True, type=Path, nargs="+", help="standard cell models")
    parser.add_argument("--macros", type=Path, nargs="*", default=[], help="SRAM macro models")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    for path in [args.netlist, *args.cells, *args.macros]:
        if not path.is_file():
            raise SystemExit(f"reset_from_x: {path} is missing")
    ports = ports_of(args.netlist, args.top)
    text, controls = testbench(args.top, ports)
    args.out.mkdir(parents=True, exist_ok=True)
    bench = args.out / "reset_from_x_tb.v"
    bench.write_text(text)
    image = args.out / "reset_from_x.vvp"
    compile_command = ["iverilog", "-g2012", "-gno-specify", "-o", str(image), "-s", "reset_from_x_tb",
                       str(bench), str(args.netlist), *map(str, args.cells), *map(str, args.macros)]
    # The cell models' edge-sensitive ifnone paths only draw a "sorry" from
    # Icarus, and -gno-specify drops the specify blocks anyway.
    built = subprocess.run(compile_command, capture_output=True, text=True)
    messages = [line for line in (built.stdout + built.stderr).splitlines()
                if "ifnone with an edge-sensitive path" not in line]
    if built.returncode != 0:
        print("\n".join(messages[:40]))
        print(f"reset_from_x: {args.top}: FAILED, Icarus did not compile the netlist")
        return 1
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    (args.out / "reset_from_x.log").write_text(run.stdout + run.stderr)
    summary = [line for line in run.stdout.splitlines() if line.startswith("reset_from_x: ")]
    unknown = [line for line in run.stdout.splitlines() if line.startswith("unknown ")]
    # a failed assertion of a macro model only prints, and the simulation goes on
    errors = [line for line in (run.stdout + run.stderr).splitlines() if line.startswith("ERROR: ")]
    for line in (unknown + errors)[:20]:
        print(line)
    if len(summary) != 1:
        print(f"reset_from_x: {args.top}: FAILED, the simulation did not finish (log in {args.out})")
        return 1
    if errors:
        print(f"reset_from_x: {args.top}: FAILED, {len(errors)} assertion messages from the simulation")
    print(f"{summary[0]} ({args.top}: {' '.join(controls)})")
    return 1 if unknown or errors else 0


if __name__ == "__main__":
    sys.exit(main())
