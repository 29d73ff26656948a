#!/usr/bin/env python3
"""Which layout builds of make pnr contain each module shape of both tops."""

import argparse
import hashlib
import json
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import pnr_report  # noqa: E402
import synth_report  # noqa: E402

# the slang arguments of the flow's synthesis
SLANG_ARGS = ["-D", "SYNTHESIS", "--compat", "vcs"]
SRAM_LIBS = "RM_IHPSG13_*_typ_1p20V_25C.lib"
LIBERTY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
# a build is routed when the flow's finish target has made all of these
FINAL_FILES = ("6_final.odb", "6_final.v", "6_final.sdc", "6_final.gds")
# the one parameter that a reduced build may change
SIZE_PARAMETER = "N_MAX"
# longer parameter values, the ROM contents, are shown by width and digest
LONG_VALUE = 40

# make prints the builds of builds.mk, one a line
LIST_MAKEFILE = """\
$(foreach build,$(PNR_BUILDS),$(info build|$(build)|$($(build)_TOP)|$($(build)_FLIST)|$($(build)_PARAMS)))
.PHONY: build-cover-list
build-cover-list: ; @:
"""


class CoverError(Exception):
    pass


class Design:
    """A top or a build, and once elaborated its instances by path."""

    def __init__(self, name, top, flist, params):
        self.name = name
        self.top = top
        self.flist = flist
        self.params = params
        self.instances = {}


def parse_params(text, what):
    words = text.split()
    if len(words) % 2:
        raise CoverError(f"{what}: parameters {text!r} are not name and value pairs")
    return list(zip(words[0::2], words[1::2]))


def read_builds(makefile, work):
    """The builds of builds.mk as make itself reads them."""
    if not makefile.is_file():
        raise CoverError(f"{makefile} is missing")
    lister = work / "list_builds.mk"
    lister.write_text(LIST_MAKEFILE)
    result = subprocess.run(["make", "-s", "--no-print-directory", "-f", str(makefile), "-f", str(lister),
                             "build-cover-list"], capture_output=True, text=True)
    if result.returncode:
        raise CoverError(f"make could not read {makefile}: {result.stderr.strip()}")
    builds = []
    for line in result.stdout.splitlines():
        fields = line.split("|")
        if len(fields) != 5 or fields[0] != "build" or not all(fields[1:4]):
            raise CoverError(f"{makefile}: cannot parse the build line {line!r}")
        name, top, flist, params = fields[1:]
        builds.append(Design(name, top, flist, parse_params(params, f"build {name}")))
    if not builds:
        raise CoverError(f"{makefile} lists no build")
    return builds


def liberty_cells(paths):
    cells = []
    for path in paths:
        if not path.is_file():
            raise CoverError(f"{path} is missing")
        found = [match.group(1) for line in path.read_text(errors="replace").splitlines()
                 if (match := LIBERTY_CELL.match(line))]
        if not found:
            raise CoverError(f"{path}: no cell")
        cells.extend(found)
    return cells


def run(command, log, what):
    with open(log, "w") as output:
        result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT)
    if result.returncode:
        tail = log.read_text(errors="replace").splitlines()[-20:]
        raise CoverError(f"{what} failed (log in {log}):\n" + "\n".join(tail))


def yosys_modules(design, args, cells, work):
    """Module per instance path and own cells, from Yosys after proc and opt_clean."""
    stem = work / design.name
    overrides = [f"-G {name}={value}" for name, value in design.params]
    blackboxes = [f"--blackboxed-module {cell}" for cell in cells]
    script = [f"read_liberty -lib {path}" for path in args.liberty]
    script.append(" ".join(["read_slang", *SLANG_ARGS, "--keep-hierarchy", "--ignore-assertions",
                            "-f", design.flist, "--top", design.top, *overrides, *blackboxes]))
    script += [f"hierarchy -check -top {design.top}", "proc", "opt_clean",
               f"write_json -noscopeinfo {stem}.json"]
    Path(f"{stem}.ys").write_text("\n".join(script) + "\n")
    Path(f"{stem}.json").unlink(missing_ok=True)
    run([args.yosys, "-s", f"{stem}.ys"], Path(f"{stem}.yosys.log"), f"yosys on {design.name}")
    modules = json.loads(Path(f"{stem}.json").read_text())["modules"]

    def is_blackbox(name):
        return "blackbox" in modules[name].get("attributes", {})

    if design.top not in modules:
        raise CoverError(f"yosys on {design.name}: no module {design.top}")
    found = {}
    macros = {}

    def walk(path, name):
        own = 0
        held = 0
        for cell, body in modules[name]["cells"].items():
            kind = body["type"]
            if kind in modules and not is_blackbox(kind):
                walk(f"{path}.{cell}", kind)
                continue
            own += 1
            if kind in modules:
                macros[f"{path}.{cell}"] = kind
                held += 1
        found[path] = {"module": name, "cells": own, "macros": held}

    walk(design.top, design.top)
    return found, macros


def value_of(member):
    if member["kind"] == "TypeParameter":
        return member.get("type", "")
    if "value" not in member:
        raise CoverError(f"parameter {member.get('name')} has no value")
    return member["value"]


def parameters(body):
    """Values of the parameters that an instance can override, in declaration order."""
    return tuple((item["name"], value_of(item)) for item in body.get("members", [])
                 if item.get("kind") in ("Parameter", "TypeParameter") and not item.get("isLocal"))


def contains_instance(node):
    if isinstance(node, dict):
        if node.get("kind") in ("Instance", "InstanceArray", "UninstantiatedDef"):
            return True
        return any(contains_instance(value) for value in node.values())
    if isinstance(node, list):
        return any(contains_instance(item) for item in node)
    return False


def slang_instances(design, args, work):
    """Definition and parameter values per instance path, from slang's AST."""
    stem = work / design.name
    overrides = [word for name, value in design.params for word in ("-G", f"{name}={value}")]
    ast = Path(f"{stem}.ast.json")
    ast.unlink(missing_ok=True)
    # The SRAM macros have no source here, and Yosys checks them.
    run([args.slang, "-q", *SLANG_ARGS, "--ignore-unknown-modules", "-f", design.flist, "--top", design.top,
         *overrides, "--ast-json", str(ast)], Path(f"{stem}.slang.log"), f"slang on {design.name}")
    tree = json.loads(ast.read_text())

    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for item in node:
                collect(item)

    collect(tree["design"])
    found = {}
    unknown = {}

    def body_of(instance, path):
        body = instance.get("body")
        if isinstance(body, str):
            body = bodies.get(body.split()[0])
        if not isinstance(body, dict):
            raise CoverError(f"slang on {design.name}: no body for {path}")
        return body

    def scope(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                here = f"{path}.{member['name']}"
                body = body_of(member, here)
                found[here] = {"definition": body["name"], "params": parameters(body)}
                scope(body.get("members", []), here)
            elif kind == "UninstantiatedDef":
                unknown[f"{path}.{member['name']}"] = member.get("definitionName")
            elif kind == "GenerateBlockArray":
                genvars = [item["name"] for item in member.get("members", []) if item.get("kind") == "Genvar"]
                if len(genvars) != 1:
                    raise CoverError(f"slang on {design.name}: {path}.{member['name']} has no single genvar")
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock":
                        continue
                    index = [item.get("value") for item in block.get("members", [])
                             if item.get("kind") == "Parameter" and item.get("name") == genvars[0]]
                    if len(index) != 1 or not re.fullmatch(r"-?\d+", str(index[0])):
                        raise CoverError(f"slang on {design.name}: cannot parse the index of {path}.{member['name']}")
                    if not block.get("isUninstantiated"):
                        scope(block.get("members", []), f"{path}.{member['name']}[{index[0]}]")
            elif kind == "GenerateBlock":
                if member.get("isUninstantiated"):
                    continue
                if not member.get("name"):
                    raise CoverError(f"slang on {design.name}: unnamed generate block in {path}")
                scope(member.get("members", []), f"{path}.{member['name']}")
            elif contains_instance(member):
                raise CoverError(f"slang on {design.name}: an instance under a {kind} in {path}")

    tops = [member for member in tree["design"].get("members", []) if member.get("kind") == "Instance"]
    if [member.get("name") for member in tops] != [design.top]:
        raise CoverError(f"slang on {design.name}: the top instances are {[member.get('name') for member in tops]}")
    body = body_of(tops[0], design.top)
    found[design.top] = {"definition": body["name"], "params": parameters(body)}
    scope(body.get("members", []), design.top)
    return found, unknown


def elaborate(design, args, cells, work):
    modules, macros = yosys_modules(design, args, cells, work)
    instances, unknown = slang_instances(design, args, work)
    if set(modules) != set(instances):
        only_yosys = sorted(set(modules) - set(instances))[:5]
        only_slang = sorted(set(instances) - set(modules))[:5]
        raise CoverError(f"{design.name}: Yosys and slang disagree on the instances, only in Yosys {only_yosys}, "
                         f"only in slang {only_slang}")
    if macros != unknown:
        raise CoverError(f"{design.name}: Yosys and slang disagree on the macro instances")
    for path, instance in instances.items():
        module = modules[path]["module"]
        if module.split("$", 1)[0] != instance["definition"]:
            raise CoverError(f"{design.name}: {path} is {module} in Yosys and {instance['definition']} in slang")
        instance.update(modules[path])
    # The front end ignores an override of a parameter that the top does not have.
    names = {name for name, _ in instances[design.top]["params"]}
    for name, _ in design.params:
        if name not in names:
            raise CoverError(f"{design.name}: {design.top} has no parameter {name}")
    design.instances = instances
    return design


def read_stats(paths, tops):
    """Own cells per Yosys module of a top, from the flow's synthesis statistics."""
    stats = {}
    for path in paths:
        try:
            modules, (top, _) = synth_report.parse_stat(synth_report.read(path))
        except synth_report.ReportError as error:
            raise CoverError(f"{path}: {error}")
        if top not in tops:
            raise CoverError(f"{path}: its top {top} is not among {' '.join(tops)}")
        stats[top] = (path, {name: module["cells"] for name, module in modules.items()})
    return stats


def routed_state(build, folder):
    """Whether the build's folder holds a finished and passing layout of this build."""
    if not folder.is_dir():
        return False, "not run"
    build_file = folder / "build.txt"
    if not build_file.is_file():
        return False, "no build.txt"
    lines = build_file.read_text().splitlines()
    words = f"{build.top} {build.flist} {' '.join(f'{name} {value}' for name, value in build.params)}".split()
    if not lines or lines[0].split() != words:
        return False, "built from another definition"
    results = folder / "results" / "ihp-sg13g2" / build.top / "base"
    missing = [name for name in FINAL_FILES if not (results / name).is_file()]
    if missing:
        return False, f"no {' '.join(missing)}"
    try:
        summary = pnr_report.build_summary(folder)
    except (pnr_report.ReportError, ValueError, IndexError, KeyError) as error:
        return False, f"report: {error}"
    if not summary["passed"]:
        return False, "fails its checks"
    return True, "routed"


def shape_label(definition, params):
    if not params:
        return definition
    shown = []
    for name, value in params:
        if len(value) > LONG_VALUE:
            width = value.split("'", 1)[0]
            value = f"{width} bits #{hashlib.sha1(value.encode()).hexdigest()[:8]}"
        shown.append(f"{name} {value}")
    return f"{definition} ({', '.join(shown)})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tops", nargs="+", default=["lmt_dl", "lmt_ul"],
                        help="top modules, each with rtl/<top>.f or the file list after a colon")
    parser.add_argument("--top-params", default="", help="parameters of every top, as make synth gives them")
    parser.add_argument("--builds", type=Path, default=Path("syn/pnr/builds.mk"))
    parser.add_argument("--sram-libs", type=Path,
                        help="the PDK's folder of SRAM macro Liberty files, whose cells are read as black boxes")
    parser.add_argument("--stat", type=Path, action="append", default=[],
                        help="synth_stat.txt of a top, for own cells after synthesis")
    parser.add_argument("--routed", type=Path, help="the folder of the layout builds (build/pnr)")
    parser.add_argument("--work", type=Path, default=Path("build/pnr-cover"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--slang", default="slang")
    args = parser.parse_args()

    try:
        return cover(args)
    except CoverError as error:
        print(f"build_cover: FAILED, {error}")
        return 1


def cover(args):
    args.work.mkdir(parents=True, exist_ok=True)
    if args.routed and not args.routed.is_dir():
        raise CoverError(f"{args.routed} is missing")
    builds = read_builds(args.builds, args.work)
    args.liberty = []
    if args.sram_libs:
        args.liberty = sorted(args.sram_libs.glob(SRAM_LIBS))
        if not args.liberty:
            raise CoverError(f"{args.sram_libs} holds no {SRAM_LIBS}")
    cells = liberty_cells(args.liberty)
    stats = read_stats(args.stat, [spec.partition(":")[0] for spec in args.tops])
    top_params = parse_params(args.top_params, "--top-params")
    tops = []
    for spec in args.tops:
        top, _, flist = spec.partition(":")
        tops.append(Design(top, top, flist or f"rtl/{top}.f", top_params))
    for design in tops + builds:
        if not Path(design.flist).is_file():
            raise CoverError(f"{design.flist} of {design.name} is missing")

    for folder in ("tops", "builds"):
        (args.work / folder).mkdir(exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(elaborate, design, args, cells, args.work / "tops") for design in tops]
        jobs += [pool.submit(elaborate, design, args, cells, args.work / "builds") for design in builds]
        failures = []
        for job in jobs:
            try:
                job.result()
            except CoverError as error:
                failures.append(str(error))
    if failures:
        raise CoverError("\n".join(failures))

    routed = {}
    if args.routed:
        routed = {build.name: routed_state(build, args.routed / build.name) for build in builds}

    # shapes in hierarchy order
    shapes = {}
    for top in tops:
        for instance in top.instances.values():
            key = (instance["definition"], instance["params"])
            shape = shapes.setdefault(key, {"count": {name.name: 0 for name in tops}, "cells": set(),
                                            "synth": set(), "macros": instance["macros"]})
            shape["count"][top.name] += 1
            shape["cells"].add(instance["cells"])
            if top.name in stats:
                stat_path, stat = stats[top.name]
                if instance["module"] not in stat:
                    raise CoverError(f"{stat_path}: no module {instance['module']}")
                shape["synth"].add(stat[instance["module"]])
    for key, shape in shapes.items():
        if len(shape["cells"]) > 1:
            raise CoverError(f"{shape_label(*key)}: instances with the same parameters elaborate to "
                             f"{sorted(shape['cells'])} own cells")

    # exact cover, same module and parameters anywhere in the build
    for build in builds:
        for instance in build.instances.values():
            key = (instance["definition"], instance["params"])
            if key in shapes:
                shape = shapes[key]
                if instance["cells"] in shape["cells"]:
                    shape.setdefault("exact", set()).add(build.name)
                else:
                    shape.setdefault("differs", set()).add(build.name)

    # Cover at another size: an instance in the build with the same module and
    # parameters but N_MAX, and below it the same modules at the same paths.
    for build in builds:
        for root_path, root in build.instances.items():
            root_params = dict(root["params"])
            if SIZE_PARAMETER not in root_params:
                continue
            for top in tops:
                for path, instance in top.instances.items():
                    params = dict(instance["params"])
                    if instance["definition"] != root["definition"] or SIZE_PARAMETER not in params \
                            or params[SIZE_PARAMETER] == root_params[SIZE_PARAMETER] \
                            or {**params, SIZE_PARAMETER: None} != {**root_params, SIZE_PARAMETER: None}:
                        continue
                    for below, child in top.instances.items():
                        if below != path and not below.startswith(path + "."):
                            continue
                        match = build.instances.get(root_path + below[len(path):])
                        if match and match["definition"] == child["definition"]:
                            shape = shapes[(child["definition"], child["params"])]
                            shape.setdefault("sized", {})[build.name] = root_params[SIZE_PARAMETER]

    header = ["shape"] + [f"in {top.name}" for top in tops] + ["own cells", "macros", "logic", "builds"]
    if args.routed:
        header.append("routed")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    missing = []
    unrouted = []
    with_logic = 0
    for key, shape in shapes.items():
        exact = sorted(shape.get("exact", ()))
        sized = {name: size for name, size in sorted(shape.get("sized", {}).items()) if name not in exact}
        names = exact + [f"{name} at {SIZE_PARAMETER} {size}" for name, size in sized.items()]
        names += [f"not {name}, whose logic differs" for name in sorted(shape.get("differs", ()))]
        if shape["synth"]:
            own = max(shape["synth"])
            shown = f"{own} synth"
        else:
            own = next(iter(shape["cells"]))
            shown = str(own)
        logic = own > 0
        with_logic += logic
        row = [shape_label(*key)] + [str(shape["count"][top.name]) for top in tops]
        row += [shown, str(shape["macros"]), "yes" if logic else "no", ", ".join(names) or "none"]
        if logic and not exact and not sized:
            missing.append(shape_label(*key))
        if args.routed:
            done = [name for name in exact + list(sized) if routed[name][0]]
            row.append(", ".join(done) or "none")
            if logic and not done:
                unrouted.append(shape_label(*key))
        print("| " + " | ".join(row) + " |")

    print()
    source = "the elaborated design after proc and opt_clean"
    if stats:
        source = f"the synthesis statistics of {' and '.join(stats)} (marked synth), else {source}"
    print(f"{len(shapes)} shapes in {' and '.join(top.name for top in tops)}, {with_logic} with logic of their own, "
          f"{len(builds)} builds. Own cells are the cells other than submodule instances, macros included, "
          f"from {source}.")
    print(f"\nin no build: {len(missing)}" + "".join(f"\n  {label}" for label in missing))
    if args.routed:
        print()
        for build in builds:
            print(f"{build.name}: {routed[build.name][1]}")
        print(f"\nin no routed build: {len(unrouted)}" + "".join(f"\n  {label}" for label in unrouted))
        if unrouted:
            print("build_cover: FAILED, the routed builds do not cover every shape with logic of its own")
            return 1
    return 0

if __name__ == "__main__":
    sys.exit(main())
