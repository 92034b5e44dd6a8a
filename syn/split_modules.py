#!/usr/bin/env python3
import json
import re
import sys

USAGE = """usage: split_modules.py NETLIST MODULE OUT [REFERENCE]
       split_modules.py --units NETLIST TOP UNIT..
       split_modules.py --params NETLIST TOP MODULE TREE PARAMETER.."""

# Synthesis writes a unit whose places come out unlike as variants, each with
# the ports of the RTL module: ajg_trd$1 where the places differ in their
# surroundings, ajg_cvt__c29fadbd where they differ in parameters. A variant
# is named here with a dot (ajg_trd.1, ajg_cvt.c29fadbd), which make and the
# shell take as it is.
VARIANT = re.compile(r"^(\w+?)(\$|__)(\w+)$")
INSTANCE = re.compile(r"^\s*\\?([\w$]+)\s+(\\\S+|\w+)\s*\(", re.M)


def read_modules(netlist):
    with open(netlist) as handle:
        text = handle.read()
    modules = {}
    for match in re.finditer(r"^module\s+\\?(\S+?)\s*[(;#]", text, re.M):
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    return modules


def base_name(module):
    match = VARIANT.match(module)
    return match.group(1) if match else module


def job_name(module):
    match = VARIANT.match(module)
    return f"{match.group(1)}.{match.group(3)}" if match else module


def netlist_name(job, modules):
    base, _, suffix = job.rpartition(".")
    if not base:
        return job
    names = [name for name in (f"{base}${suffix}", f"{base}__{suffix}") if name in modules]
    return names[0] if len(names) == 1 else None


# Instances of the given modules in a module's text, as (instance, module,
# match), the instance without the escape of its name
def instances(text, wanted):
    return [(match.group(2).lstrip("\\"), match.group(1), match)
            for match in INSTANCE.finditer(text) if match.group(1) in wanted]


# Every module but the top must be a unit or a variant of one, and every unit
# must be there, so that no module is left without a proof.
def list_units(netlist, top, units):
    modules = read_modules(netlist)
    if top not in modules:
        print(f"{netlist}: no module {top}", file=sys.stderr)
        return 1
    jobs = []
    failed = False
    bases = set()
    for module in sorted(modules):
        if module == top:
            continue
        base = base_name(module)
        bases.add(base)
        if base not in units:
            print(f"{netlist}: module {module} is no unit", file=sys.stderr)
            failed = True
        jobs.append(job_name(module))
    for unit in units:
        if unit not in bases:
            print(f"{netlist}: no module {unit}", file=sys.stderr)
            failed = True
    if failed:
        return 1
    print(" ".join(jobs))
    return 0


# ELABORATED RTL
# The tree is the elaborator's JSON of the RTL top. A body that repeats an
# earlier one is given as a reference to it ("address name").
def read_tree(path):
    with open(path) as handle:
        tree = json.load(handle)
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(tree)
    return tree, bodies


# Instances below the top, through generate blocks, as path: (module, parameters)
def tree_instances(tree, bodies):
    found = {}

    def body_of(instance):
        body = instance.get("body")
        if isinstance(body, str):
            body = bodies.get(body.split()[0])
        return body

    def walk(members, prefix):
        for member in members:
            if not isinstance(member, dict):
                continue
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                if body is None:
                    raise ValueError(f"no body for instance {prefix}{member['name']}")
                parameters = {p["name"]: p.get("value") for p in body.get("members", [])
                              if isinstance(p, dict) and p.get("kind") == "Parameter"
                              and not p.get("isLocal")}
                found[prefix + member["name"]] = (body["name"], parameters)
            elif kind in ("GenerateBlock", "GenerateBlockArray") and not member.get("isUninstantiated"):
                walk(member.get("members", []), f"{prefix}{member['name']}.")

    top = body_of(tree)
    if top is None:
        raise ValueError("no top body")
    walk(top.get("members", []), "")
    return found


# The parameters of a unit module that its reference must take, from the
# instances that use it. Every instance of the module must give each of them
# one value, and a parameter that is not passed must not differ between the
# instances of the unit, or the reference would stand for the wrong one.
def list_params(netlist, top, job, tree_path, names):
    modules = read_modules(netlist)
    module = netlist_name(job, modules)
    if job == top:
        return 0
    if module not in modules or top not in modules:
        print(f"{netlist}: no module for job {job}", file=sys.stderr)
        return 1
    base = base_name(module)
    try:
        elaborated = tree_instances(*read_tree(tree_path))
    except (OSError, ValueError, KeyError) as error:
        print(f"{tree_path}: {error}", file=sys.stderr)
        return 1

    places = [path for path, _, _ in instances(modules[top], {module})]
    if not places:
        print(f"{netlist}: module {module} has no instance in {top}", file=sys.stderr)
        return 1
    values = {}
    for path in places:
        if path not in elaborated or elaborated[path][0] != base:
            print(f"{tree_path}: no instance {path} of {base}", file=sys.stderr)
            return 1
        for name in names:
            if name in elaborated[path][1]:
                values.setdefault(name, set()).add(elaborated[path][1][name])
    failed = False
    for name, seen in sorted(values.items()):
        if len(seen) != 1:
            print(f"{netlist}: {module} stands for {base} with {name} = {', '.join(sorted(seen))}",
                  file=sys.stderr)
            failed = True

    siblings = [parameters for unit, parameters in elaborated.values() if unit == base]
    for name in sorted({key for parameters in siblings for key in parameters}):
        if name not in names and len({parameters.get(name) for parameters in siblings}) > 1:
            print(f"{tree_path}: {name} differs between the instances of {base} "
                  f"and is not given to its reference", file=sys.stderr)
            failed = True
    if failed:
        return 1
    for name, seen in sorted(values.items()):
        print(f"{name}={seen.pop()}")
    return 0


# A unit is written under the name of its RTL module. The top module is
# written with every unit instance under the module that the reference's top
# gives the same instance, because the reference names a box by its
# parameters in its own way.
def split(netlist, job, out, reference=None):
    modules = read_modules(netlist)
    wanted = netlist_name(job, modules)
    if wanted not in modules:
        print(f"{netlist}: no module for job {job} (has {', '.join(sorted(modules))})",
              file=sys.stderr)
        return 1
    text = modules[wanted]
    text = re.sub(r"^module\s+\\?" + re.escape(wanted) + r"(?=[\s(])", "module " + base_name(wanted),
                  text, count=1, flags=re.M)

    placed = instances(text, set(modules))
    if placed and reference is None:
        print(f"{netlist}: {wanted} holds units, and no reference was given", file=sys.stderr)
        return 1
    if placed:
        boxes = read_modules(reference + ".boxes")
        references = read_modules(reference)
        if wanted not in references:
            print(f"{reference}: no module {wanted}", file=sys.stderr)
            return 1
        boxed = {path: module for path, module, _ in instances(references[wanted], set(boxes))}
        pieces = []
        last = 0
        for path, module, match in placed:
            if path not in boxed or base_name(boxed[path]) != base_name(module):
                print(f"{reference}: no box of {base_name(module)} at {path}", file=sys.stderr)
                return 1
            pieces += [text[last:match.start(1)], boxed[path]]
            last = match.end(1)
        text = "".join(pieces) + text[last:]
    with open(out, "w") as handle:
        handle.write(text + "\n")
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "--units":
        return list_units(sys.argv[2], sys.argv[3], sys.argv[4:])
    if len(sys.argv) >= 6 and sys.argv[1] == "--params":
        return list_params(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6:])
    if len(sys.argv) in (4, 5) and not sys.argv[1].startswith("-"):
        return split(*sys.argv[1:])
    print(USAGE, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
