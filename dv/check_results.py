"""Read a cocotb results file and fail on any failure or on no test run."""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path

KNOWN = Path(__file__).with_name("known_failures.txt")


def main(path):
    known = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)
    if not Path(path).exists():
        print(f"no results file {path}")
        return 1
    passed = failed = 0
    unexpected = []
    for case in ET.parse(path).getroot().iter("testcase"):
        name = case.get("name")
        bad = case.find("failure") is not None or case.find("error") is not None
        # a skipped test decides nothing, so it counts as a failure
        if case.find("skipped") is not None:
            print(f"skipped: {name}")
            bad = True
        if bad:
            failed += 1
            if name in known:
                print(f"known failure: {name}")
            else:
                unexpected.append(name)
        else:
            passed += 1
    for name in unexpected:
        print(f"FAILED: {name}")
    print(f"{passed} passed, {failed} failed")
    if passed + failed == 0:
        print("no test ran")
        return 1
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
