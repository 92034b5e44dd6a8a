#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

PATHS_PER_UNIT = 3
OUTPUT_PATHS = 5
NEAR_SLACK = 100.0
USAGE = "usage: report.py synth BUILD_DIR [INSTANCE..] | report.py pnr REPORTS_DIR [INSTANCE..]"
UNITS = []


class ReportError(Exception):
    pass


# Paths are counted to the unit that holds their end. Ports, the reset
# synchronizer and wiring between units count as the top level. An instance
# inside a generate block has the block's name in front (g_overlay.u_trd_ovl).
def unit_of(name):
    for unit in UNITS:
        if name.startswith(unit) and name[len(unit):len(unit) + 1] in ("/", "."):
            return unit
    return "top"


def width():
    return max(len(unit) for unit in UNITS + ["start unit"])


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    paths = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        try:
            if key == "estimate_path" and len(words) == 4:
                slack, start, end = words[1:]
                paths.append(("estimate", "WC", float(slack), start, end))
            elif key == "path" and len(words) == 6:
                check, corner, slack, start, end = words[1:]
                paths.append((check, corner, float(slack), start, end))
            elif key == "path" and len(words) == 4:
                slack, start, end = words[1:]
                paths.append(("setup", "WC", float(slack), start, end))
            elif key.endswith("_slack") and len(words) == 3:
                values[(key, words[1])] = float(words[2])
            elif len(words) == 2:
                values[key] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return values, paths


def require(values, keys, source):
    missing = [k if isinstance(k, str) else " ".join(k) for k in keys if k not in values]
    if missing:
        raise ReportError(f"{source}: missing {', '.join(missing)}")


def print_paths(paths, check, corner):
    by_unit = defaultdict(list)
    for path in paths:
        if path[0] == check and path[1] == corner:
            by_unit[unit_of(path[4])].append(path)
    if not by_unit:
        raise ReportError(f"no {check} paths at {corner}")
    print(f"\nWorst {check} paths at {corner} by end unit")
    print(f"  {'unit':<{width()}} {'start unit':<{width()}} {'slack':>8}  start -> end")
    order = sorted(by_unit, key=lambda u: min(p[2] for p in by_unit[u]))
    for unit in order:
        for path in sorted(by_unit[unit], key=lambda p: p[2])[:PATHS_PER_UNIT]:
            _, _, slack, start, end = path
            print(f"  {unit:<{width()}} {unit_of(start):<{width()}} {slack:8.1f}  {start} -> {end}")


def print_output_paths(paths, corner):
    ports = sorted((p for p in paths if p[0] == "output_hold" and p[1] == corner),
                   key=lambda p: p[2])
    if not ports:
        raise ReportError(f"no output hold paths at {corner}")
    print(f"\nWorst output hold paths at {corner} ({len(ports)} ports timed)")
    print(f"  {'slack':>8}  start -> port")
    for _, _, slack, start, end in ports[:OUTPUT_PATHS]:
        print(f"  {slack:8.1f}  {start} -> {end}")


def count_drc(path, log):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    listed = sum(1 for line in text.splitlines() if line.startswith("violation type:"))
    if text.strip() and not listed:
        raise ReportError(f"{path}: no violation entries found in a non-empty report")
    if not log.is_file():
        raise ReportError(f"{log}: missing")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no final violation count")
    return max(listed, int(counts[-1]))


def worst_by_unit(paths, kind):
    worst = {}
    for path in paths:
        if path[0] == kind:
            unit = unit_of(path[4])
            if unit not in worst or path[2] < worst[unit][2]:
                worst[unit] = path
    return worst


def report_synth(build):
    values, paths = read_summary(build / "summary.txt")
    require(values, ["cells", "registers", "area", "setup_slack", "estimate_slack"],
            build / "summary.txt")
    ideal = worst_by_unit(paths, "setup")
    estimate = worst_by_unit(paths, "estimate")
    if not ideal:
        raise ReportError(f"{build / 'summary.txt'}: no setup paths")

    print(f"Synthesis at the slow corner ({build})")
    print(f"  cells                {values['cells']:.0f}")
    print(f"  registers            {values['registers']:.0f}")
    print(f"  area                 {values['area']:.1f} um2")
    print(f"  setup slack, ideal   {values['setup_slack']:.1f} ps")
    print(f"  setup slack, layout  {values['estimate_slack']:.1f} ps (estimate)")

    # The estimate names only its latest paths, so a unit without one there
    # is shown with a dash.
    print("\nWorst setup path of each unit, ideal clock, and layout estimate where listed")
    for unit in UNITS + ["top"]:
        for label, worst in (("ideal", ideal), ("estimate", estimate)):
            if unit in worst:
                _, _, slack, start, end = worst[unit]
                print(f"  {unit:<{width()}} {label:<9} {slack:8.1f}  {start} -> {end}")
            elif label == "ideal":
                print(f"  {unit:<{width()}} {label:<9} {'none':>8}  no timed endpoint")
            else:
                print(f"  {unit:<{width()}} {label:<9} {'-':>8}")

    near = sorted((p for p in paths if p[0] in ("setup", "estimate") and p[2] < NEAR_SLACK),
                  key=lambda p: (unit_of(p[4]), p[0], p[2]))
    with open(build / "near_paths.txt", "w") as listing:
        listing.write(f"# setup paths under {NEAR_SLACK:.0f} ps of slack, by end unit\n")
        listing.write("# unit figure slack start end\n")
        for kind, _, slack, start, end in near:
            figure = "ideal" if kind == "setup" else "estimate"
            listing.write(f"{unit_of(end)} {figure} {slack:.1f} {start} {end}\n")
    counts = defaultdict(int)
    for path in near:
        counts[unit_of(path[4])] += 1
    print(f"\nPaths under {NEAR_SLACK:.0f} ps of slack: "
          + (", ".join(f"{u} {counts[u]}" for u in sorted(counts)) or "none")
          + f" (listed in {build / 'near_paths.txt'})")

    # Both figures must meet the clock. The ideal one times every endpoint,
    # and the estimate adds wires and the clock tree to its latest paths.
    return values["setup_slack"] >= 0 and values["estimate_slack"] >= 0


def report_pnr(reports):
    summary = reports / "6_summary.txt"
    values, paths = read_summary(summary)
    corners = sorted({key[1] for key in values if isinstance(key, tuple)})
    if not corners:
        raise ReportError(f"{summary}: no corners")
    keys = ["cells", "macros", "area", "routed"]
    keys += [(check + "_slack", c) for c in corners for check in ("setup", "hold", "output_hold")]
    require(values, keys, summary)
    logs = Path(str(reports).replace("/reports/", "/logs/"))
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")

    print(f"Layout ({reports})")
    print(f"  cells          {values['cells']:.0f} ({values['macros']:.0f} macros)")
    print(f"  area           {values['area']:.1f} um2")
    print(f"  all nets routed {'yes' if values['routed'] else 'no'}")
    print(f"  router DRC     {drc}")
    print(f"  {'corner':<8} {'setup':>8} {'hold':>8} {'out hold':>8}  (ps)")
    for corner in corners:
        print(f"  {corner:<8} {values[('setup_slack', corner)]:8.1f} "
              f"{values[('hold_slack', corner)]:8.1f} "
              f"{values[('output_hold_slack', corner)]:8.1f}")
    for corner in corners:
        for check in ("setup", "hold"):
            print_paths(paths, check, corner)
        print_output_paths(paths, corner)

    slacks = [values[key] for key in values if isinstance(key, tuple)]
    return values["routed"] == 1 and drc == 0 and min(slacks) >= 0


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("synth", "pnr"):
        print(USAGE, file=sys.stderr)
        return 2
    UNITS.extend(sys.argv[3:])
    try:
        if sys.argv[1] == "synth":
            passed = report_synth(Path(sys.argv[2]))
        else:
            passed = report_pnr(Path(sys.argv[2]))
    except ReportError as error:
        print(f"FAIL: {error}", file=sys.stderr)
        return 2
    print("\nPASS" if passed else "\nFAIL: timing, routing or DRC target missed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
