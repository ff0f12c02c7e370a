"""Join the netlists of the units, each built alone, into one netlist of the block.

Every module is taken from the build of its own name where there is one, else from
the first build that holds it.
"""

import re
import sys
from pathlib import Path


def main(out, parts):
    modules = {}
    for part in parts:
        text = Path(part).read_text()
        unit = Path(part).parent.name
        for match in re.finditer(r"^module\s+([\w$]+)\s*\(.*?^endmodule\b", text, re.M | re.S):
            name = match.group(1)
            if name not in modules or name == unit:
                modules[name] = match.group(0)
    Path(out).write_text("\n\n".join(modules[name] for name in sorted(modules)) + "\n")
    print(f"joined {len(modules)} modules: {' '.join(sorted(modules))}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
