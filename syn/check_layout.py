#!/usr/bin/env python3
"""Check the sign-off reports of routed units"""

import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SUPPLIES = ("VDD", "VSS")
COUNTS = ("routed_nets", "unrouted_nets", "wiring_faults", "instances")


def read_figures(path, figures, errors):
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "design" and len(words) == 2:
                figures["design"] = words[1]
            elif words[0] in ("setup", "hold") and len(words) == 3:
                figures["slack"][(words[0], words[1])] = float(words[2])
            elif words[0] in COUNTS and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] == "supply_connected" and len(words) == 3:
                figures["supply"][words[1]] = int(words[2])
            elif words[0] == "macro" and len(words) == 3:
                figures["macros"][words[1]] = int(words[2])
            else:
                raise ValueError
        except ValueError:
            errors.append(f"{path}:{number}: cannot parse '{line}'")


def count_violations(path, errors):
    text = path.read_text()
    if not text.strip():
        return 0
    count = len(re.findall(r"^violation type:", text, re.MULTILINE))
    if count == 0:
        errors.append(f"{path}: content that is no violation list")
        return 1
    return count


def check_unit(folder, period, errors, macros_seen):
    unit = folder.name if folder.name != "base" else folder.parent.name
    figure_reports = [folder / "signoff.rpt", folder / "wiring.rpt"]
    drc_reports = [folder / "signoff_drc.rpt", folder / "5_route_drc.rpt"]
    missing = [path for path in figure_reports + drc_reports if not path.is_file()]
    for path in missing:
        errors.append(f"{unit}: missing report {path}")
    if missing:
        return None

    figures = {"slack": {}, "macros": {}, "supply": {}}
    for path in figure_reports:
        read_figures(path, figures, errors)
    if figures.get("design") != unit:
        errors.append(f"{unit}: signoff.rpt names design {figures.get('design')}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures["slack"].get((check, corner))
            if slack is None:
                errors.append(f"{unit}: no {check} slack at the {corner} corner")
            elif slack < 0:
                errors.append(f"{unit}: {check} slack {slack:.3f} ns at the {corner} corner")
            elif not math.isfinite(slack) or slack >= period:
                errors.append(f"{unit}: {check} slack {slack} ns at the {corner} corner, so no path was timed")
    for name in COUNTS:
        if name not in figures:
            errors.append(f"{unit}: no {name} figure")
    if figures.get("routed_nets", 0) == 0:
        errors.append(f"{unit}: no routed net")
    for name in ("unrouted_nets", "wiring_faults"):
        if figures.get(name, 0) != 0:
            errors.append(f"{unit}: {figures[name]} {name.replace('_', ' ')}")
    for net in SUPPLIES:
        if figures["supply"].get(net) != 1:
            errors.append(f"{unit}: supply net {net} not connected throughout")
    figures["drc"] = sum(count_violations(path, errors) for path in drc_reports)
    if figures["drc"]:
        errors.append(f"{unit}: {figures['drc']} DRC violations")
    for master, count in figures["macros"].items():
        macros_seen[master] = macros_seen.get(master, 0) + count
    return unit, figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--period", type=float, default=10.42, help="clock period in ns")
    parser.add_argument("--macros", default="", help="macro masters that must be placed, comma separated")
    parser.add_argument("folders", nargs="+", type=Path, help="report folders of the units")
    args = parser.parse_args()

    errors = []
    macros_seen = {}
    rows = []
    for folder in args.folders:
        print(f"check_layout: reading {folder}")
        result = check_unit(folder, args.period, errors, macros_seen)
        if result:
            rows.append(result)

    # Print the table
    print(f"{'unit':16} {'setup slow':>10} {'hold slow':>10} {'setup fast':>10} {'hold fast':>10} "
          f"{'nets':>7} {'open':>5} {'wire':>5} {'drc':>5} {'cells':>7}  macros")
    for unit, figures in rows:
        slack = [figures["slack"].get((check, corner), float("nan"))
                 for corner in CORNERS for check in ("setup", "hold")]
        macros = " ".join(f"{count}x{master}" for master, count in sorted(figures["macros"].items()))
        print(f"{unit:16} {slack[0]:10.3f} {slack[1]:10.3f} {slack[2]:10.3f} {slack[3]:10.3f} "
              f"{figures.get('routed_nets', 0):7d} {figures.get('unrouted_nets', 0):5d} "
              f"{figures.get('wiring_faults', 0):5d} "
              f"{figures['drc']:5d} {figures.get('instances', 0):7d}  {macros}")

    # Check that every macro kind was placed
    for master in filter(None, args.macros.split(",")):
        if macros_seen.get(master, 0) == 0:
            errors.append(f"no layout places {master}")

    for error in errors:
        print(f"check_layout: FAIL {error}")
    if errors:
        print(f"check_layout: FAIL with {len(errors)} errors")
        return 1
    print(f"check_layout: PASS, {len(rows)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
