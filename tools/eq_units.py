"""Prove each module of a netlist equal to its RTL with eqcheck, the modules below it taken as boxes.

A flat netlist holds one module and is proved whole. A module that synthesis wrote in variants
(m, m$1, m$2 ..), one for each place, is proved against the RTL module m, with the parameters
that its place gives m; these are read from a reference of the parent, whose box file names them.
"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

RESULTS = {
    0: "PASS",
    1: "FAIL not equivalent",
    2: "FAIL undecided",
    3: "FAIL netlist refused",
    4: "FAIL job refused",
    5: "FAIL did not run",
}
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}
IGNORED = ["TAPCELL_*", "FILLER*", "DECAP*"]
VARIANT = re.compile(r"\$v?\d+$")
BOX_PARAMS = re.compile(r"^// (\S+): ([\w$]+) #\((.*)\)$", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+\s|[A-Za-z_][\w$\[\].]*)\s*\(", re.M)


def split_modules(text):
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(.*?^endmodule\b", text, re.M | re.S):
        modules[match.group(1)] = match.group(0)
    return modules


def instances(body):
    head = body.index(";")
    for match in INSTANCE.finditer(body, head):
        kind = match.group(1)
        if kind not in ("input", "output", "inout", "wire", "assign", "module", "endmodule", "reg"):
            yield kind


def rtl_name(name):
    return VARIANT.sub("", name)


def folder_name(name):
    return name.replace("$", "_")


def sources(file_list):
    root = file_list.parent
    for line in file_list.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "//")):
            yield str(root / line)


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def write_job(path, unit, libs, golden_x, stages, resets, args):
    folder = folder_name(unit)
    lines = [
        "input_paths:",
        f"  - ['{folder}/ref.v', '{folder}/ref.v.boxes']",
        f"  - ['{folder}/net.v', '{folder}/ref.v.boxes']",
        f"verilog_design1_top: '{rtl_name(unit)}'",
        f"verilog_design2_top: '{unit}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"budget_wall_s: {args.budget}",
        f"budget_rss_gb: {args.rss_gb}",
        f"threads: {args.threads}",
        f"report_json: {folder}/report.json",
        f"log_file: {folder}/eqcheck.log",
    ]
    if resets:
        lines.append("reset: {" + ", ".join(f"{name}: {level}" for name, level in resets) + "}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    if stages:
        lines.append(f"hints: {quoted([stages])}")
    if args.ignore_physical:
        lines.append(f"ignored_cells: {quoted(IGNORED)}")
    path.write_text("\n".join(lines) + "\n")


def reference(module, params, boxes, libs, args, path, extra=()):
    command = ["gatesyn", "ref", "--top", module, "-I", str(args.include), "-o", str(path),
               "--findings", str(path.with_suffix(".findings")), *extra]
    for define in args.define:
        command += ["-D", define]
    for param in params:
        command += ["-G", param]
    for lib in libs:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    command += list(sources(args.file_list))
    with open(path.with_suffix(".log"), "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode


def place_params(modules, libs, args, out):
    """Parameters of each module at its place, from the top down; None where they cannot be told."""
    params = {args.top: list(args.param)}
    order = [args.top]
    folder = out / "places"
    folder.mkdir(parents=True, exist_ok=True)
    for parent in order:
        children = sorted({k for k in instances(modules[parent]) if k in modules and k != parent})
        order += [child for child in children if child not in params and child not in order]
        if not children:
            continue
        if params.get(parent) is None:
            for child in children:
                params[child] = None
            continue

        # a box with parameters gets a name of its own and a comment that gives their values
        path = folder / f"{folder_name(parent)}.v"
        status = reference(rtl_name(parent), params[parent], sorted({rtl_name(c) for c in children}),
                           libs, args, path, ["--boxes-by-parameters"])
        sets = {}
        if status == 0:
            for box, module, values in BOX_PARAMS.findall(Path(f"{path}.boxes").read_text()):
                sets.setdefault(module, {})[box] = [f"{name}={value}" for name, value in
                                                    re.findall(r"\.(\w+)\(([^()]*)\)", values)]
        for child in children:
            found = sets.get(rtl_name(child), {})
            if status != 0 or len(found) > 1:
                given = None
            else:
                given = next(iter(found.values()), [])
            if child in params and params[child] != given:
                given = None
            params[child] = given
    return params


def prove(unit, modules, params, libs, args, out):
    body = modules[unit]
    kinds = list(instances(body))
    cells = sum(1 for k in kinds if k not in modules)
    children = {k for k in kinds if k in modules and k != unit}
    boxes = sorted({rtl_name(k) for k in children})
    folder = out / folder_name(unit)
    folder.mkdir(parents=True, exist_ok=True)

    # every variant below has the ports of its RTL module, so each is taken as that box
    for child in sorted(children - set(boxes), key=len, reverse=True):
        body = re.sub(rf"^(\s*){re.escape(child)}(?=\s)", rf"\g<1>{rtl_name(child)}", body, flags=re.M)
    (folder / "net.v").write_text(body + "\n")

    if params.get(unit) is None:
        return cells, boxes, "FAIL parameters of its place unknown", 0.0, ""
    status = reference(rtl_name(unit), params[unit], boxes, libs, args, folder / "ref.v")
    if status != 0:
        return cells, boxes, f"FAIL reference not written (exit {status})", 0.0, ""

    kinds_found = {line.split()[0] for line in (folder / "ref.findings").read_text().splitlines() if line.strip()}
    golden_x = "dont_care" if kinds_found & X_KINDS else "free"
    stages = ""
    if args.unit_stages and (Path(args.unit_stages) / rtl_name(unit) / "stages").is_dir():
        stages = os.path.realpath(Path(args.unit_stages) / rtl_name(unit) / "stages")
    elif args.stages:
        stages = os.path.realpath(args.stages)
    ports = set(re.findall(r"[\w$]+", body[: body.index(";")]))
    resets = [reset.split("=", 1) for reset in args.reset if reset.split("=", 1)[0] in ports]
    write_job(folder / "job.yaml", unit, libs, golden_x, stages, resets, args)

    start = time.monotonic()
    with open(folder / "eqcheck.out", "w") as log:
        status = subprocess.run(["eqcheck", "--config", f"{folder_name(unit)}/job.yaml"], cwd=out,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    verdict = ""
    ladder = "used"
    for line in (folder / "eqcheck.out").read_text().splitlines():
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
        if line.startswith("eqcheck: ladder left out:"):
            ladder = "left out"
    result = RESULTS.get(status, f"FAIL exit {status}")
    reset = " ".join(f"{name}={level}" for name, level in resets) or "none"
    given = " ".join(params[unit]) or "none"
    hints = f"{stages} ({ladder})" if stages else "none"
    note = f"golden_x {golden_x}; reset {reset}; parameters {given}; hints {hints}; {verdict}"
    return cells, boxes, result, seconds, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--file-list", type=Path, required=True)
    parser.add_argument("--include", required=True)
    parser.add_argument("--top", default="kc_chol")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--stages", default="")
    parser.add_argument("--unit-stages", default="")
    parser.add_argument("--reset", action="append", default=[])
    parser.add_argument("--reset-cycles", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--rss-gb", type=int, default=8)
    parser.add_argument("--units", default="")
    parser.add_argument("--ignore-physical", action="store_true")
    args = parser.parse_args()

    # eqcheck refuses paths through symbolic links, so everything is passed as real paths
    out = Path(os.path.realpath(args.out))
    out.mkdir(parents=True, exist_ok=True)
    libs = [os.path.realpath(lib) for lib in args.lib]
    args.file_list = Path(os.path.realpath(args.file_list))
    args.include = os.path.realpath(args.include)
    modules = split_modules(Path(args.netlist).read_text())
    if args.top not in modules:
        print(f"eq: no module {args.top} in {args.netlist}")
        return 1
    # a unit named on the command line brings its variants
    units = sorted(modules, key=lambda m: len(modules[m]))
    if args.units:
        named = args.units.split()
        units = [m for m in units if rtl_name(m) in named] + [m for m in named if m not in map(rtl_name, modules)]
    params = place_params(modules, libs, args, out)

    failed = 0
    summary = []
    for unit in units:
        if unit not in modules:
            line = f"eq: {unit:<18} {'-':>8} cells  FAIL not in the netlist"
            failed += 1
        else:
            cells, boxes, result, seconds, note = prove(unit, modules, params, libs, args, out)
            failed += not result.startswith("PASS")
            inside = f" (boxes: {' '.join(boxes)})" if boxes else ""
            line = f"eq: {unit:<18} {cells:>8} cells  {result:<22} {seconds:7.0f} s{inside}"
            (out / folder_name(unit) / "verdict.txt").write_text(note + "\n")
        print(line, flush=True)
        summary.append(line)
    summary.append(f"eq: {len(units) - failed} of {len(units)} units passed")
    print(summary[-1])
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
