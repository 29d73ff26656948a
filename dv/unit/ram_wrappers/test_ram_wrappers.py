"""RAM wrappers: array and IHP SG13G2 macro paths in simulation, Verilator and slang lint, and the macro choice per shape.

The two-port wrapper is run, linted and checked for its macros without and with the port A read (A_READ).
"""

import collections
import json
import os
import shutil
import subprocess
from pathlib import Path

import pytest

from ram_wrappers_tb import SHAPES_1P, SHAPES_2P

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit_ram_wrappers"
MODELS = sorted((ROOT / "dv" / "macro_models").glob("*.sv"))
WRAPPERS = {"1p": ROOT / "rtl" / "lmt_ram_1p.sv", "2p": ROOT / "rtl" / "lmt_ram_2p.sv"}

# macros per shape, as listed at the top of each wrapper's macro section
MACROS = {
    ("1p", 512, 34, 0): {"RM_IHPSG13_1P_512x32_c2_bm_bist": 1, "RM_IHPSG13_1P_512x8_c3_bm_bist": 1},
    ("1p", 1024, 34, 0): {"RM_IHPSG13_1P_1024x32_c2_bm_bist": 1, "RM_IHPSG13_1P_1024x8_c2_bm_bist": 1},
    ("1p", 48, 128, 0): {"RM_IHPSG13_1P_64x64_c2_bm_bist": 2},
    ("1p", 64, 128, 0): {"RM_IHPSG13_1P_64x64_c2_bm_bist": 2},
    ("1p", 512, 128, 0): {"RM_IHPSG13_1P_512x64_c2_bm_bist": 2},
    ("1p", 1152, 6, 0): {"RM_IHPSG13_1P_512x8_c3_bm_bist": 3},
    ("1p", 1024, 6, 0): {"RM_IHPSG13_1P_1024x8_c2_bm_bist": 1},
    ("1p", 16, 512, 0): {},
    ("1p", 24, 128, 0): {},
    ("1p", 24, 128, 1): {"RM_IHPSG13_1P_64x64_c2_bm_bist": 2},
    ("1p", 16, 128, 1): {"RM_IHPSG13_1P_64x64_c2_bm_bist": 2},
    ("1p", 48, 128, 1): {"RM_IHPSG13_1P_64x64_c2_bm_bist": 2},
    ("1p", 16, 128, 0): {},
    ("2p", 1024, 6, 0): {"RM_IHPSG13_2P_512x8_c2_bm_bist": 2},
    ("2p", 1152, 6, 0): {"RM_IHPSG13_2P_512x8_c2_bm_bist": 3},
    ("2p", 1024, 17, 0): {"RM_IHPSG13_2P_1024x32_c2_bm_bist": 1},
    ("2p", 2048, 17, 0): {"RM_IHPSG13_2P_1024x32_c2_bm_bist": 2},
    ("2p", 512, 34, 0): {"RM_IHPSG13_2P_512x32_c2_bm_bist": 1, "RM_IHPSG13_2P_512x8_c2_bm_bist": 1},
    ("2p", 1024, 16, 0): {"RM_IHPSG13_2P_1024x16_c2_bm_bist": 1},
    ("2p", 512, 128, 0): {"RM_IHPSG13_2P_512x32_c2_bm_bist": 4},
    ("2p", 64, 128, 0): {},
    ("2p", 128, 32, 0): {},
    ("2p", 128, 32, 1): {"RM_IHPSG13_2P_256x32_c2_bm_bist": 1},
}

CASES = [("1p", *shape) for shape in SHAPES_1P] + [("2p", *shape) for shape in SHAPES_2P]
CASES_2P = [case for case in CASES if case[0] == "2p"]


def tool(name):
    path = shutil.which(name)
    assert path, f"{name} is not on PATH"
    return path


def case_id(case):
    return f"{case[0]}_{case[1]}x{case[2]}" + ("_always" if case[3] else "")


@pytest.mark.parametrize("ports", ["1p", "2p", "2p_read_a"])
def test_random_traffic(ports):
    from cocotb_tools.runner import get_results

    import build

    two_port = ports != "1p"
    read_a = ports == "2p_read_a"

    # the array side is the reference only if it holds no macro
    for case in CASES:
        if case[0] == ports[:2]:
            found = instantiated_macros_of(case, 0, read_a)
            assert not found, f"{case_id(case)} with IHP_MACRO = 0 instantiates {dict(found)}"

    build_dir = BUILD / ports
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = build.build_unit(
        "lmt_ram_pair_tb",
        [WRAPPERS["1p"], WRAPPERS["2p"], *MODELS, HERE / "lmt_ram_pair_tb.sv"],
        parameters={"TWO_PORT": int(two_port), "A_READ": int(read_a)},
        build_args=build.UNIT_ARGS,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel="lmt_ram_pair_tb",
        test_module="ram_wrappers_tb",
        test_dir=build_dir,
        build_dir=runner.build_dir,
        plusargs=build.init_plusargs(f"random_traffic_{ports}"),
        extra_env={
            "TWO_PORT": str(int(two_port)),
            "A_READ": str(int(read_a)),
            "RAM_SEED": "11",
            "PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
        },
        waves=False,
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failures = get_results(results)
    assert tests > 0 and failures == 0, f"{failures} of {tests} cocotb tests failed"


def lint_verilator(case, macro, read_a):
    ports, depth, width, always = case
    command = [tool("verilator"), "--lint-only", "-Wall", f"-GDEPTH={depth}", f"-GWIDTH={width}",
               f"-GIHP_MACRO={macro}", f"-GMACRO_ALWAYS={always}", "-y", str(ROOT / "dv" / "macro_models"),
               str(WRAPPERS[ports]), "--top-module", f"lmt_ram_{ports}"]
    if read_a:
        command.append("-GA_READ=1")
    result = subprocess.run(command, capture_output=True, text=True, cwd=ROOT)
    assert result.returncode == 0, result.stdout + result.stderr


@pytest.mark.parametrize("macro", [0, 1], ids=["array", "macro"])
@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_lint_verilator(case, macro):
    lint_verilator(case, macro, False)


@pytest.mark.parametrize("macro", [0, 1], ids=["array", "macro"])
@pytest.mark.parametrize("case", CASES_2P, ids=case_id)
def test_lint_verilator_read_a(case, macro):
    lint_verilator(case, macro, True)


def slang_command(case, macro, extra, read_a=False):
    ports, depth, width, always = case
    read_a_parameter = ["-G", "A_READ=1"] if read_a else []
    return [tool("slang"), "-q", "-G", f"DEPTH={depth}", "-G", f"WIDTH={width}", "-G", f"IHP_MACRO={macro}",
            "-G", f"MACRO_ALWAYS={always}", *read_a_parameter, str(WRAPPERS[ports]), *map(str, MODELS),
            "--top", f"lmt_ram_{ports}", "-Wextra", "-Werror", "-f", str(ROOT / "syn" / "slang_waivers.f"),
            "--error-limit", "0", *extra]


@pytest.mark.parametrize("macro", [0, 1], ids=["array", "macro"])
@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_lint_slang(case, macro):
    result = subprocess.run(slang_command(case, macro, []), capture_output=True, text=True, cwd=ROOT)
    assert result.returncode == 0, result.stdout + result.stderr


@pytest.mark.parametrize("macro", [0, 1], ids=["array", "macro"])
@pytest.mark.parametrize("case", CASES_2P, ids=case_id)
def test_lint_slang_read_a(case, macro):
    result = subprocess.run(slang_command(case, macro, [], True), capture_output=True, text=True, cwd=ROOT)
    assert result.returncode == 0, result.stdout + result.stderr


def instantiated_macros(node, found):
    if isinstance(node, dict):
        if node.get("kind") == "Instance" and node.get("name") == "u_sram":
            body = node.get("body")
            # slang names a repeated body by reference, "<id> <definition>"
            name = body.get("name") if isinstance(body, dict) else str(body)
            found[name.split()[-1]] += 1
        for value in node.values():
            instantiated_macros(value, found)
    elif isinstance(node, list):
        for value in node:
            instantiated_macros(value, found)


def instantiated_macros_of(case, macro, read_a=False):
    BUILD.mkdir(parents=True, exist_ok=True)
    ast = BUILD / f"ast_{case_id(case)}_{macro}{'_read_a' if read_a else ''}.json"
    result = subprocess.run(slang_command(case, macro, ["--ast-json", str(ast)], read_a), capture_output=True,
                            text=True, cwd=ROOT)
    assert result.returncode == 0, result.stdout + result.stderr
    found = collections.Counter()
    instantiated_macros(json.loads(ast.read_text()), found)
    return found


@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_macro_choice(case):
    assert dict(instantiated_macros_of(case, 1)) == MACROS[case]


@pytest.mark.parametrize("case", CASES_2P, ids=case_id)
def test_macro_choice_read_a(case):
    assert dict(instantiated_macros_of(case, 1, True)) == MACROS[case]
