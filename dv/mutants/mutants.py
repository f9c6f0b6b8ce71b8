#!/usr/bin/env python3
"""One-line RTL mutants: draw them once, then apply each to a copy and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
UNITS = os.path.join(HERE, "units.txt")

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("bitand-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-or", r"(?<=\s)\^(?=\s)", "|"),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("inc-dec", r"\+ 1'b1|\+ 1\b", "- 1"),
    ("dec-inc", r"- 1'b1|- 1\b", "+ 1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?=[\w(])", ""),
    ("inv-drop", r"~(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|busy|req|ack|stb|full|empty|lock|inhibit|flush|"
    r"settle|hold|due|room|pop|push|commit|rst|enable|_en\b|timeout")


def load_units():
    """Each line: unit-name file-glob-prefix test-name [test-name...]"""
    units = []
    with open(UNITS, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            units.append((fields[0], fields[1].split(","), fields[2].split(",")))
    return units


def unit_files(prefixes):
    files = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if name.endswith(".v") and any(name == p + ".v" or name.startswith(p + "_")
                                       for p in prefixes):
            files.append(os.path.join("rtl", name))
    return files


def candidate_lines(path):
    """Lines of logic that some operator can change."""
    result = []
    in_comment = False
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//", 1)[0]
            if "/*" in text:
                in_comment = True
            if in_comment:
                if "*/" in text:
                    in_comment = False
                continue
            stripped = text.strip()
            if not stripped or stripped.startswith(("`", "input", "output", "parameter",
                                                     "localparam", "module", "wire [",
                                                     "reg [", "assert", "$")):
                continue
            if "=" not in stripped and not stripped.startswith(("if", "else if", "case")):
                continue
            if "unused" in stripped or stripped.startswith("for ") or stripped.startswith("for("):
                continue
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, text):
                    kind = "control" if CONTROL_WORDS.search(stripped) else "data"
                    result.append((path, number, kind, line.rstrip("\n")))
                    break
    return result


def shuf(items, seed):
    """Draw with the shuf command, so the draw can be repeated by hand."""
    source = os.path.join(HERE, ".seed")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write((seed + "\n") * 4096)
    try:
        proc = subprocess.run(["shuf", "--random-source=" + source],
                              input="\n".join(items) + "\n", capture_output=True,
                              text=True, check=True)
    finally:
        os.remove(source)
    return [line for line in proc.stdout.splitlines() if line]


def spread(entries, count, per_unit=2):
    """Take entries in drawn order, at most per_unit from one unit, then fill up."""
    taken = []
    per = {}
    for entry in entries:
        unit = entry.split("\t")[0]
        if per.get(unit, 0) < per_unit:
            taken.append(entry)
            per[unit] = per.get(unit, 0) + 1
        if len(taken) == count:
            return taken
    for entry in entries:
        if entry not in taken:
            taken.append(entry)
        if len(taken) == count:
            break
    return taken


def mutate(line):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, line.split("//", 1)[0]):
            code, _, comment = line.partition("//")
            new = re.sub(pattern, replacement, code, count=1)
            return name, new + ("//" + comment if comment else "")
    return None, None


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        print("mutants: the table exists; later draws only add rows (use --add)")
        return 1
    units = load_units()
    taken = set()
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            for row in handle:
                if not row.startswith("#") and row.strip():
                    fields = row.rstrip("\n").split("\t")
                    taken.add((fields[2], int(fields[3])))
    pools = {"control": [], "data": []}
    for unit, prefixes, tests in units:
        for path in unit_files(prefixes):
            for file_path, number, kind, text in candidate_lines(path):
                if (file_path, number) not in taken:
                    pools[kind].append("%s\t%s\t%d\t%s" % (unit, file_path, number, tests[0]))
    half = args.count // 2
    if args.kind:
        picked = spread(shuf(pools[args.kind], args.seed), args.count)
    else:
        picked = (spread(shuf(pools["control"], args.seed), half) +
                  spread(shuf(pools["data"], args.seed), args.count - half))
    rows = []
    next_id = len(taken) + 1 + args.left
    for entry in picked:
        unit, path, number, test = entry.split("\t")
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            old = handle.read().splitlines()[int(number) - 1]
        operator, new = mutate(old)
        kind = "control" if entry in pools["control"] else "data"
        rows.append("M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s" % (
            next_id, unit, path, number, kind, operator, old.strip(), new.strip(), test))
        next_id += 1
    mode = "a" if os.path.exists(TABLE) else "w"
    with open(TABLE, mode, encoding="utf-8") as handle:
        if mode == "w":
            handle.write("# Deliberate test bugs: one-line RTL mutants. Generated by dv/mutants/mutants.py draw "
                         "(seed %s); rows are only ever added.\n" % args.seed)
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        for row in rows:
            handle.write(row + "\n")
    print("mutants: drew %d rows into %s" % (len(rows), os.path.relpath(TABLE, ROOT)))
    return 0


def read_table():
    rows = []
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                                  "test"], fields)))
    return rows


def copy_tree(dest):
    """Copy the sources a unit test needs. Its make target then builds that one testbench."""
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for entry in ("rtl", "dv", "tools", "syn", "Makefile"):
        src = os.path.join(ROOT, entry)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(dest, entry),
                            ignore=shutil.ignore_patterns("__pycache__", "mutants"))
        elif os.path.exists(src):
            shutil.copy(src, os.path.join(dest, entry))


def run_one(row, work, timeout):
    # A mutant proved equivalent is proved again instead of tested
    if os.path.exists(os.path.join(HERE, "equiv", row["id"] + ".eqy")):
        proc = subprocess.run([sys.executable, os.path.join(HERE, "equiv", "prove.py"), row["id"]],
                              env=dict(os.environ, BUILD=os.path.dirname(work)),
                              capture_output=True, text=True, check=False)
        os.makedirs(work, exist_ok=True)
        with open(os.path.join(work, "equiv-%s.log" % row["id"]), "w", encoding="utf-8") as handle:
            handle.write(proc.stdout + proc.stderr)
        return "proved equivalent" if proc.returncode == 0 else "survived (proof failed)"
    dest = os.path.join(work, row["id"])
    copy_tree(dest)
    path = os.path.join(dest, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that other edits moved, as long as its text is unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-Irtl", row["file"]], cwd=dest, capture_output=True, text=True,
                          check=False)
    if lint.returncode != 0 and "syntax error" in (lint.stdout + lint.stderr):
        return "no-build"
    # The test column may name several tests; any one that fails kills the mutant
    for test in row["test"].split(","):
        try:
            proc = subprocess.run(["make", "--no-print-directory", "test-" + test,
                                   "BUILD=" + os.path.join(dest, "build")], cwd=dest,
                                  capture_output=True, text=True, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "survived (wall-clock time-out)"
        log = proc.stdout + proc.stderr
        with open(os.path.join(dest, "run-%s.log" % test), "w", encoding="utf-8") as handle:
            handle.write(log)
        # A compile error is no kill, whatever the test then prints
        if "Exiting due to" in log or "I give up" in log or "error(s) during elaboration" in log:
            return "no-build"
        # A make file or include missing from the copy is no kill either
        if "No rule to make target" in log or re.search(r"\.mk:\d+: .*No such file", log):
            return "no-build"
        # Judge by verdict lines only, because make echoes recipes that hold the
        # text of a FAIL message
        verdicts = [line for line in log.splitlines() if line.startswith(("PASS ", "FAIL "))]
        # A testbench whose C++ does not compile reports a build failure, which is no kill
        if any(re.match(r"FAIL [^:]*: (Verilator |Icarus )?(build|compile)", line) for line in verdicts):
            return "no-build"
        if proc.returncode != 0 or any(line.startswith("FAIL " + test) for line in verdicts):
            return "killed by " + test
        if ("PASS " + test) not in verdicts:
            return "no-verdict"
    return "survived"


def run(args):
    units = {unit for unit, _, _ in load_units()}
    ci_units = set()
    if args.ci:
        with open(os.path.join(HERE, "ci_units.txt"), encoding="utf-8") as handle:
            ci_units = {line.split("#", 1)[0].strip() for line in handle} - {""}
    rows = [row for row in read_table() if not args.ci or row["unit"] in ci_units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    work = os.path.join(ROOT, args.build, "mutants")
    os.makedirs(work, exist_ok=True)
    print("mutants: running %d of the table's rows" % len(rows), flush=True)
    killed = 0
    proved = 0
    survivors = []
    waived = set()
    waiver_path = os.path.join(HERE, "waivers.txt")
    if os.path.exists(waiver_path):
        with open(waiver_path, encoding="utf-8") as handle:
            waived = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    # Survivors listed as known failures are reported apart and do not fail the run
    listed = set()
    if args.known and os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            for line in handle:
                name = line.split("#", 1)[0].strip().split(" ", 1)[0]
                if name.startswith("mutant_"):
                    listed.add(name[len("mutant_"):])
    known_survivors = []
    waived_survivors = []
    known_rows = [row for row in rows if row["unit"] in units]
    for row in rows:
        if row["unit"] not in units:
            print("  %s unknown unit %s" % (row["id"], row["unit"]))
            survivors.append(row["id"])
    # Share the compiler cache of the main build, so a copy recompiles only the
    # C++ that its mutated line changes
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, args.build, "ccache"))

    def timed(row):
        start = time.monotonic()
        verdict = run_one(row, work, args.timeout)
        return row, verdict, time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, row) for row in known_rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, elapsed = future.result()
            print("  %s %-12s %-24s:%-4s %-14s %-28s %5.0f s" % (
                row["id"], row["unit"], row["file"], row["line"], row["operator"], verdict,
                elapsed), flush=True)
            if verdict.startswith("killed"):
                killed += 1
                if row["id"] in listed:
                    print("    %s is listed as a known survivor but was killed: remove its line" % row["id"])
            elif verdict == "proved equivalent":
                proved += 1
            elif verdict in ("no-build", "line-gone"):
                print("    %s must leave the table: %s" % (row["id"], verdict))
                survivors.append(row["id"])
            elif row["id"] in waived:
                waived_survivors.append(row["id"])
            elif row["id"] in listed:
                known_survivors.append(row["id"])
            else:
                survivors.append(row["id"])
    print("mutants: %d killed, %d proved equivalent, %d waived, %d known survivors, %d other survivors" % (
        killed, proved, len(waived_survivors), len(known_survivors), len(survivors)))
    if known_survivors:
        print("KNOWN mutants: %s survive and are listed as known failures" % " ".join(sorted(known_survivors)))
    if survivors:
        print("FAIL mutants: %s" % " ".join(survivors))
        return 1
    print("PASS mutants")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="tiaki-trg")
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--kind", choices=["control", "data"], default="")
    draw_parser.add_argument("--left", type=int, default=0,
                             help="rows that have left the table, so ids are not reused")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ci", action="store_true")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--known", default="", help="known failures file; mutant_ID lines list survivors")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
