#!/usr/bin/env python3
import gzip
import re
import sys
from pathlib import Path

USAGE = "usage: lib_arcs.py SLOW.lib[.gz] FAST.lib[.gz] OUT.lib"
TABLES = ("cell_rise", "cell_fall", "rise_transition", "fall_transition")


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def block_end(text, start):
    depth = 0
    for index in range(text.index("{", start), len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError(f"unbalanced group at {start}")


def children(text, kind):
    pattern = re.compile(r"\b" + kind + r"\s*\(\s*\"?([\w\[\]]*)\"?\s*\)\s*\{")
    position = 0
    while True:
        match = pattern.search(text, position)
        if not match:
            return
        end = block_end(text, match.start())
        yield match.group(1), match.start(), end
        position = end


def attribute(block, name):
    match = re.search(r"\b" + name + r"\s*:\s*\"?([^\";\n]*)\"?\s*;", block)
    return match.group(1).strip() if match else None


def arc_key(pin, block):
    return (pin, attribute(block, "related_pin"), attribute(block, "timing_sense"),
            attribute(block, "timing_type"), attribute(block, "when"))


def arcs(cell):
    for pin, start, end in children(cell, "pin"):
        for _, arc_start, arc_end in children(cell[start:end], "timing"):
            block = cell[start:end][arc_start:arc_end]
            yield arc_key(pin, block), start + arc_start, block


def cells(text):
    return {name: text[start:end] for name, start, end in children(text, "cell")}


def table_values(block, table):
    for name, start, end in children(block, table):
        values = re.search(r"values\s*\((.*?)\)\s*;", block[start:end], re.S)
        index = re.findall(r"index_\d\s*\(\s*\"([^\"]*)\"", block[start:end])
        rows = re.findall(r"\"([^\"]*)\"", values.group(1))
        return index, [[float(v) for v in row.split(",")] for row in rows], (start, end)
    return None


# The unconditioned arc gets, point by point, the faster of the conditioned
# arcs, so setup through the cell is unchanged and hold only gets earlier.
def unconditioned_arc(conditioned):
    template = conditioned[0]
    arc = re.sub(r"\n\s*(when|sdf_cond)\s*:[^;]*;", "", template)
    arc = re.sub(r"timing_sense\s*:\s*\w+\s*;", "timing_sense : non_unate;", arc)
    for table in TABLES:
        found = [table_values(block, table) for block in conditioned]
        if any(f is None for f in found):
            raise ValueError(f"conditioned arcs lack {table}")
        if any(f[0] != found[0][0] for f in found):
            raise ValueError(f"conditioned arcs index {table} differently")
        rows = [[min(points) for points in zip(*row_set)]
                for row_set in zip(*(f[1] for f in found))]
        text = ", \\\n".join('"' + ", ".join(f"{v:g}" for v in row) + '"' for row in rows)
        _, _, (start, end) = table_values(arc, table)
        group = arc[start:end]
        group = re.sub(r"values\s*\(.*?\)\s*;", "values ( \\\n" + text + " \\\n);", group,
                       flags=re.S)
        arc = arc[:start] + group + arc[end:]
    return arc


def main():
    if len(sys.argv) != 4:
        print(USAGE, file=sys.stderr)
        return 2
    slow_path, fast_path, out_path = sys.argv[1:]
    slow = read(slow_path)
    fast = cells(read(fast_path))
    added = []
    edits = []
    for name, start, end in children(slow, "cell"):
        if name not in fast:
            continue
        cell = slow[start:end]
        slow_arcs = list(arcs(cell))
        slow_keys = {key for key, _, _ in slow_arcs}
        fast_keys = {key for key, _, _ in arcs(fast[name])}
        for key in sorted(fast_keys - slow_keys, key=str):
            pin, related, sense, kind, when = key
            conditioned = [(offset, block) for k, offset, block in slow_arcs
                           if k[0] == pin and k[1] == related and k[4] is not None]
            if when is not None or sense != "non_unate" or kind != "combinational" \
                    or not conditioned:
                print(f"{name} {pin}: fast arc from {related} ({sense}, {when}) has no "
                      f"slow counterpart that can be built", file=sys.stderr)
                return 1
            offset = conditioned[-1][0] + len(conditioned[-1][1])
            edits.append((start + offset, "\n      " +
                          unconditioned_arc([block for _, block in conditioned])))
            added.append(f"{name} {related}->{pin}")
        for key in slow_keys - fast_keys:
            print(f"{name}: slow arc {key} has no fast counterpart", file=sys.stderr)
            return 1
    for position, text in sorted(edits, reverse=True):
        slow = slow[:position] + text + slow[position:]
    Path(out_path).write_text(slow)
    print(f"{out_path}: {len(added)} unconditioned arcs added")
    for arc in added:
        print(f"  {arc}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
