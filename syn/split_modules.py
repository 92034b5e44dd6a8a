#!/usr/bin/env python3
import re
import sys

USAGE = """usage: split_modules.py NETLIST MODULE OUT
       split_modules.py --units NETLIST TOP UNIT.."""

# Synthesis writes a unit whose places come out unlike as variants (ajg_cvt,
# ajg_cvt$1), each with the ports of the RTL module. A variant is named here
# with a dot (ajg_cvt.1), which make and the shell take as it is.
VARIANT = re.compile(r"^(\w+)\$(\d+)$")


def read_modules(netlist):
    with open(netlist) as handle:
        text = handle.read()
    modules = {}
    for match in re.finditer(r"^module\s+\\?(\S+?)\s*[(;#]", text, re.M):
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    return modules


def job_name(module):
    match = VARIANT.match(module)
    return f"{match.group(1)}.{match.group(2)}" if match else module


def netlist_name(job):
    base, _, number = job.rpartition(".")
    return f"{base}${number}" if base and number.isdigit() else job


# Every module but the top must be a unit or a variant of one, and every unit
# must be there, so that no module is left without a proof.
def list_units(netlist, top, units):
    modules = read_modules(netlist)
    if top not in modules:
        print(f"{netlist}: no module {top}", file=sys.stderr)
        return 1
    jobs = []
    failed = False
    for module in sorted(modules):
        if module == top:
            continue
        match = VARIANT.match(module)
        base = match.group(1) if match else module
        if base not in units:
            print(f"{netlist}: module {module} is no unit", file=sys.stderr)
            failed = True
        jobs.append(job_name(module))
    for unit in units:
        if unit not in modules:
            print(f"{netlist}: no module {unit}", file=sys.stderr)
            failed = True
    if failed:
        return 1
    print(" ".join(jobs))
    return 0


# The module is written under the name of its RTL module, and so is every
# variant that it instantiates, so that each compares with its RTL.
def split(netlist, job, out):
    modules = read_modules(netlist)
    wanted = netlist_name(job)
    if wanted not in modules:
        print(f"{netlist}: no module {wanted} (has {', '.join(sorted(modules))})",
              file=sys.stderr)
        return 1
    text = modules[wanted]
    for variant in (module for module in modules if VARIANT.match(module)):
        base = VARIANT.match(variant).group(1)
        text = re.sub(r"^(module\s+|\s+)" + re.escape(variant) + r"(?=[\s(])", r"\g<1>" + base,
                      text, flags=re.M)
    with open(out, "w") as handle:
        handle.write(text + "\n")
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "--units":
        return list_units(sys.argv[2], sys.argv[3], sys.argv[4:])
    if len(sys.argv) == 4 and not sys.argv[1].startswith("-"):
        return split(*sys.argv[1:])
    print(USAGE, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
