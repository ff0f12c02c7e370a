#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of rtl/ and run the test that must catch it."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.csv")
MAX_WAIVERS = 2

FAILED_TEST = re.compile(r"cocotb\.regression\s+(\S+) failed")
FAILED_ASSERTION = re.compile(r"^ERROR: \S+: \S+: (\w+_a)\b")
BUILD_ERROR = re.compile(r"^\S+:\d+:(?:\d+:)? (?:error|fatal)\b.*$", re.MULTILINE)
ERROR_LINE = re.compile(r"^ERROR: \S+:\d+: .*$", re.MULTILINE)


BLOCK_PREFIX = {"chol": "m", "qr": "q"}


def proof_of(row):
    """The equivalence script named in the waiver column, if the row is closed by a proof."""
    match = re.search(r"\b([mq]\d+\.(?:ys|sby))\b", row.get("waiver", ""))
    return Path(__file__).with_name(match.group(1)) if match else None


def is_waiver(row):
    return bool(row.get("waiver")) and proof_of(row) is None


def prove(row, folder, timeout):
    script = proof_of(row)

    # sby resolves its file list from where the script lies, so it runs from a copy in the mutant folder
    if script.suffix == ".sby":
        shutil.copy2(script, folder / script.name)
        command = ["sby", "-f", script.name]
    else:
        command = ["yosys", "-q", "-s", str(script)]
    with (folder / "proof.log").open("w") as log:
        try:
            result = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "survived", f"{script.name} timed out after {timeout:.0f} s"
    if result.returncode == 0:
        return "equivalent", f"proved by {script.name}"
    return "survived", f"{script.name} failed, see {folder / 'proof.log'}"


def read_table(path):
    lines = [l for l in path.read_text().splitlines() if not l.startswith("#")]
    return list(csv.DictReader(lines))


# a private copy of the tree for one mutant


def prepare(row, base):
    folder = base / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copy2(ROOT / "Makefile", folder / "Makefile")
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / name, folder / name, ignore=ignore)
    if not row["file"]:
        return folder, None

    target = folder / row["file"]
    if proof_of(row):
        (folder / "gold").mkdir()
        shutil.copy2(ROOT / row["file"], folder / "gold" / target.name)
    lines = target.read_text().splitlines(keepends=True)

    # other edits can move the line, so the nearest line with the same text is taken
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return folder, "line gone"
    number = min(matches, key=lambda n: abs(n - int(row["line"])))
    old = lines[number - 1]
    indent = old[: len(old) - len(old.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return folder, None


# judging one finished or stopped run


def judge(folder, status, timed_out, early):
    logs = sorted((folder / "build").glob("*/sim.log"))
    text = "\n".join(p.read_text(errors="replace") for p in logs)
    make_log = (folder / "make.log").read_text(errors="replace")

    if early:
        return "killed", early
    build_error = BUILD_ERROR.search(text)
    if build_error:
        return "does not build", build_error.group(0)[:100]
    if timed_out:
        return "survived", "time-out"

    results = sorted((folder / "build").glob("*/results.xml"))
    failed = []
    ran = 0
    for path in results:
        for case in ET.parse(path).getroot().iter("testcase"):
            ran += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failed.append(case.get("name"))
    assertion = assertion_of(text)
    if failed:
        return "killed", "failed " + " ".join(failed)
    if assertion:
        return "killed", f"assertion {assertion}"
    if results and not ran:
        return "survived", "no test ran"
    if not logs:
        return "does not build", first_error(make_log)
    # a cocotb run that wrote no results never ran its tests, so it decides nothing
    if ("cocotb" in text or "COCOTB_TEST_MODULES" in make_log) and not results:
        return "does not build", "no results file"
    if status != 0:
        evidence = first_error(text)
        if not evidence:
            return "does not build", first_error(make_log) or "test exit status without a failure"
        return "killed", evidence
    return "survived", ""


def assertion_of(text):
    for line in ERROR_LINE.findall(text):
        match = FAILED_ASSERTION.match(line)
        if match:
            return match.group(1)
    return None


def first_error(text):
    for line in text.splitlines():
        if re.search(r"error|fail|mismatch", line, re.I):
            return line.strip()[:100]
    return ""


def early_verdict(folder):
    """A failing test or a failed assertion already decides the mutant."""
    for log in (folder / "build").glob("*/sim.log"):
        text = log.read_text(errors="replace")
        match = FAILED_TEST.search(text)
        if match:
            return "failed " + match.group(1).split(".")[-1]
        assertion = assertion_of(text)
        if assertion and "cocotb" in text:
            return f"assertion {assertion}"
    return None


def run_one(row, base, timeout, venv):
    start = time.monotonic()
    folder, problem = prepare(row, base)
    if problem:
        return row, "removed", problem, 0.0

    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if row["filter"]:
        env["COCOTB_TEST_FILTER"] = row["filter"]
    command = [
        "make",
        "--no-print-directory",
        "-C",
        str(folder),
        row["target"],
        f"BUILD={folder / 'build'}",
        f"VENV={venv}",
    ]
    with (folder / "make.log").open("w") as log:
        process = subprocess.Popen(
            command, stdout=log, stderr=subprocess.STDOUT, env=env, start_new_session=True
        )
        timed_out = False
        early = None
        while process.poll() is None:
            time.sleep(1)
            early = early_verdict(folder)
            if early:
                break
            if time.monotonic() - start > timeout:
                timed_out = True
                break
        if process.poll() is None:
            # the make recipe and the simulator below it share the session started above
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(10)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
    result, detail = judge(folder, process.returncode, timed_out, early)
    if result == "survived" and proof_of(row):
        result, detail = prove(row, folder, timeout)
    return row, result, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--venv", type=Path, default=ROOT / "build" / "venv")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=float, default=300.0, help="wall-clock seconds per mutant")
    parser.add_argument("--only", nargs="*", help="ids to run")
    parser.add_argument("--block", choices=sorted(BLOCK_PREFIX), help="run the rows of one block only")
    parser.add_argument("--baseline", action="store_true", help="also run every target unmutated")
    args = parser.parse_args()

    rows = read_table(args.table)
    pairs = {(r["target"], r["filter"]) for r in rows}
    if args.block:
        rows = [r for r in rows if re.fullmatch(rf"{BLOCK_PREFIX[args.block]}\d+", r["id"])]
        pairs = {(r["target"], r["filter"]) for r in rows}
    if args.only is not None:
        rows = [r for r in rows if r["id"] in args.only]
    if args.baseline:
        for index, (target, test_filter) in enumerate(sorted(pairs)):
            rows.insert(index, {"id": f"base{index}", "file": "", "line": "", "old": "", "new": "",
                                "operator": "", "class": "", "target": target,
                                "filter": test_filter, "waiver": ""})
    waived = [r["id"] for r in read_table(args.table) if is_waiver(r)]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
        return 2

    # make runs inside each mutant's folder, so relative paths would point elsewhere
    args.build = args.build.resolve()
    args.venv = args.venv.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    began = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda r: run_one(r, args.build, args.timeout, args.venv), rows))
    elapsed = time.monotonic() - began

    # results
    shown = []
    for row, result, detail, seconds in outcomes:
        if row["id"].startswith("base"):
            result = "clean" if result == "survived" else "baseline failed"
        elif result == "survived" and is_waiver(row):
            result, detail = "waived", row["waiver"]
        shown.append((row, result, detail, seconds))

    header = f"{'id':6} {'file':24} {'line':>4} {'class':8} {'target':15} {'result':14} {'time':>5}  detail"
    print(header)
    print("-" * len(header))
    for row, result, detail, seconds in shown:
        print(f"{row['id']:6} {row['file'][4:]:24} {row['line']:>4} {row['class']:8} {row['target']:15} "
              f"{result:14} {seconds:5.0f}  {detail}")
    with (args.build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "file", "line", "class", "target", "filter", "result", "detail", "seconds"])
        for row, result, detail, seconds in shown:
            writer.writerow([row["id"], row["file"], row["line"], row["class"], row["target"],
                             row["filter"], result, detail, f"{seconds:.0f}"])

    counts = {}
    for _, result, _, _ in shown:
        counts[result] = counts.get(result, 0) + 1
    print(f"{len(shown)} runs in {elapsed:.0f} s: " + ", ".join(f"{n} {k}" for k, n in sorted(counts.items())))
    survivors = [row["id"] for row, result, _, _ in shown if result == "survived"]
    bad_baseline = [row["id"] for row, result, _, _ in shown if result == "baseline failed"]
    if bad_baseline:
        print("unmutated runs failed: " + " ".join(bad_baseline))
        return 1
    if survivors:
        print("survivors without a waiver: " + " ".join(survivors))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
