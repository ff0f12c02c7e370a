"""Line and branch coverage of the RTL from merged Verilator data, the RTL cover points and the env cover points."""

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"

# cover points of the top-level test plans
PLANNED = (
    [f"order_{n}" for n in range(1, 17)]
    + [f"status_{s}" for s in ("DONE", "NOT_PD", "WINDOW_ERR", "BAD_DESC")]
    + [f"fail_col_{c}" for c in range(16)]
    + ["phase_0", "phase_1", "rcp_limit", "sat"]
    + [f"arlen_{n}" for n in range(8)]
    + ["reads_outstanding_16", "writes_outstanding_32", "r_interleaved"]
)
QR_PLANNED = (
    [f"status_{s}" for s in ("DONE", "RANK_DEF", "READ_ERR", "WRITE_ERR", "WINDOW_ERR", "BAD_DESC")]
    + [f"fail_col_{c}" for c in range(8)]
    + ["phase_0", "phase_1", "sat"]
    + [f"arlen_{n}" for n in range(8)]
    + ["reads_outstanding_16", "writes_outstanding_32", "r_interleaved"]
)

# per block: file list, planned cover points, and the RTL cover properties printed with their counts
BLOCKS = {
    "chol": ("kc_chol.f", PLANNED, ["sched_slot_reuse_next_cycle_c"]),
    "qr": ("kc_qr.f", QR_PLANNED, ["slot_reuse_next_cycle_c", "seq_rebind_next_c"]),
}

COVER_LINE = re.compile(r"cover points hit: (.*)$")
COVER_LABEL = re.compile(r"`KC_COVER\(\s*(\w+)\s*,")

# verilator types some if and case arms as lines, so arms are told apart by their comment
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "0")
        self.kind = fields["t"]
        self.comment = fields.get("o", "")
        self.count = count
        self.lines = expand(fields.get("S", "")) or {self.line}

    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)


def expand(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def block_files(name):
    """Source files of rtl/ in the file list of a block."""
    listed = (RTL / BLOCKS[name][0]).read_text().split()
    return [entry for entry in listed if entry.endswith(".sv")]


def cover_labels(files):
    """Cover property labels of each source file."""
    return {name: COVER_LABEL.findall((RTL / name).read_text()) for name in files}


def read_records(path, kinds):
    """The fields and count of every point of rtl/*.sv whose type is one of kinds."""
    for text in Path(path).read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        if fields.get("t") not in kinds:
            continue
        source = Path(os.path.normpath(fields["f"]))
        if source.parent != RTL or source.suffix != ".sv":
            continue
        fields["f"] = source.name
        yield fields, int(count)


def read_points(path):
    return [Point(fields, count) for fields, count in read_records(path, ("line", "branch"))]


def read_rtl_covers(path, sources):
    """Hits of each cover property of the source files, summed over its instances."""
    counts = defaultdict(int)
    for fields, count in read_records(path, ("user",)):
        if fields["f"] in sources:
            counts[fields["o"]] += count
    return counts


def read_unreachable(path):
    """Each entry is: property | reason."""
    entries = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        name, _, reason = (part.strip() for part in text.partition("|"))
        if not name or not reason:
            sys.exit(f"{path}:{number}: expected 'property | reason'")
        entries[name] = reason
    return entries


def read_exclusions(path):
    """Each entry is: files | first line text | last line text | arm | reason."""
    entries = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 5 or not parts[0] or not parts[1] or not parts[4]:
            sys.exit(f"{path}:{number}: expected 'files | from | to | arm | reason'")
        entries.append((number, *parts[:4]))
    return entries


def excluded_lines(entries, path):
    """Excluded lines per file and arm (an empty arm for every point), the single lines, and unused entries."""
    lines = defaultdict(set)
    single = defaultdict(set)
    unused = []
    for number, pattern, start, stop, arm in entries:
        matched = False
        for source_path in sorted(RTL.glob(pattern)):
            source = source_path.read_text().splitlines()
            index = 0
            while index < len(source):
                if start in source[index]:
                    last = index
                    if stop:
                        following = range(index + 1, len(source))
                        last = next((j for j in following if stop in source[j]), None)
                        if last is None:
                            sys.exit(f"{path}:{number}: no '{stop}' after line {index + 1} of {source_path.name}")
                    lines[(source_path.name, arm)].update(range(index + 1, last + 2))
                    if not stop:
                        single[source_path.name].add(index + 1)
                    matched = True
                    index = last
                index += 1
        if not matched:
            unused.append(f"exclusion on line {number} of {path} matches nothing")
    return lines, single, unused


def is_excluded(point, skip):
    return point.lines <= skip.get((point.file, ""), set()) or (
        point.lines <= skip.get((point.file, point.comment), set())
    )


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def measure(points, skip, single, sources):
    """Per file of sources: line and branch counts after the exclusions, and the missed places."""
    line_count = defaultdict(dict)
    branches = defaultdict(dict)
    excluded_hit = defaultdict(int)
    for point in points:
        if point.file not in sources:
            continue
        if is_excluded(point, skip):
            # a single excluded line is claimed to be unreachable
            if point.count and point.lines <= single[point.file]:
                excluded_hit[(point.file, point.line, point.comment)] += point.count
            continue
        for line in point.lines - skip.get((point.file, ""), set()):
            seen = line_count[point.file]
            seen[line] = max(seen.get(line, 0), point.count)
        if point.comment in ARMS:
            arms = branches[point.file]
            arms[point.key()] = arms.get(point.key(), 0) + point.count
    files = sorted(sources)
    table = []
    missed = []
    for name in files:
        lines = line_count.get(name, {})
        arms = branches.get(name, {})
        line_hit = sum(1 for count in lines.values() if count)
        arm_hit = sum(1 for count in arms.values() if count)
        table.append((name, line_hit, len(lines), arm_hit, len(arms)))
        text = (RTL / name).read_text().splitlines()
        missed += [
            f"{name}:{line} line: {text[line - 1].strip()}"
            for line, count in sorted(lines.items())
            if not count
        ]
        missed += [
            f"{name}:{key[1]} {key[4]} arm: {text[key[1] - 1].strip()}"
            for key, count in sorted(arms.items(), key=lambda item: item[0][1])
            if not count
        ]
    return table, missed, excluded_hit


def read_cover_points(run_dirs):
    counts = defaultdict(int)
    for run in run_dirs:
        log = Path(run) / "sim.log"
        if not log.exists():
            continue
        for text in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.search(text)
            if not match:
                continue
            for item in match.group(1).split(","):
                name, _, value = item.strip().partition("=")
                if value.isdigit():
                    counts[name] += int(value)
    return counts


def read_results(run_dirs):
    rows = []
    for run in run_dirs:
        results = Path(run) / "results.xml"
        if not results.exists():
            rows.append((Path(run).name, 0, 0, "no results.xml"))
            continue
        passed = failed = 0
        names = []
        for case in ET.parse(results).getroot().iter("testcase"):
            if case.find("skipped") is not None:
                continue
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
                names.append(case.get("name"))
            else:
                passed += 1
        rows.append((Path(run).name, passed, failed, " ".join(names)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("runs", nargs="*", help="run folders with sim.log and results.xml")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="chol", help="block whose files are measured")
    parser.add_argument("--exclusions", default=str(Path(__file__).with_name("exclusions.txt")))
    parser.add_argument("--unreachable", default=str(Path(__file__).with_name("unreachable.txt")))
    parser.add_argument("--waived", default=str(Path(__file__).with_name("waived.txt")))
    parser.add_argument("--qr-only", default=str(Path(__file__).with_name("qr_only.txt")),
                        help="cover properties of shared files that only the QR parameters build")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed lines and branches")
    args = parser.parse_args()

    entries = read_exclusions(args.exclusions)
    skip, single, unused = excluded_lines(entries, args.exclusions)
    sources = block_files(args.block)
    _, planned, named = BLOCKS[args.block]
    table, missed, excluded_hit = measure(read_points(args.data), skip, single, set(sources))
    failures = list(unused)
    print(f"coverage of {args.block}")

    # test results
    for module, passed, failed, names in read_results(args.runs):
        print(f"tests {module}: {passed} pass, {failed} fail {names}".rstrip())

    # per file and total
    for name, line_hit, line_found, arm_hit, arm_found in table:
        if not line_found:
            print(f"FIGURE {name:<22} no lines or branches")
            continue
        print(
            f"FIGURE {name:<22} line {percent(line_hit, line_found):6.1f}% ({line_hit}/{line_found})"
            f"  branch {percent(arm_hit, arm_found):6.1f}% ({arm_hit}/{arm_found})"
        )
    line_hit, line_found, arm_hit, arm_found = (sum(row[i] for row in table) for i in range(1, 5))
    line_total = percent(line_hit, line_found)
    arm_total = percent(arm_hit, arm_found)
    print(f"FIGURE total line {line_total:.1f}% ({line_hit}/{line_found})")
    print(f"FIGURE total branch {arm_total:.1f}% ({arm_hit}/{arm_found})")
    if line_total < args.minimum:
        failures.append(f"line coverage {line_total:.1f}% is under {args.minimum:g}%")
    if arm_total < args.minimum:
        failures.append(f"branch coverage {arm_total:.1f}% is under {args.minimum:g}%")

    for (name, line, comment), count in sorted(excluded_hit.items()):
        print(f"note: excluded {name}:{line} {comment} point was hit {count} times")
    if args.missed:
        Path(args.missed).write_text("".join(f"{entry}\n" for entry in missed))
        print(f"{len(missed)} missed lines and branch arms listed in {args.missed}")

    # rtl cover properties, every one hit unless it is listed as unreachable
    rtl_counts = read_rtl_covers(args.data, set(sources))
    labels = cover_labels(sources)
    own = {label for names in labels.values() for label in names}
    every = own | {label for names in cover_labels(p.name for p in RTL.glob("*.sv")).values() for label in names}
    unreachable = {}
    for name, reason in read_unreachable(args.unreachable).items():
        if name not in every:
            failures.append(f"unreachable cover property {name} is in no file of rtl/")
        elif name in own:
            unreachable[name] = reason
    waived = {}
    for name, reason in read_unreachable(args.waived).items():
        if name not in every:
            failures.append(f"waived cover property {name} is in no file of rtl/")
        elif name in own:
            waived[name] = reason
    if not rtl_counts:
        failures.append("no cover properties in the coverage data, the model needs --coverage-user")
    # a shared file's cover properties under the QR parameters are not built in kc_chol
    qr_only = read_unreachable(args.qr_only)
    for name in qr_only:
        if name not in every:
            failures.append(f"QR-only cover property {name} is in no file of rtl/")
        elif args.block != "qr" and name in rtl_counts:
            failures.append(f"cover property {name} is listed as QR-only but is built in {args.block}")
    for source, names in labels.items():
        for name in names:
            if name in rtl_counts:
                continue
            if args.block != "qr" and name in qr_only:
                print(f"  not built in {args.block}: {name} ({qr_only[name]})")
                continue
            failures.append(f"cover property {name} of {source} is not in the coverage data")
    print("cover properties of the RTL:")
    for name in named:
        print(f"  {name:<40}{rtl_counts.get(name, 0):>8}")
        if name not in rtl_counts:
            failures.append(f"cover property {name} is not in the coverage data")
    missed_rtl = sorted(name for name in rtl_counts
                        if not rtl_counts[name] and name not in unreachable and name not in waived)
    hit = sum(1 for count in rtl_counts.values() if count)
    print(f"  {hit} of {len(rtl_counts)} hit, {len(unreachable)} listed as unreachable, {len(waived)} waived")
    for name in missed_rtl:
        failures.append(f"cover property {name} never hit")
    for name in sorted(unreachable):
        if name not in rtl_counts:
            continue
        if rtl_counts[name]:
            failures.append(f"cover property {name} is listed as unreachable but was hit {rtl_counts[name]} times")
        else:
            print(f"  unreachable {name}: {unreachable[name]}")
    for name in sorted(waived):
        if name not in rtl_counts:
            continue
        if rtl_counts[name]:
            failures.append(f"cover property {name} is waived but was hit {rtl_counts[name]} times")
        else:
            print(f"  waived, not reached {name}: {waived[name]}")

    # env cover points
    counts = read_cover_points(args.runs)
    print("cover points of the test plan:")
    for name in planned:
        print(f"  {name:<24}{counts.get(name, 0):>8}")
        if not counts.get(name):
            failures.append(f"cover point {name} never hit")
    extra = sorted(set(counts) - set(planned))
    if extra:
        print("other cover points: " + ", ".join(f"{name}={counts[name]}" for name in extra))

    for failure in failures:
        print(f"coverage of {args.block}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
