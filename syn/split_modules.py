#!/usr/bin/env python3
import re
import sys

USAGE = "usage: split_modules.py NETLIST MODULE OUT"


def main():
    if len(sys.argv) != 4:
        print(USAGE, file=sys.stderr)
        return 2
    netlist, wanted, out = sys.argv[1:]
    with open(netlist) as handle:
        text = handle.read()
    modules = {}
    for match in re.finditer(r"^module\s+\\?(\S+?)\s*[(;#]", text, re.M):
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    if wanted not in modules:
        print(f"{netlist}: no module {wanted} (has {', '.join(sorted(modules))})",
              file=sys.stderr)
        return 1
    with open(out, "w") as handle:
        handle.write(modules[wanted] + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
