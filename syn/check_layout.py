#!/usr/bin/env python3
"""Check the sign-off reports of routed units"""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SUPPLIES = ("VDD", "VSS")
COUNTS = ("routed_nets", "unrouted_nets", "wiring_faults", "instances")
CHECKS = ("max", "min")
NS = 1e9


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


def check_async(unit, path, bound, required, errors):
    if not path.is_file():
        errors.append(f"{unit}: missing report {path}")
        return None
    try:
        report = json.loads(path.read_text())
        ports = report["ports"]
        sections = report["paths"]
    except (ValueError, KeyError, TypeError) as error:
        errors.append(f"{path}: cannot parse ({error})")
        return None
    if report.get("design") != unit:
        errors.append(f"{path}: names design {report.get('design')}")
    if not ports:
        if required:
            errors.append(f"{unit}: no asynchronous input in {path}")
        return None

    # Expect a path delay check from every port at both corners
    limits = {"max": bound, "min": 0.0}
    figures = {"ports": len(ports), "endpoints": 0, "slack": {}, "arrival": 0.0, "spread": 0.0}
    for corner in CORNERS:
        for check in CHECKS:
            name = f"{corner} {check}"
            if name not in sections:
                errors.append(f"{unit}: no {name} section in {path}")
                continue
            checks = sections[name].get("checks") if isinstance(sections[name], dict) else None
            if not isinstance(checks, list):
                errors.append(f"{unit}: {name} section of {path} holds no list of paths")
                continue
            arrivals = {port: [] for port in ports}
            worst = math.inf
            for number, item in enumerate(checks, 1):
                try:
                    start = item["startpoint"]
                    kind = item["type"]
                    path_type = item["path_type"]
                    arrival = float(item["data_arrival_time"]) * NS
                    limit = (float(item["required_time"]) + float(item["margin"])) * NS
                    pin_arrival = float(item["source_path"][0]["arrival"]) * NS
                    slack = float(item["slack"]) * NS
                except (KeyError, IndexError, TypeError, ValueError) as error:
                    errors.append(f"{unit}: {name} path {number} cannot be parsed ({error})")
                    continue
                if start not in arrivals or kind != "path_delay" or path_type != check:
                    errors.append(f"{unit}: {name} path {number} from {start} is a {kind} {path_type} path")
                    continue
                if abs(limit - limits[check]) > 0.001:
                    errors.append(f"{unit}: {name} path from {start} is limited to {limit:.3f} ns, "
                                  f"expected {limits[check]:.3f} ns without clock latency")
                if pin_arrival > 0.05:
                    errors.append(f"{unit}: {name} path from {start} starts {pin_arrival:.3f} ns after "
                                  "the clock, so it carries an input delay")
                if slack < 0:
                    errors.append(f"{unit}: {name} path from {start} has slack {slack:.3f} ns")
                arrivals[start].append(arrival)
                worst = min(worst, slack)
            missing = [port for port, values in arrivals.items() if not values]
            if missing:
                errors.append(f"{unit}: no {name} delay path from {len(missing)} asynchronous inputs "
                              f"({', '.join(missing[:4])})")
            figures["slack"][name] = worst
            if check == "max" and corner == "slow":
                figures["endpoints"] = sum(len(values) for values in arrivals.values())
                figures["arrival"] = max((max(values) for values in arrivals.values() if values), default=0.0)
                figures["spread"] = max((max(values) - min(values) for values in arrivals.values() if values),
                                        default=0.0)
    return figures


def format_slack(slack):
    return f"{slack:9.3f}" if math.isfinite(slack) else f"{'none':>9}"


def check_unit(folder, period, bound, async_units, errors, macros_seen):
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
    figures["async"] = check_async(unit, folder / "signoff_async.json", bound, unit in async_units, errors)
    return unit, figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--period", type=float, default=10.42, help="clock period in ns")
    parser.add_argument("--macros", default="", help="macro masters that must be placed, comma separated")
    parser.add_argument("--async-max-delay", type=float, default=2.0,
                        help="limit from an asynchronous input to its first flop in ns")
    parser.add_argument("--async-units", default="",
                        help="units that must time paths from asynchronous inputs, comma separated")
    parser.add_argument("folders", nargs="+", type=Path, help="report folders of the units")
    args = parser.parse_args()

    errors = []
    macros_seen = {}
    async_units = set(filter(None, args.async_units.split(",")))
    rows = []
    for folder in args.folders:
        print(f"check_layout: reading {folder}")
        result = check_unit(folder, args.period, args.async_max_delay, async_units, errors, macros_seen)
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

    # Print the paths from the asynchronous inputs, with the latest arrival and
    # the widest spread between the flops of one input at the slow corner
    print(f"{'unit':16} {'inputs':>6} {'flops':>5} {'latest':>7} {'spread':>7} "
          + " ".join(f"{corner + ' ' + check:>9}" for corner in CORNERS for check in CHECKS))
    for unit, figures in rows:
        paths = figures["async"]
        if paths:
            print(f"{unit:16} {paths['ports']:6d} {paths['endpoints']:5d} {paths['arrival']:7.3f} "
                  f"{paths['spread']:7.3f} "
                  + " ".join(format_slack(paths["slack"].get(f"{corner} {check}", math.inf))
                             for corner in CORNERS for check in CHECKS))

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
