"""Join the netlists of the units, each built alone, into one netlist of the block.

Every module is taken from the build of its own name where there is one, else from
the first build that holds it. A unit that was a box in its parent's build is
instantiated there with the parameters of the text; the unit built alone took
these as its defaults (kc_dot_unit: NumLanes is MaxOrder both ways), so they are
dropped.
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
    names = "|".join(re.escape(name) for name in modules)
    dropped = []

    def drop(match):
        dropped.append(f"{match.group(2)} #({match.group(3)})")
        return f"{match.group(1)}{match.group(2)} "

    text = "\n\n".join(modules[name] for name in sorted(modules)) + "\n"
    text = re.sub(rf"^(\s*)({names}) #\((.*?)\) ", drop, text, flags=re.M)
    Path(out).write_text(text)
    print(f"joined {len(modules)} modules: {' '.join(sorted(modules))}")
    for item in sorted(set(dropped)):
        print(f"parameters dropped from {dropped.count(item)} instances: {item}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
