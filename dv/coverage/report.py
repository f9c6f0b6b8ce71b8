#!/usr/bin/env python3
"""Coverage report over the shipped RTL"""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


class ReportError(Exception):
    pass


def shipped_files(file_list):
    files = []
    with open(file_list, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.endswith(".v"):
                files.append(os.path.normpath(line))
    if not files:
        raise ReportError("no RTL files in %s" % file_list)
    return files


def load_exclusions(path, rtl_files):
    """Rows of file, anchor text, span and reason.

    The span is a line count, or "endfunction" for the lines up to the end of
    the function that the anchor opens. A row with the anchor "-" and span 0
    names a file that holds no procedural code and so no coverage points.
    Returns ({file: {line: reason}}, {file: reason}).
    """
    excluded = {}
    no_points = {}
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            if not row.strip() or row.startswith("#"):
                continue
            fields = row.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip() or not (
                    fields[2].isdigit() or fields[2] == "endfunction"):
                raise ReportError("%s:%d: expected file, anchor, span and reason"
                                  % (path, number))
            name, anchor, span, reason = fields
            if name not in rtl_files:
                raise ReportError("%s:%d: %s is not shipped RTL" % (path, number, name))
            if anchor == "-" and span == "0":
                no_points[name] = reason
                continue
            with open(os.path.join(ROOT, name), encoding="utf-8") as source:
                lines = [text.strip() for text in source.read().split("\n")]
            hits = [index + 1 for index, text in enumerate(lines) if text == anchor]
            if len(hits) != 1:
                raise ReportError("%s:%d: anchor found %d times in %s: %s"
                                  % (path, number, len(hits), name, anchor))
            first = hits[0]
            if span == "endfunction":
                ends = [index + 1 for index in range(first, len(lines))
                        if lines[index] == "endfunction"]
                if not anchor.startswith("function") or not ends:
                    raise ReportError("%s:%d: no function to its end at %s:%d"
                                      % (path, number, name, first))
                last = ends[0]
            else:
                last = first + int(span) - 1
            for line in range(first, last + 1):
                excluded.setdefault(name, {})[line] = reason
    return excluded, no_points


def load_cover_list(path):
    names = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            if not row.strip() or row.startswith("#"):
                continue
            fields = row.rstrip("\n").split("\t")
            if len(fields) != 2 or not re.fullmatch(r"c_\w+", fields[0]):
                raise ReportError("%s:%d: expected a cover name and its meaning" % (path, number))
            names.append((fields[0], fields[1]))
    return names


def merge(data_files, out_dir):
    """Merge the runs with verilator_coverage, as data and as lcov records."""
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + data_files,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                     merged]):
        proc = subprocess.run(command, capture_output=True, text=True, check=False)
        if proc.returncode != 0:
            raise ReportError("%s failed: %s" % (command[0] + " " + command[1],
                                                 (proc.stdout + proc.stderr).strip()[-400:]))
    return merged, info


RECORD = re.compile(r"C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


def check_data(path):
    """Refuse a run's data file with a line that is neither the header nor a record,
    since verilator_coverage skips such lines without a word."""
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            if not RECORD.match(line):
                raise ReportError("%s:%d: unparsed line: %r" % (path, number, line[:120]))


def read_points(path):
    """Points of the merged data: (fields, count) for every record."""
    record = RECORD
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = record.match(line)
            if not match:
                raise ReportError("%s:%d: unparsed line: %r" % (path, number, line[:120]))
            fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01")[1:])
            for key in ("f", "l", "t", "page"):
                if key not in fields:
                    raise ReportError("%s:%d: record without %s" % (path, number, key))
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError("%s holds no coverage points" % path)
    return points


def read_lines(path):
    """Line counts per file from the lcov records: {file: {line: count}}."""
    lines = {}
    current = None
    known = ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:")
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            row = row.rstrip("\n")
            if row.startswith("SF:"):
                current = os.path.normpath(row[3:])
                lines.setdefault(current, {})
            elif row.startswith("DA:"):
                match = re.fullmatch(r"DA:(\d+),(\d+)", row)
                if not match or current is None:
                    raise ReportError("%s:%d: unparsed line: %r" % (path, number, row))
                line, count = int(match.group(1)), int(match.group(2))
                lines[current][line] = lines[current].get(line, 0) + count
            elif row == "end_of_record":
                current = None
            elif not row.startswith(known):
                raise ReportError("%s:%d: unparsed line: %r" % (path, number, row))
    return lines


def branches(points):
    """Branch counts per file, summed over instances: {file: {(line, col, kind): count}}."""
    result = {}
    for fields, count in points:
        if fields["t"] != "branch":
            continue
        key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        per_file = result.setdefault(os.path.normpath(fields["f"]), {})
        per_file[key] = per_file.get(key, 0) + count
    return result


def cover_points(points):
    """Cover property counts by label, summed over instances: {label: (file, count)}."""
    result = {}
    for fields, count in points:
        if fields["t"] != "user":
            continue
        label = fields.get("o", "")
        name = os.path.normpath(fields["f"])
        previous = result.get(label, (name, 0))
        result[label] = (name, previous[1] + count)
    return result


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_config(path, excluded):
    """Write the excluded spans as a Verilator configuration file, so that the
    simulators carry no coverage points there. The file is replaced only when
    its text changes, because many make runs write it at once."""
    rows = ["`verilator_config", "// Generated by dv/coverage/report.py from dv/coverage/exclusions.tsv"]
    for name in sorted(excluded):
        lines = sorted(excluded[name])
        first = previous = lines[0]
        for line in lines[1:] + [None]:
            if line is not None and line == previous + 1:
                previous = line
                continue
            span = "%d" % first if first == previous else "%d-%d" % (first, previous)
            rows.append('coverage_off -file "%s" -lines %s' % (name, span))
            if line is not None:
                first = previous = line
    text = "\n".join(rows) + "\n"
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    temporary = "%s.%d" % (path, os.getpid())
    with open(temporary, "w", encoding="utf-8") as handle:
        handle.write(text)
    os.replace(temporary, path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write-vlt", help="write the exclusions as a Verilator file and stop")
    parser.add_argument("--data", help="folder of one .dat file per test")
    parser.add_argument("--out")
    parser.add_argument("--rtl", default="rtl/tk_top.f")
    parser.add_argument("--exclude", default=os.path.join(HERE, "exclusions.tsv"))
    parser.add_argument("--cover", default=os.path.join(HERE, "cover_points.tsv"))
    parser.add_argument("--known", default="")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    # Write the build's exclusion file
    if args.write_vlt:
        path = os.path.abspath(args.write_vlt)
        os.chdir(ROOT)
        try:
            excluded, _ = load_exclusions(args.exclude, shipped_files(args.rtl))
            write_config(path, excluded)
        except (OSError, ReportError) as error:
            print("FAIL coverage: %s" % error)
            return 1
        return 0
    if not args.data or not args.out or not args.tests:
        parser.error("--data, --out and at least one test are required")

    os.chdir(ROOT)
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # Check that every test left its data
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {row.split()[0] for row in handle if row.strip() and not row.startswith("#")}
    data_files = []
    for test in args.tests:
        path = os.path.join(args.data, test + ".dat")
        if os.path.exists(path):
            data_files.append(path)
        elif test in known:
            print("coverage: no data from %s, a known failure" % test)
        else:
            failures.append("no coverage data from test %s (%s)" % (test, path))
    print("coverage: merging %d runs" % len(data_files), flush=True)

    try:
        rtl_files = shipped_files(args.rtl)
        excluded, no_points = load_exclusions(args.exclude, rtl_files)
        wanted = load_cover_list(args.cover)
        for path in data_files:
            check_data(path)
        merged, info = merge(data_files, args.out)
        points = read_points(merged)
        line_counts = read_lines(info)
    except (OSError, ReportError, UnicodeDecodeError) as error:
        print("FAIL coverage: %s" % error)
        return 1

    # Count lines and branches per shipped file
    branch_counts = branches(points)
    rows = []
    totals = [0, 0, 0, 0, 0]
    for name in rtl_files:
        if name in no_points:
            if name in line_counts:
                failures.append("%s is listed as holding no coverage points, but has some" % name)
            else:
                print("coverage: %s has no coverage points: %s" % (name, no_points[name]))
            continue
        if name not in line_counts:
            failures.append("no coverage points in %s" % name)
            continue
        skip = excluded.get(name, {})
        file_lines = {line: count for line, count in line_counts[name].items() if line not in skip}
        file_branches = {key: count for key, count in branch_counts.get(name, {}).items()
                         if key[0] not in skip}
        line_hit = sum(1 for count in file_lines.values() if count)
        branch_hit = sum(1 for count in file_branches.values() if count)
        dropped = sum(1 for line in line_counts[name] if line in skip)
        rows.append((name, line_hit, len(file_lines), branch_hit, len(file_branches), dropped))
        for index, value in enumerate(rows[-1][1:]):
            totals[index] += value

    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        for name in rtl_files:
            skip = excluded.get(name, {})
            for line, count in sorted(line_counts.get(name, {}).items()):
                if not count and line not in skip:
                    handle.write("%s:%d line\n" % (name, line))
            for key, count in sorted(branch_counts.get(name, {}).items()):
                if not count and key[0] not in skip:
                    handle.write("%s:%d branch %s\n" % (name, key[0], key[2]))

    print("%-28s %7s %12s %7s %12s %9s" % ("file", "lines", "", "branches", "", "excluded"))
    for name, line_hit, line_total, branch_hit, branch_total, dropped in rows:
        print("%-28s %6.1f%% %5d of %5d %6.1f%% %5d of %5d %9d" % (
            os.path.basename(name), percent(line_hit, line_total), line_hit, line_total,
            percent(branch_hit, branch_total), branch_hit, branch_total, dropped))
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print("%-28s %6.1f%% %5d of %5d %6.1f%% %5d of %5d %9d" % (
        "total", line_figure, totals[0], totals[1], branch_figure, totals[2], totals[3],
        totals[4]))
    if line_figure < args.minimum:
        failures.append("line coverage %.1f %% is under %.0f %%" % (line_figure, args.minimum))
    if branch_figure < args.minimum:
        failures.append("branch coverage %.1f %% is under %.0f %%" % (branch_figure, args.minimum))

    # Report the cover points of the test plan, then any other cover property
    found = cover_points(points)
    print("cover points of the test plan:")
    for name, meaning in wanted:
        if name not in found:
            print("  MISSING %-28s %s" % (name, meaning))
            failures.append("cover point %s is in no checker that ran" % name)
            continue
        count = found[name][1]
        print("  %-7s %-28s %8d  %s" % ("hit" if count else "MISSED", name, count, meaning))
        if not count:
            failures.append("cover point %s was not hit" % name)
    others = sorted(set(found) - {name for name, _ in wanted})
    if others:
        print("other cover properties:")
        for name in others:
            print("  %-36s %8d  %s" % (name, found[name][1], found[name][0]))

    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("lines %.1f %% (%d of %d)\nbranches %.1f %% (%d of %d)\n" % (
            line_figure, totals[0], totals[1], branch_figure, totals[2], totals[3]))
    print("coverage: missed lines and branches in %s, annotated sources in %s" % (
        os.path.join(args.out, "missed.txt"), os.path.join(args.out, "annotated")))
    if failures:
        for failure in failures:
            print("coverage: %s" % failure)
        print("FAIL coverage: %d problems" % len(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
