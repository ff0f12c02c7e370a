"""Print the simulated clock cycles per second of each test in a cocotb results file."""

import sys
import xml.etree.ElementTree as ET

CLOCK_NS = 3


def main(path):
    total_ns = total_s = 0.0
    for case in ET.parse(path).getroot().iter("testcase"):
        properties = {p.get("name"): p.get("value") for p in case.iter("property")}
        sim_ns = float(properties.get("sim_time_duration", 0))
        wall_s = float(case.get("time", 0))
        total_ns += sim_ns
        total_s += wall_s
        rate = sim_ns / CLOCK_NS / wall_s if wall_s > 0 else 0.0
        print(f"{case.get('name')}: {sim_ns / CLOCK_NS:.0f} cycles in {wall_s:.0f} s, {rate:.1f} cycles/s")
    if total_s > 0:
        print(f"all tests: {total_ns / CLOCK_NS:.0f} cycles in {total_s:.0f} s, "
              f"{total_ns / CLOCK_NS / total_s:.1f} cycles/s")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
