#!/usr/bin/env python3
"""Print the figures of a finished layout from the flow's reports and metrics.

Usage: pnr_figures.py REPORTS_DIR LOGS_DIR [--check]

Exits 1 on a missing report or section or a line that does not parse, and
with --check also on negative slack, an unrouted net or a rule violation.
"""

import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"slack (\w+) (max|min) worst (-?[\d.]+) total (-?[\d.]+)$")
COUNT = re.compile(r"(\w+) (-?[\d.]+)$")
FINISH_COUNTS = {
    "slew_violations": r"^max slew violation count (\d+)$",
    "cap_violations": r"^max cap violation count (\d+)$",
    "fanout_violations": r"^max fanout violation count (\d+)$",
}
DRC_LINE = re.compile(r"\s*(violation type:|srcs:|bbox|congestion information:|comment:|$)")


def fail(message):
    sys.exit(f"pnr_figures: {message}")


def read(reports, name):
    path = reports / name
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def main():
    if len(sys.argv) not in (3, 4) or sys.argv[3:] not in ([], ["--check"]):
        fail("usage: pnr_figures.py REPORTS_DIR LOGS_DIR [--check]")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    figures = {}

    # slack, cells and wiring from the final hook
    slack = {}
    for line in read(reports, "6_corners.rpt"):
        if match := SLACK.match(line):
            corner, side, worst, total = match.groups()
            slack[corner, side] = (float(worst), float(total))
        elif match := COUNT.match(line):
            figures[match[1]] = float(match[2])
        else:
            fail(f"6_corners.rpt: cannot parse {line!r}")
    for (corner, side), name in {("WC", "max"): "setup", ("BC", "min"): "hold",
                                 ("BC", "max"): "setup", ("WC", "min"): "hold"}.items():
        if (corner, side) not in slack:
            fail(f"6_corners.rpt: no {name} slack at {corner}")
        worst, total = slack[corner, side]
        figures[f"{name}_ws_{corner.lower()}_ps"] = worst
        figures[f"{name}_tns_{corner.lower()}_ps"] = total
    for name in ("cells", "macros", "cell_area_um2", "core_area_um2", "utilization", "unrouted_nets", "antenna_violations"):
        if name not in figures:
            fail(f"6_corners.rpt: no {name}")

    # design rule limits from the flow's final report
    finish = read(reports, "6_finish.rpt")
    for name, pattern in FINISH_COUNTS.items():
        found = [re.match(pattern, line) for line in finish]
        found = [match for match in found if match]
        if len(found) != 1:
            fail(f"6_finish.rpt: {len(found)} lines for {name}")
        figures[name] = int(found[0][1])

    # violations left by detailed route
    drc = read(reports, "5_route_drc.rpt")
    for line in drc:
        if not DRC_LINE.match(line):
            fail(f"5_route_drc.rpt: cannot parse {line!r}")
    figures["drc_violations"] = sum(line.strip().startswith("violation type:") for line in drc)

    # hold buffers of all steps
    # A step writes the metric again after each hold pass, and json keeps the last value of a
    # repeated key, which is the count of the step's hold buffers still in place at its end.
    metrics = sorted(logs.glob("*.json"))
    if not metrics:
        fail(f"no metrics in {logs}")
    figures["hold_buffers"] = 0
    for path in metrics:
        try:
            values = json.loads(path.read_text())
        except ValueError:
            fail(f"{path.name}: cannot parse")
        for key, value in values.items():
            if key.endswith("__design__instance__count__hold_buffer"):
                figures["hold_buffers"] += int(value)

    order = ["setup_ws_wc_ps", "setup_tns_wc_ps", "hold_ws_bc_ps", "hold_tns_bc_ps",
             "setup_ws_bc_ps", "setup_tns_bc_ps", "hold_ws_wc_ps", "hold_tns_wc_ps",
             "hold_buffers", "cells", "macros", "cell_area_um2", "core_area_um2", "utilization",
             "drc_violations", "antenna_violations", "unrouted_nets",
             "slew_violations", "cap_violations", "fanout_violations"]
    for name in order:
        value = figures[name]
        print(f"FIGURE {name} {value:g}" if isinstance(value, float) else f"FIGURE {name} {value}")

    if "--check" in sys.argv:
        bad = [name for name in order if "_ws_" in name and figures[name] < 0]
        bad += [name for name in ("drc_violations", "antenna_violations", "unrouted_nets",
                                  "slew_violations", "cap_violations", "fanout_violations")
                if figures[name] > 0]
        if bad:
            fail("failed: " + ", ".join(bad))


if __name__ == "__main__":
    main()
