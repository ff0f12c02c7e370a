"""Prove each module of a netlist equal to its RTL with eqcheck, the modules below it taken as boxes.

A flat netlist holds one module and is proved whole.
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


def sources(file_list):
    root = file_list.parent
    for line in file_list.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "//")):
            yield str(root / line)


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def write_job(path, unit, libs, golden_x, stages, resets, args):
    lines = [
        "input_paths:",
        f"  - ['{unit}/ref.v', '{unit}/ref.v.boxes']",
        f"  - ['{unit}/net.v', '{unit}/ref.v.boxes']",
        f"verilog_design1_top: '{unit}'",
        f"verilog_design2_top: '{unit}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"budget_wall_s: {args.budget}",
        f"budget_rss_gb: {args.rss_gb}",
        f"threads: {args.threads}",
        f"report_json: {unit}/report.json",
        f"log_file: {unit}/eqcheck.log",
    ]
    if resets:
        lines.append("reset: {" + ", ".join(f"{name}: {level}" for name, level in resets) + "}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    if stages:
        lines.append(f"hints: {quoted([stages])}")
    if args.ignore_physical:
        lines.append(f"ignored_cells: {quoted(IGNORED)}")
    path.write_text("\n".join(lines) + "\n")


def prove(unit, modules, libs, args, out):
    body = modules[unit]
    kinds = list(instances(body))
    boxes = sorted({k for k in kinds if k in modules and k != unit})
    cells = sum(1 for k in kinds if k not in modules)
    folder = out / unit
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "net.v").write_text(body + "\n")

    command = ["gatesyn", "ref", "--top", unit, "-I", str(args.include), "-o", str(folder / "ref.v"),
               "--findings", str(folder / "findings.txt")]
    for define in args.define:
        command += ["-D", define]
    for param in args.param if unit == args.top else []:
        command += ["-G", param]
    for lib in libs:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    command += list(sources(args.file_list))
    with open(folder / "ref.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        return cells, boxes, f"FAIL reference not written (exit {status})", 0.0, ""

    kinds_found = {line.split()[0] for line in (folder / "findings.txt").read_text().splitlines() if line.strip()}
    golden_x = "dont_care" if kinds_found & X_KINDS else "free"
    stages = ""
    if args.unit_stages and (Path(args.unit_stages) / unit / "stages").is_dir():
        stages = os.path.realpath(Path(args.unit_stages) / unit / "stages")
    elif args.stages:
        stages = os.path.realpath(args.stages)
    ports = set(re.findall(r"[\w$]+", body[: body.index(";")]))
    resets = [reset.split("=", 1) for reset in args.reset if reset.split("=", 1)[0] in ports]
    write_job(folder / "job.yaml", unit, libs, golden_x, stages, resets, args)

    start = time.monotonic()
    with open(folder / "eqcheck.out", "w") as log:
        status = subprocess.run(["eqcheck", "--config", f"{unit}/job.yaml"], cwd=out,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    verdict = ""
    for line in (folder / "eqcheck.out").read_text().splitlines():
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
    result = RESULTS.get(status, f"FAIL exit {status}")
    reset = " ".join(f"{name}={level}" for name, level in resets) or "none"
    note = f"golden_x {golden_x}; reset {reset}; hints {stages or 'none'}; {verdict}"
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
    parser.add_argument("--rss-gb", type=int, default=10)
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
    units = args.units.split() if args.units else sorted(modules, key=lambda m: len(modules[m]))

    failed = 0
    summary = []
    for unit in units:
        if unit not in modules:
            line = f"eq: {unit:<14} {'-':>8} cells  FAIL not in the netlist"
            failed += 1
        else:
            cells, boxes, result, seconds, note = prove(unit, modules, libs, args, out)
            failed += not result.startswith("PASS")
            inside = f" (boxes: {' '.join(boxes)})" if boxes else ""
            line = f"eq: {unit:<14} {cells:>8} cells  {result:<22} {seconds:7.0f} s{inside}"
            (out / unit / "verdict.txt").write_text(note + "\n")
        print(line, flush=True)
        summary.append(line)
    summary.append(f"eq: {len(units) - failed} of {len(units)} units passed")
    print(summary[-1])
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
