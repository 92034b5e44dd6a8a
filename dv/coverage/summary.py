#!/usr/bin/env python3

import argparse
import os
import re
import sys

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
KINDS = {"line", "branch", "block", "case", "if", "else", "elsif", "cond_then", "cond_else"}


def read_points(path, root):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"summary: {path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    sys.exit(f"summary: {path}:{number}: no '{key}' field")
            fields["f"] = os.path.relpath(os.path.normpath(os.path.join(root, fields["f"])))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_file_list(path):
    base = os.path.dirname(path)
    files = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if text and not text.startswith("+") and not text.startswith("-"):
                files.append(os.path.normpath(os.path.join(base, text)))
    return files


def read_exclusions(path):
    rules = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 3)
            if len(parts) < 4 or not parts[3].strip():
                errors.append(f"{path}:{number}: needs file, line or range, kind and reason")
                continue
            name, lines, kind, reason = parts
            first, _, last = lines.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                errors.append(f"{path}:{number}: bad line or range '{lines}'")
                continue
            if kind not in KINDS:
                errors.append(f"{path}:{number}: unknown kind '{kind}'")
                continue
            rules.append({"where": f"{path}:{number}", "file": os.path.normpath(name), "first": int(first),
                          "last": int(last or first), "kind": kind, "reason": reason, "points": 0})
    return rules, errors


def excluded_by(point, rules):
    for rule in rules:
        if (point["f"] == rule["file"] and rule["first"] <= int(point["l"]) <= rule["last"]
                and rule["kind"] in (point["t"], point["o"])):
            return rule
    return None


def read_results(path):
    results = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            parts = text.split()
            if len(parts) < 3:
                sys.exit(f"summary: {path}: unparsed result '{text.strip()}'")
            results.append(parts)
    return results


def source_line(name, number):
    try:
        with open(name, encoding="utf-8") as source:
            return source.read().splitlines()[number - 1].strip()
    except (OSError, IndexError):
        return "(no such line)"


def has_procedural_code(name):
    with open(name, encoding="utf-8") as source:
        return re.search(r"\balways\b", source.read()) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--cover-waivers", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    failures = []
    root = os.path.abspath(args.root)
    points = read_points(args.data, root)
    rtl_files = read_file_list(args.files)
    rules, rule_errors = read_exclusions(args.exclusions)
    failures += rule_errors
    results = read_results(args.results)

    # TESTS
    print("Tests")
    failed_tests = [r for r in results if r[0] != "PASS"]
    for verdict, name, seed, *rest in results:
        print(f"  {verdict:4} {name} {seed} {' '.join(rest)}")
    print(f"  {len(results) - len(failed_tests)} passed, {len(failed_tests)} failed")
    with open(args.tests, encoding="utf-8") as listing:
        wanted = [tuple(text.split()[:2]) for text in listing if text.strip()]
    ran = [(r[1], r[2]) for r in results]
    for test in wanted:
        if ran.count(test) != 1:
            failures.append(f"test {test[0]} {test[1]} has {ran.count(test)} results")
    if not wanted:
        failures.append("the test list is empty")
    if failed_tests:
        failures.append(f"{len(failed_tests)} tests failed")

    # MERGE INSTANCES
    # A point counts as hit when any instance of its module hits it.
    merged = {}
    for point in points:
        if point["f"] not in rtl_files or point["t"] not in ("line", "branch"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point["o"])
        merged[key] = merged.get(key, 0) + point["count"]

    # EXCLUSIONS
    kept = {}
    for key, count in merged.items():
        rule = excluded_by({"f": key[0], "l": key[1], "t": key[3], "o": key[4]}, rules)
        if rule:
            rule["points"] += 1
            rule["hit"] = rule.get("hit", 0) + (count > 0)
        else:
            kept[key] = count
    print("\nExclusions")
    for rule in rules:
        hit_note = f", {rule['hit']} of them hit" if rule.get("hit") else ""
        lines = str(rule["first"]) if rule["first"] == rule["last"] else f"{rule['first']}-{rule['last']}"
        print(f"  {rule['file']}:{lines} {rule['kind']}, points {rule['points']}{hit_note}. {rule['reason']}")
        print(f"    {source_line(rule['file'], rule['first'])}")
        if rule["points"] == 0:
            failures.append(f"{rule['where']} excludes no point (has the line moved?)")

    # PER FILE
    print("\nRTL line and branch points (exclusions applied)")
    print(f"  {'file':24} {'lines':>15} {'branches':>15}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in rtl_files:
        counts = {"line": [0, 0], "branch": [0, 0]}
        for key, count in kept.items():
            if key[0] == name:
                counts[key[3]][0] += count > 0
                counts[key[3]][1] += 1
        if counts["line"][1] == 0 and has_procedural_code(name):
            failures.append(f"no line points for {name}")
        for kind in counts:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        cells = [f"{h}/{t} {percent(h, t):5.1f}%" if t else "none" for h, t in counts.values()]
        print(f"  {os.path.basename(name):24} {cells[0]:>15} {cells[1]:>15}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    print(f"  {'total':24} {totals['line'][0]}/{totals['line'][1]} {line_pct:5.1f}%"
          f"  {totals['branch'][0]}/{totals['branch'][1]} {branch_pct:5.1f}%")
    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        failures.append("no RTL line or branch points in the data")
    if line_pct < LINE_GOAL:
        failures.append(f"line coverage {line_pct:.1f}% is under {LINE_GOAL:.0f}%")
    if branch_pct < BRANCH_GOAL:
        failures.append(f"branch coverage {branch_pct:.1f}% is under {BRANCH_GOAL:.0f}%")

    # MISSED POINTS
    print("\nPoints not reached")
    for key in sorted(k for k, count in kept.items() if count == 0):
        print(f"  {key[0]}:{key[1]} {key[3]} {key[4]}")

    # COVER POINTS
    with open(args.cover_source, encoding="utf-8") as source:
        declared = re.findall(r"^\s*(c_\w+)\s*:\s*$", source.read(), re.MULTILINE)
    hits = {}
    for point in points:
        if point["t"] == "user" and point.get("page") in ("v_user/ajg_top_cover", "v_user/ajg_comp_cover"):
            hits[point["o"]] = hits.get(point["o"], 0) + point["count"]
    # A cover point that cannot be reached yet is waived with its reason.
    waived = {}
    with open(args.cover_waivers, encoding="utf-8") as source:
        for text in source:
            if not text.strip() or text.startswith("#"):
                continue
            name, _, reason = text.strip().partition(" ")
            if not reason.strip():
                failures.append(f"cover waiver {name} has no reason")
            if name not in declared:
                failures.append(f"cover waiver {name} names no declared cover point")
            waived[name] = reason.strip()
    print("\nTest plan cover points")
    if not declared:
        failures.append(f"no cover points found in {args.cover_source}")
    for name in declared:
        if name not in hits:
            failures.append(f"cover point {name} is not in the data")
            print(f"  {'ABSENT':6} {name}")
        elif hits[name]:
            note = " (waived, but hit)" if name in waived else ""
            print(f"  {'hit':6} {name} ({hits[name]}){note}")
        elif name in waived:
            print(f"  {'WAIVED':6} {name}: {waived[name]}")
        else:
            failures.append(f"cover point {name} missed")
            print(f"  {'MISSED':6} {name}")
    print(f"  {sum(1 for n in declared if hits.get(n))} of {len(declared)} hit, "
          f"{sum(1 for n in declared if n in waived and not hits.get(n))} waived")

    # VERDICT
    print()
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
