#!/usr/bin/env python3
"""Draw RTL lines and their faults for the mutant table.

Every row of the table is a deliberate bug that the runner applies to a copy
of rtl/, never to rtl/ itself.
"""

import argparse
import csv
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).with_name("mutants.csv")

FIELDS = ["id", "file", "line", "old", "new", "operator", "class", "target", "filter", "waiver"]
HEADER = "# deliberate test bugs: each row is applied to a copy of rtl/ by run_mutants.py, never to rtl/"

# the units of the block, without the package, the generated table and the shared primitives
UNIT_FILES = [
    "kc_regs.sv",
    "kc_ring.sv",
    "kc_sched.sv",
    "kc_dma_rd.sv",
    "kc_dma_xfer.sv",
    "kc_dma_wr.sv",
    "kc_dma.sv",
    "kc_slot_store.sv",
    "kc_seq.sv",
    "kc_seq_pass.sv",
    "kc_seq_scale.sv",
    "kc_seq_arb.sv",
    "kc_seq_capture.sv",
    "kc_seq_fifo2.sv",
    "kc_dot_array.sv",
    "kc_dot_resbuf.sv",
    "kc_dot_unit.sv",
    "kc_scale_lane.sv",
    "kc_rsqrt.sv",
    "kc_chol.sv",
]

# kc_ring, kc_regs and the other shared units are drawn for kc_chol only
QR_UNIT_FILES = [
    "kc_qr_desc.sv",
    "kc_qr_sched_rr.sv",
    "kc_qr_sched_drr.sv",
    "kc_qr_sched_rec.sv",
    "kc_qr_sched.sv",
    "kc_qr_dma_rd.sv",
    "kc_qr_dma_scan.sv",
    "kc_qr_dma_land.sv",
    "kc_qr_dma_wr.sv",
    "kc_qr_dma.sv",
    "kc_qr_seq_board.sv",
    "kc_qr_seq_slot.sv",
    "kc_qr_seq_order.sv",
    "kc_qr_pipe.sv",
    "kc_qr_seq.sv",
    "kc_qr_gen.sv",
    "kc_qr_rot_lane.sv",
    "kc_qr_rot.sv",
    "kc_qr_rstore.sv",
    "kc_qr_back_step.sv",
    "kc_qr_back.sv",
    "kc_qr.sv",
]

PER_CLASS = 15
PER_FILE = 4

# each block has its own units, build check, id prefix and seed
BLOCKS = {
    "chol": {"units": UNIT_FILES, "file_list": "kc_chol.f", "top": "kc_chol", "prefix": "m", "seed": "kc-mutants"},
    "qr": {"units": QR_UNIT_FILES, "file_list": "kc_qr.f", "top": "kc_qr", "prefix": "q", "seed": "kc-qr-mutants"},
}

OPERATORS = [
    "invert-condition",
    "swap-and-or",
    "off-by-one-compare",
    "off-by-one-constant",
    "drop-term",
    "shift-amount",
    "swap-index",
    "stick-valid",
    "swap-add-sub",
    "drop-negation",
]

# targets
TOP_FILTERS = {
    "registers": "test_registers|test_bad_descriptors|test_disable_in_traffic|test_reset_in_traffic",
    "dma": "test_every_order|test_mixed_batch|test_failures|test_bad_descriptors"
    "|test_disable_in_traffic|test_reset_in_traffic",
    "compute": "test_every_order|test_mixed_batch|test_order_one|test_diagonal_extremes|test_failures",
}
FILE_GROUP = {
    "kc_regs.sv": "registers",
    "kc_ring.sv": "registers",
    "kc_sched.sv": "dma",
    "kc_dma_rd.sv": "dma",
    "kc_dma_xfer.sv": "dma",
    "kc_dma_wr.sv": "dma",
    "kc_dma.sv": "dma",
    "kc_chol.sv": "dma",
}
UNIT_TARGETS = {
    "kc_rsqrt.sv": "test-rsqrt",
    "kc_dot_array.sv": "test-dot",
    "kc_dot_resbuf.sv": "test-dot",
    "kc_dot_unit.sv": "test-dot",
    "kc_scale_lane.sv": "test-dot",
}

# every QR unit but the descriptor decoder and the top has a testbench of its own
QR_UNIT_TARGETS = {
    "kc_qr_sched_rr.sv": "test-qr-sched",
    "kc_qr_sched_drr.sv": "test-qr-sched",
    "kc_qr_sched_rec.sv": "test-qr-sched",
    "kc_qr_sched.sv": "test-qr-sched",
    "kc_qr_dma_rd.sv": "test-qr-dma",
    "kc_qr_dma_scan.sv": "test-qr-dma",
    "kc_qr_dma_land.sv": "test-qr-dma",
    "kc_qr_dma_wr.sv": "test-qr-dma",
    "kc_qr_dma.sv": "test-qr-dma",
    "kc_qr_seq_board.sv": "test-qr-seq",
    "kc_qr_seq_slot.sv": "test-qr-seq",
    "kc_qr_seq.sv": "test-qr-seq",
    "kc_qr_gen.sv": "test-qr-gen",
    "kc_qr_rot_lane.sv": "test-qr-rot",
    "kc_qr_rot.sv": "test-qr-rot",
    "kc_qr_rstore.sv": "test-qr-rstore",
    "kc_qr_back_step.sv": "test-qr-back",
    "kc_qr_back.sv": "test-qr-back",
}
QR_TOP_FILTERS = {
    "kc_qr_desc.sv": "test_qr_bad_descriptors",
    "kc_qr.sv": "test_qr_sizes",
}

# classification
CONTROL_WORDS = re.compile(
    r"valid|ready|fire|_go\b|^go\b|pend|phase|state|cnt|count|credit|busy|enable|_en\b|halt|drain"
    r"|pop|push|grant|req\b|_req_q\b|done|full|empty|ptr|head|tail|held|_ok|last|sel|arb|prio"
    r"|pick|alloc|free|owner|irq|stall|ack|idle|turn|deficit|bound|inflight|pending|outst"
    r"|wait|retire|claim|win\b|mask|live|active|next_col|written|reserved|spec|stop|more|ops\b"
    r"|budget|pool|onehot|seen|status|err|kind|round|expected|bind|older|early|mode|refus|move"
    r"|two_bursts|due|accept|beat\b|handshake|^wr_|^rd_|above|below|request"
)
DATA_WORDS = re.compile(
    r"value|data|addr|rows|root|recip|sum|prod|acc(?!ept|ess)|mant|exp|frac|lane|elem|wdata|rdata|scale"
    r"|sq|rcp|wide|d0|shift|a00|bcast|half|word|resid|diag|pivot|eps|strb|len|_start\b|row\b"
    r"|column|offset|bytes|base|limit|y\d"
)

# QR values often have one-letter names (r, z, x, p, y, c, s), which the words above miss
QR_DATA_WORDS = re.compile(
    r"(^|_)[rzxpycstv](\d*)(_|$)|elem|clip|wide|sum|diff|dot|root|norm|_exp|exp_|^exp|fx|shift|high|low|_lo\b"
    r"|_hi\b|abs|scaled|mag|prod|value|data|addr|line|word|bits|epsilon|weight|cost|rank|nonzero|sat\b|_row|_col\b"
)
QR_CONTROL_WORDS = re.compile(r"valid|ready|phase|state|grant|done|last|err|hit|mask|busy|full|empty|pend|fire|_en\b")

SKIP_START = re.compile(
    r"^\s*(//|`|\.|\)|localparam|parameter|typedef|import|module|endmodule|function|endfunction"
    r"|input|output|inout|genvar|for\s*\(|case|unique|priority|default\s*:\s*;|begin|end\b|always"
    r"|generate|endgenerate|return\b|initial|\}|\{)"
)
RESET = re.compile(r"!rst_ni|<=\s*('0|1'b0|\w+'\(0\));")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|int|bit|[a-z]\w*_[et])\b[^=]*;\s*$")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def added_lines(since, files):
    """Numbers of the lines of each file that were added or changed after commit since."""
    added = {}
    for path in files:
        name = Path(path).name
        result = subprocess.run(
            ["git", "diff", "-w", "-U0", "--no-color", since, "--", f"rtl/{name}"],
            capture_output=True,
            text=True,
            check=True,
            cwd=ROOT,
        )
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
            start, count = int(match.group(1)), int(match.group(2) or "1")
            numbers.update(range(start, start + count))
        added[name] = numbers
    return added


def candidates(only=None, units=UNIT_FILES):
    """Statement lines outside port lists and declarations, in file order.

    With only, a map from file name to line numbers, other lines and files are left out.
    """
    found = []
    for name in units:
        if only is not None and name not in only:
            continue
        in_header = False
        in_macro = 0
        in_checker = False
        for number, raw in enumerate((RTL / name).read_text().splitlines(), 1):
            text = strip_comment(raw)

            # checker code is not taped out
            if re.match(r"^\s*`ifndef\s+SYNTHESIS", text):
                in_checker = True
            if in_checker:
                in_checker = not re.match(r"^\s*`endif", text)
                continue

            if in_macro or re.match(r"^\s*`KC_", text):
                in_macro += text.count("(") - text.count(")")
                continue
            if re.match(r"^\s*module\b", text):
                in_header = True
            if in_header:
                if re.match(r"^\s*\);", text):
                    in_header = False
                continue
            if not text.strip() or SKIP_START.match(text) or DECLARATION.match(text):
                continue
            if re.match(r"^\s*[\w:]+\s*(#\s*\()?\s*$", text) or re.match(r"^\s*\w+\s+u_\w+", text):
                continue
            if not re.search(r"[=<>!&|?+\-^~*\[]", text) or RESET.search(text):
                continue
            if only is not None and number not in only[name]:
                continue
            found.append((name, number, raw))
    return [c for c in found if not checker_only(c)]


def base_name(lhs):
    names = re.findall(r"[A-Za-z_]\w*", outside_brackets(lhs))
    return names[0] if names else ""


def statement_lhs(name, number):
    """Left side of the statement that line number belongs to, following continuation lines."""
    lines = (RTL / name).read_text().splitlines()
    start = number - 1
    while start > 0 and re.search(r"(&&|\|\||[-+?:(,=|&^{*])$", strip_comment(lines[start - 1])):
        start -= 1
    _, _, _, lhs = zone_of(lines[start])
    return base_name(lhs)


def checker_only(candidate):
    """A signal read only by assertions is not taped out."""
    name, number, _ = candidate
    signal = statement_lhs(name, number)
    if not signal:
        return False
    for text in (RTL / name).read_text().splitlines():
        text = strip_comment(text)
        if not re.search(rf"\b{signal}\b", text) or re.match(r"^\s*`KC_", text):
            continue
        if DECLARATION.match(text):
            continue
        _, zone, _, lhs = zone_of(text)
        if base_name(lhs) == signal and not re.search(rf"\b{signal}\b", zone):
            continue
        return False
    return True


# splitting a line into its fixed part and the part that is mutated


def split_depth0(text, index_of):
    depth = 0
    for i, ch in enumerate(text):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and index_of(text, i):
            return i
    return -1


def assignment_at(text, i):
    if text.startswith(" <= ", i):
        return True
    return text.startswith(" = ", i)


def zone_of(line):
    """Return (prefix, zone, suffix, lhs): the zone is the expression the operators work on."""
    text = strip_comment(line)
    comment = line[len(text):]
    body = text
    prefix = ""
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", body)
    if match:
        start = match.end() - 1
        depth = 0
        for i in range(start, len(body)):
            depth += {"(": 1, ")": -1}.get(body[i], 0)
            if depth == 0:
                return body[: start + 1], body[start + 1 : i], body[i:] + comment, ""
        return "", body, comment, ""
    match = re.match(r"^(\s*assign\s+)(.*)$", body)
    if match:
        prefix = match.group(1)
        body = match.group(2)
    label = split_depth0(body, lambda t, i: t[i] in ":=?")
    if label > 0 and body[label] == ":":
        prefix, body = body[: label + 1], body[label + 1 :]
    cut = split_depth0(body, assignment_at)
    if cut >= 0:
        operator = " <= " if body.startswith(" <= ", cut) else " = "
        lhs = body[:cut]
        rhs = body[cut + len(operator) :]
        tail = ""
        if rhs.endswith(";"):
            rhs, tail = rhs[:-1], ";"
        return prefix + lhs + operator, rhs, tail + comment, lhs
    return "", text, comment, ""


def outside_brackets(text):
    depth = 0
    kept = []
    for ch in text:
        depth += {"[": 1, "]": -1}.get(ch, 0)
        kept.append(ch if depth == 0 and ch != "]" else " ")
    return "".join(kept)


def classify(line, name=None, number=None, block=None):
    _, zone, _, lhs = zone_of(line)
    if not lhs and name and not re.search(r"\bif\s*\(", line):
        lhs = statement_lhs(name, number)
    if lhs and block is BLOCKS["qr"]:
        last = re.findall(r"[A-Za-z_]\w*", outside_brackets(lhs))[-1]
        if QR_DATA_WORDS.search(last) and not QR_CONTROL_WORDS.search(last):
            return "datapath"
    if not lhs:
        if re.search(r"\bif\s*\(", line):
            return "control"
        names = re.findall(r"[A-Za-z_]\w*", outside_brackets(zone))
        if re.search(r"valid|ready|handshake|count", zone, re.IGNORECASE):
            return "control"
        if any(DATA_WORDS.search(n) for n in names) and re.search(r"[+*]|<<|>>|\s-\s", zone):
            return "datapath"
        return "control"
    names = re.findall(r"[A-Za-z_]\w*", outside_brackets(lhs))
    if CONTROL_WORDS.search(names[-1]):
        return "control"
    if any(DATA_WORDS.search(n) for n in names):
        return "datapath"
    if any(CONTROL_WORDS.search(n) for n in names):
        return "control"
    if re.search(r"[+*{]|<<|>>|\s-\s|\w\[[^\]]*[:+]", zone):
        return "datapath"
    return "control"


# operators: each returns the new zone or None


def op_invert_condition(zone, line, lhs):
    if not re.search(r"\bif\s*\(", line):
        return None
    return f"!({zone})"


def op_swap_and_or(zone, line, lhs):
    if "&&" in zone:
        return zone.replace("&&", "||", 1)
    if "||" in zone:
        return zone.replace("||", "&&", 1)
    return None


def op_off_by_one_compare(zone, line, lhs):
    for old, new in ((" < ", " <= "), (" > ", " >= "), (" <= ", " < "), (" >= ", " > ")):
        i = zone.find(old)
        if i >= 0 and not (old in (" < ", " > ") and zone.startswith(old[:-1] + "=", i)):
            return zone[:i] + new + zone[i + len(old) :]
    return None


def op_off_by_one_constant(zone, line, lhs):
    depth = 0
    for match in re.finditer(r"\[|\]|\b(\d+)'([dhb])([0-9a-fA-F_]+)\b|'\((\d+)\)|(?<![\w'$])(\d+)\b(?!')", zone):
        token = match.group(0)
        if token == "[":
            depth += 1
            continue
        if token == "]":
            depth -= 1
            continue
        if depth:
            continue
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"d": 10, "h": 16, "b": 2}[base])
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = {"d": str(value), "h": f"{value:x}", "b": f"{value:0{len(digits)}b}"}[base]
            new = f"{width}'{base}{text}"
        elif match.group(4):
            new = f"'({int(match.group(4)) + 1})"
        else:
            new = str(int(match.group(5)) + 1)
        return zone[: match.start()] + new + zone[match.end() :]
    return None


def op_drop_term(zone, line, lhs):
    for symbol in ("&&", "||", " + ", " - ", " | ", " & ", " ^ "):
        cut = split_depth0(zone, lambda t, i, s=symbol: t.startswith(s, i))
        if cut > 0:
            first = zone[:cut].rstrip()
            if first.count("(") == first.count(")") and first.strip():
                return first
    return None


def op_shift_amount(zone, line, lhs):
    match = re.search(r"(<<<|>>>|<<|>>)\s*([\w']+(?:\([^()]*\))?|\([^()]*\))", zone)
    if not match:
        return None
    return zone[: match.start()] + f"{match.group(1)} ({match.group(2)} + 1)" + zone[match.end() :]


def op_swap_index(zone, line, lhs):
    match = re.search(r"\[(\w+)\]\[(\w+)\]", zone)
    if match and match.group(1) != match.group(2):
        return zone[: match.start()] + f"[{match.group(2)}][{match.group(1)}]" + zone[match.end() :]
    match = re.search(r"\[(\d+)\]", zone)
    if match:
        flipped = int(match.group(1)) ^ 1
        return zone[: match.start()] + f"[{flipped}]" + zone[match.end() :]
    return None


def op_stick_valid(zone, line, lhs):
    if not lhs or not re.search(r"valid|ready|fire|_go\b|pend|_en\b|enable", lhs):
        return None
    if re.search(r"\[[^\]]*:[^\]]*\]", lhs):
        return None
    return "1'b0" if zone.strip() in ("1'b1", "'1") else "1'b1"


def op_swap_add_sub(zone, line, lhs):
    for old, new in ((" + ", " - "), (" - ", " + ")):
        cut = split_depth0(zone, lambda t, i, s=old: t.startswith(s, i))
        if cut < 0:
            i = zone.find(old)
            cut = i
        if cut >= 0:
            return zone[:cut] + new + zone[cut + len(old) :]
    return None


def op_drop_negation(zone, line, lhs):
    match = re.search(r"!(?!=)|~(?![&|^])", zone)
    if not match:
        return None
    return zone[: match.start()] + zone[match.end() :]


FUNCTIONS = {
    "invert-condition": op_invert_condition,
    "swap-and-or": op_swap_and_or,
    "off-by-one-compare": op_off_by_one_compare,
    "off-by-one-constant": op_off_by_one_constant,
    "drop-term": op_drop_term,
    "shift-amount": op_shift_amount,
    "swap-index": op_swap_index,
    "stick-valid": op_stick_valid,
    "swap-add-sub": op_swap_add_sub,
    "drop-negation": op_drop_negation,
}


def mutations(line):
    prefix, zone, suffix, lhs = zone_of(line)
    result = []
    for name in OPERATORS:
        new_zone = FUNCTIONS[name](zone, line, lhs)
        if new_zone is None or new_zone == zone:
            continue
        result.append((name, prefix + new_zone + suffix))
    return result


# repeatable randomness for shuf


def random_source(seed, path, size=1 << 16):
    blocks = []
    counter = 0
    while sum(len(b) for b in blocks) < size:
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    path.write_bytes(b"".join(blocks))


def shuffled(items, seed, scratch):
    source = scratch / f"random_{hashlib.sha256(seed.encode()).hexdigest()[:12]}"
    random_source(seed, source)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


# build check on a copy


def builds(name, number, new_line, scratch, block):
    copy = scratch / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(RTL, copy)
    lines = (copy / name).read_text().splitlines(keepends=True)
    lines[number - 1] = new_line + "\n"
    (copy / name).write_text("".join(lines))
    result = subprocess.run(
        ["slang", "-q", f"-I{copy}", "-F", str(copy / block["file_list"]), "--top", block["top"]],
        capture_output=True,
        text=True,
        cwd=copy,
    )
    return result.returncode == 0


def target_of(name, block):
    if block["prefix"] == "q":
        if name in QR_UNIT_TARGETS:
            return QR_UNIT_TARGETS[name], ""
        return "test-qr", QR_TOP_FILTERS[name]
    if name in UNIT_TARGETS:
        return UNIT_TARGETS[name], ""
    return "test-top", TOP_FILTERS[FILE_GROUP.get(name, "compute")]


def read_table():
    if not TABLE.exists():
        return []
    lines = [l for l in TABLE.read_text().splitlines() if not l.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER + "\n")
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(round_number, per_class, scratch, block, only=None):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    pool = {f"{name}:{number}": (name, number, raw) for name, number, raw in candidates(only, block["units"])}
    seed = f"{block['seed']}-round-{round_number}"
    order = shuffled(sorted(pool), seed, scratch)

    count = {"control": 0, "datapath": 0}
    per_file = {}
    for r in rows:
        per_file[r["file"]] = per_file.get(r["file"], 0) + 1
    new_rows = []
    prefix = block["prefix"]
    own = [int(r["id"][len(prefix):]) for r in rows if re.fullmatch(rf"{prefix}\d+", r["id"])]
    next_id = max(own, default=0) + 1
    for key in order:
        name, number, raw = pool[key]
        if (f"rtl/{name}", number) in taken:
            continue
        kind = classify(raw, name, number, block)
        if count[kind] >= per_class or per_file.get(f"rtl/{name}", 0) >= PER_FILE * round_number:
            continue
        options = mutations(raw)
        if not options:
            continue
        names = [o[0] for o in options]
        pick = shuffled(names, f"{seed}-{key}", scratch)[0]
        new_line = dict(options)[pick]
        if not builds(name, number, new_line, scratch, block):
            print(f"skipped {key}: {pick} does not build", file=sys.stderr)
            continue
        target, test_filter = target_of(name, block)
        new_rows.append(
            {
                "id": f"{prefix}{next_id:02d}",
                "file": f"rtl/{name}",
                "line": number,
                "old": raw.strip(),
                "new": new_line.strip(),
                "operator": pick,
                "class": kind,
                "target": target,
                "filter": test_filter,
                "waiver": "",
            }
        )
        next_id += 1
        count[kind] += 1
        per_file[f"rtl/{name}"] = per_file.get(f"rtl/{name}", 0) + 1
        if all(v >= per_class for v in count.values()):
            break
    return rows + new_rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="chol", help="block whose units are drawn")
    parser.add_argument("--round", type=int, default=1, help="draw number, 1 for the first table")
    parser.add_argument("--per-class", type=int, default=PER_CLASS)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and their class")
    parser.add_argument("--since", metavar="COMMIT", help="draw only lines added after this commit")
    parser.add_argument(
        "--files", nargs="+", metavar="FILE", help="with --since, the RTL files to draw from (all units by default)"
    )
    args = parser.parse_args()

    block = BLOCKS[args.block]
    units = block["units"]
    only = None
    if args.files and not args.since:
        parser.error("--files needs --since")
    if args.since:
        files = args.files or units
        unknown = [f for f in files if Path(f).name not in units]
        if unknown:
            parser.error(f"not a unit file: {' '.join(unknown)}")
        only = added_lines(args.since, files)

    if args.list:
        for name, number, raw in candidates(only, units):
            print(f"{classify(raw, name, number, block):8s} {name}:{number}: {raw.strip()}")
        return 0

    drawn = [r for r in read_table() if re.fullmatch(rf"{block['prefix']}\d+", r["id"])]
    if args.round == 1 and drawn:
        print(f"{TABLE} holds rows of {args.block}; later draws only add rows (use --round 2 or above)",
              file=sys.stderr)
        return 1
    with tempfile.TemporaryDirectory() as scratch:
        rows = draw(args.round, args.per_class, Path(scratch), block, only)
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
