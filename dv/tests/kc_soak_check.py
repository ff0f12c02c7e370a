"""Outcome of soak seeds from their run folders, and the summary over a list of seeds."""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

KNOWN = Path(__file__).resolve().parents[1] / "known_failures.txt"
SOAK_LINE = re.compile(r"SOAK (seed=\d+ .*outcome=\w+ .*)$")
FIELD = re.compile(r"(\w+)=(\S*)")


class Block:
    """What a block's SOAK line shows per seed, what the total sums, and its known-failure names."""

    def __init__(self, known_prefix, layout, totals):
        self.known_prefix = known_prefix
        self.layout = layout
        self.totals = totals

    def figures(self, fields):
        return self.layout.format(**fields) if fields else self.layout.format_map(Unknown())


class Unknown(dict):
    def __missing__(self, key):
        return "?"


BLOCKS = {
    "chol": Block("soak_seed_", "jobs {jobs:>4} (+{discarded} dropped)  clients {clients}  errors {errors:>3}  "
                  "cycles {cycles:>7}", ("jobs", "discarded", "errors", "cycles")),
    "qr": Block("soak_qr_seed_", "jobs {jobs:>4}  records {records:>4} (+{discarded} dropped)  errors read {read:>2} "
                "write {write:>2} bad {bad_desc:>2} window {window:>2} desc_halt {desc_halt} record_halt "
                "{record_halt}  disables {disables:>2}  resets {resets}  weights {weights:>3}  cycles {cycles:>7}",
                ("jobs", "records", "discarded", "read", "write", "bad_desc", "window", "desc_halt", "record_halt",
                 "disables", "resets", "weights", "cycles")),
}

# the simulator reports a failed assertion as "ERROR: file:line: ..." followed by its scope
ASSERTION = re.compile(r"^ERROR: (\S+:\d+): (.*)$")
SCOPE = re.compile(r"Scope: (\S+)")


def known_seeds(block):
    seeds = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            name, _, reason = line.partition("#")
            match = re.fullmatch(re.escape(block.known_prefix) + r"(\d+)", name.strip())
            if match:
                seeds[int(match.group(1))] = reason.strip()
    return seeds


def judge(block, folder, seed):
    log_path = folder / "sim.log"
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    lines = text.splitlines()
    reasons = []

    # failed assertions of the design
    assertions = []
    for number, line in enumerate(lines):
        match = ASSERTION.match(line)
        if match:
            scope = SCOPE.search(lines[number + 1]) if number + 1 < len(lines) else None
            assertions.append(scope.group(1) if scope else match.group(1))
    if assertions:
        first = sorted(set(assertions))
        reasons.append(f"{len(assertions)} assertion failures ({', '.join(first[:3])})")

    # the cocotb verdict
    results = folder / "results.xml"
    if not results.exists():
        reasons.append("no results.xml")
    else:
        cases = list(ET.parse(results).getroot().iter("testcase"))
        if not cases:
            reasons.append("no test ran")
        for case in cases:
            if case.find("skipped") is not None:
                reasons.append(f"{case.get('name')} skipped")
            elif case.find("failure") is not None or case.find("error") is not None:
                reasons.append(f"{case.get('name')} failed")

    status_path = folder / "exit_status"
    status = status_path.read_text().strip() if status_path.exists() else "missing"
    if status == "124":
        reasons.append("stopped at the wall-clock limit")
    elif status != "0":
        reasons.append(f"simulator exit status {status}")

    summary = next(filter(None, (SOAK_LINE.search(line) for line in lines)), None)
    fields = dict(FIELD.findall(summary.group(1))) if summary else {}
    try:
        figures = block.figures(fields)
    except (KeyError, ValueError):
        reasons.append("SOAK line without the block's figures")
        figures = block.figures({})
    detail = fields.get("detail", "")
    if summary is None:
        reasons.append("no SOAK line in sim.log")
    elif fields.get("outcome") != "pass":
        reasons.append(f"test outcome {fields.get('outcome')}")
    first_error = next((l.strip() for l in lines if " ERROR " in l and "cocotb" in l), "")

    verdict = "PASS" if not reasons else "FAIL"
    line = f"seed {seed:>4}  {figures}  outcome {verdict}"
    if reasons:
        line += "  (" + "; ".join(reasons) + ")"
    totals = " ".join(f"{name}={fields.get(name, '?')}" for name in block.totals)
    (folder / "outcome.txt").write_text(f"{line}\n{detail}\n{first_error}\n{totals}\n")
    return line


def summary(block, base, seeds):
    known = known_seeds(block)
    failed = []
    excused = []
    sums = dict.fromkeys(block.totals, 0)
    for seed in seeds:
        path = base / f"seed_{seed}" / "outcome.txt"
        if not path.exists():
            print(f"seed {seed:>4}  no outcome, the run did not finish")
            failed.append(seed)
            continue
        line, detail, first_error, totals = (path.read_text().splitlines() + ["", "", ""])[:4]
        print(line)
        for name, value in FIELD.findall(totals):
            if value.isdigit():
                sums[name] += int(value)
        if "outcome PASS" in line:
            if seed in known:
                print("           listed as a known failure but passes")
            continue
        if first_error:
            print(f"           first error: {first_error[:300]}")
        if seed in known:
            print(f"           known failure: {known[seed]}")
            excused.append(seed)
        else:
            failed.append(seed)
    passed = len(seeds) - len(failed) - len(excused)
    print("total  " + "  ".join(f"{name} {value}" for name, value in sums.items()))
    print(f"soak: {len(seeds)} seeds, {passed} passed, {len(excused)} known failures, {len(failed)} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--summary", action="store_true", help="summarize the seeds below the folder")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="chol", help="the block whose soak ran")
    parser.add_argument("folder", type=Path)
    parser.add_argument("seeds", type=int, nargs="+")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    if args.summary:
        return summary(block, args.folder, args.seeds)
    print(judge(block, args.folder, args.seeds[0]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
