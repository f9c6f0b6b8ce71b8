#!/usr/bin/env python3
"""One-line RTL mutants: draw them once, then apply each to a copy and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
UNITS = os.path.join(HERE, "units.txt")
TABLE_SIZE = 30
MAX_WAIVERS = 2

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
        if len(taken) >= count:
            return taken
        unit = entry.split("\t")[0]
        if per.get(unit, 0) < per_unit:
            taken.append(entry)
            per[unit] = per.get(unit, 0) + 1
    for entry in entries:
        if len(taken) >= count:
            break
        if entry not in taken:
            taken.append(entry)
    return taken


def mutate(line):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, line.split("//", 1)[0]):
            code, _, comment = line.partition("//")
            new = re.sub(pattern, replacement, code, count=1)
            return name, new + ("//" + comment if comment else "")
    return None, None


def row_ids():
    """Every id the table has used, rows that left it included."""
    used = set()
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            used.update(int(number) for number in re.findall(r"\bM(\d+)\b", line))
    return used


def locate(row, lines):
    """Index of the row's line in the current file, or None and the reason.

    A line whose text is unique in its file is followed wherever edits move it.
    A text that occurs several times is taken at the row's line number only."""
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    if len(matches) == 1:
        return matches[0], ""
    index = int(row["line"]) - 1
    if index in matches:
        return index, ""
    return None, "line moved and its text is not unique (lines %s)" % ", ".join(
        str(number + 1) for number in matches)


def read_lines(path):
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        return handle.read().split("\n")


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        print("mutants: the table exists; later draws only add rows (use --add)")
        return 1
    units = load_units()

    # Leave out the lines that rows already hold, wherever they are now
    taken = set()
    live = 0
    if os.path.exists(TABLE):
        for row in read_table():
            live += 1
            index, _ = locate(row, read_lines(row["file"]))
            if index is not None:
                taken.add((row["file"], index + 1))
    if args.count is None:
        count = TABLE_SIZE - live
        if count <= 0:
            print("mutants: the table holds %d rows, so there is nothing to draw" % live)
            return 0
    elif args.count < 0:
        print("mutants: --count %d is negative" % args.count)
        return 1
    elif args.count == 0:
        print("mutants: --count 0, so there is nothing to draw")
        return 0
    else:
        count = args.count

    pools = {"control": [], "data": []}
    for unit, prefixes, tests in units:
        for path in unit_files(prefixes):
            for file_path, number, kind, text in candidate_lines(path):
                if (file_path, number) not in taken:
                    pools[kind].append("%s\t%s\t%d\t%s" % (unit, file_path, number, tests[0]))
    # Split an odd count with the extra row on the data side
    if args.kind:
        wanted = {args.kind: count}
    else:
        wanted = {"control": count // 2, "data": count - count // 2}
    picked = []
    for kind, number in wanted.items():
        drawn = spread(shuf(pools[kind], args.seed), number)
        if len(drawn) != number:
            print("mutants: %d rows of %s logic wanted, but only %d candidate lines are free, "
                  "so nothing is drawn" % (number, kind, len(drawn)))
            return 1
        picked += drawn
    print("mutants: drawing %s" % ", ".join("%d %s" % (number, kind)
                                            for kind, number in wanted.items()))

    # Number new rows after every id used so far, so no id is reused
    next_id = max(row_ids(), default=0) + 1 if os.path.exists(TABLE) else 1
    rows = []
    for entry in picked:
        unit, path, number, test = entry.split("\t")
        old = read_lines(path)[int(number) - 1]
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
    for row in rows:
        print("  " + row.replace("\t", " | "))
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


def prune(dest):
    """Delete a finished copy's sources and simulator build, and keep its run logs."""
    if not os.path.isdir(dest):
        return
    for entry in os.listdir(dest):
        path = os.path.join(dest, entry)
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        elif not entry.endswith(".log"):
            os.remove(path)


# Lines that the make files and run scripts print for a build or a run without a
# verdict. They begin with FAIL too, but they are not the test's own verdict.
WRAPPER_FAIL = re.compile(
    r": (simulator ended without a verdict|simulator exit \d+|no verdict from the simulation|"
    r"(Verilator |Icarus )?build( failed)?$|Verilator build|Icarus compile|VPI module build)")
BUILD_FAIL = re.compile(
    r"Exiting due to|I give up|error\(s\) during elaboration|No rule to make target|"
    r"\.mk:\d+: .*No such file|^FAIL [^:]*: (Verilator |Icarus )?(build|compile)", re.M)
ASSERTION = re.compile(r"%(Error|Fatal): \S+:\d+: Assertion failed.*")


def judge(test, proc):
    """Verdict of one test run on a mutant: pass, kill, no build or error."""
    log = proc.stdout + proc.stderr
    if BUILD_FAIL.search(log):
        return "no build", BUILD_FAIL.search(log).group(0).strip()
    own = [line for line in log.splitlines()
           if re.match(r"FAIL %s(:|$)" % re.escape(test), line) and not WRAPPER_FAIL.search(line)]
    if own:
        return "kill", own[0]
    assertion = ASSERTION.search(log)
    if assertion:
        return "kill", assertion.group(0)
    passed = ("PASS " + test) in log.splitlines()
    if proc.returncode == 0 and passed:
        return "pass", ""
    wrapper = [line for line in log.splitlines() if line.startswith("FAIL ")]
    if wrapper:
        return "error", wrapper[-1]
    return "error", "make exit %d without a verdict" % proc.returncode


def run_group(command, cwd, timeout, env=None):
    """Run a command in its own process group, and stop the whole group on a time-out."""
    proc = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        raise
    return subprocess.CompletedProcess(command, proc.returncode, stdout, stderr)


def equivalence_script(ident):
    for suffix in (".miter", ".eqy"):
        if os.path.exists(os.path.join(HERE, "equiv", ident + suffix)):
            return suffix
    return None


def proof_limit(ident):
    """Time limit of a row's miter proof in seconds, 0 for a row without one."""
    if equivalence_script(ident) != ".miter":
        return 0
    with open(os.path.join(HERE, "equiv", ident + ".miter"), encoding="utf-8") as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2 and fields[0] == "timeout":
                return int(fields[1])
    return 600


def schedule(rows):
    """Proofs first, the longest time limit first, since they need no simulator
    build and the longest one sets the length of the run on few cores. Then the
    simulated rows in table order."""
    return sorted(rows, key=lambda row: (equivalence_script(row["id"]) is None,
                                         -proof_limit(row["id"])))


def run_one(row, work, timeout):
    """Return the row's result and its detail."""
    lines = read_lines(row["file"])
    index, reason = locate(row, lines)
    if index is None:
        return ("line gone" if reason == "line gone" else "error"), reason

    # A mutant with a proof script is proved equivalent instead of tested
    kind = equivalence_script(row["id"])
    if kind:
        tool = "miter.py" if kind == ".miter" else "prove.py"
        try:
            proc = run_group([sys.executable, os.path.join(HERE, "equiv", tool), row["id"]], None,
                             2 * timeout, env=dict(os.environ, BUILD=work))
        except subprocess.TimeoutExpired:
            return "error", "proof not decided within %d s" % (2 * timeout)
        os.makedirs(work, exist_ok=True)
        with open(os.path.join(work, "equiv-%s.log" % row["id"]), "w", encoding="utf-8") as handle:
            handle.write(proc.stdout + proc.stderr)
        result = [line for line in proc.stdout.splitlines() if line.startswith(("PASS ", "FAIL "))]
        if proc.returncode == 0 and result and result[-1].startswith("PASS "):
            return "proved equivalent", result[-1]
        if any("counterexample" in line for line in result):
            return "survived", result[-1]
        return "error", result[-1] if result else "proof exit %d" % proc.returncode

    # Apply the mutant to a copy of the tree
    dest = os.path.join(work, row["id"])
    copy_tree(dest)
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(os.path.join(dest, row["file"]), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-Irtl", row["file"]], cwd=dest, capture_output=True, text=True,
                          check=False)
    if lint.returncode != 0 and "syntax error" in (lint.stdout + lint.stderr):
        return "no build", "syntax error in the mutated line"

    # Run each named test without coverage, which no report reads from a copy.
    # The first test that kills the mutant ends the row.
    for test in row["test"].split(","):
        try:
            proc = run_group(["make", "--no-print-directory", "test-" + test, "COVERAGE=0",
                              "BUILD=" + os.path.join(dest, "build")], dest, timeout)
        except subprocess.TimeoutExpired:
            return "error", "%s: wall-clock time-out after %d s" % (test, timeout)
        with open(os.path.join(dest, "run-%s.log" % test), "w", encoding="utf-8") as handle:
            handle.write(proc.stdout + proc.stderr)
        verdict, detail = judge(test, proc)
        if verdict == "kill":
            return "killed", "by %s: %s" % (test, detail[:120])
        if verdict != "pass":
            return verdict, "%s: %s" % (test, detail[:160])
    return "survived", "%s passed" % row["test"]


def read_waivers():
    waivers = {}
    path = os.path.join(HERE, "waivers.txt")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.strip().partition(" ")
                    waivers[ident] = reason.strip()
    return waivers


def read_known(path):
    """Survivors that dv/known_failures.txt lists as mutant_ID."""
    listed = set()
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                name = line.split("#", 1)[0].strip().split(" ", 1)[0]
                if name.startswith("mutant_"):
                    listed.add(name[len("mutant_"):])
    return listed


def run(args):
    units = {unit for unit, _, _ in load_units()}
    ci_units = set()
    if args.ci:
        with open(os.path.join(HERE, "ci_units.txt"), encoding="utf-8") as handle:
            ci_units = {line.split("#", 1)[0].strip() for line in handle} - {""}
    rows = [row for row in read_table() if not args.ci or row["unit"] in ci_units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    rows = schedule(rows)
    work = os.path.join(ROOT, args.build, "mutants")
    os.makedirs(work, exist_ok=True)
    print("mutants: running %d of the table's %d rows, %d at a time" % (
        len(rows), len(read_table()), args.jobs), flush=True)

    waivers = read_waivers()
    listed = read_known(args.known)
    problems = []
    if len(waivers) > MAX_WAIVERS:
        problems.append("%d waivers, at most %d are allowed" % (len(waivers), MAX_WAIVERS))
    for ident, reason in sorted(waivers.items()):
        if not reason:
            problems.append("the waiver of %s gives no reason" % ident)

    # Share one compiler cache between the copies
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, args.build, "ccache"))

    def timed(row):
        start = time.monotonic()
        if row["unit"] not in units:
            result = ("error", "unknown unit %s" % row["unit"])
        else:
            result = run_one(row, work, args.timeout)
            prune(os.path.join(work, row["id"]))
        return row, result, time.monotonic() - start

    tally = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, (result, detail), elapsed = future.result()
            ident = row["id"]
            if result == "survived" and ident in waivers:
                result, detail = "waived", waivers[ident]
            elif result == "survived" and ident in listed:
                detail += ", listed as a known failure"
            print("  %s %-9s %-26s %-17s %5.0f s  %s" % (
                ident, row["unit"], row["file"], result, elapsed, detail), flush=True)
            tally[result] = tally.get(result, 0) + 1
            if result in ("killed", "proved equivalent") and (ident in waivers or ident in listed):
                problems.append("%s is %s, so remove its waiver or known failure line" % (ident, result))
            elif result == "survived" and ident not in listed:
                problems.append("%s survives" % ident)
            elif result == "no build":
                problems.append("%s does not build, so it leaves the table" % ident)
            elif result == "line gone":
                problems.append("%s: its line is gone, so it leaves the table" % ident)
            elif result == "error":
                problems.append("%s: %s" % (ident, detail))

    order = ["killed", "proved equivalent", "waived", "survived", "no build", "line gone", "error"]
    print("mutants: " + ", ".join("%d %s" % (tally.get(name, 0), name) for name in order))
    if problems:
        for problem in problems:
            print("  " + problem)
        print("FAIL mutants: %d problems" % len(problems))
        return 1
    print("PASS mutants")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=None,
                             help="rows to draw; by default as many as bring the table to 30")
    draw_parser.add_argument("--seed", default="tiaki-trg")
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--kind", choices=["control", "data"], default="")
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
