#!/usr/bin/env python3
"""Planted lint slips"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
NAME = "lint_planted"

# Each slip: the file it edits, the text it replaces (exactly once), the text
# it puts in, the make target that must report it, and a check of that report
SLIPS = [
    {
        "name": "settle",
        "what": "the L2 layer reads the L1 settle bit, so bit 6 is left unread",
        "file": "tk_top.v",
        "old": "(unit_settle[`TK_UNIT_L2])",
        "new": "(unit_settle[`TK_UNIT_L1])",
        "target": "lint-verilator-shipped",
        "log": "verilator_shipped.log",
    },
    {
        "name": "high_sum",
        "what": "the carry operand of the high-part sum is one bit wider",
        "file": "tk_counters_count.v",
        "old": "part_up[PART_W]",
        "new": "part_up[PART_W:PART_W-1]",
        "target": "lint-slang-shipped",
        "log": "slang_shipped.log",
    },
    {
        "name": "bare_carry",
        "what": "the high-part sum adds the one-bit carry unwidened",
        "file": "tk_counters_count.v",
        "old": "high[HIGH_W-1:PART_W] + upper_carry",
        "new": "high[HIGH_W-1:PART_W] + part_up[PART_W]",
        "target": "lint-slang-shipped",
        "log": "slang_arith_shipped.log",
    },
]

SETTLE_L2_BIT = 6


def bit_list(text):
    bits = set()
    for item in text.split(","):
        low, _, high = item.partition(":")
        first, last = int(low), int(high or low)
        bits.update(range(min(first, last), max(first, last) + 1))
    return bits


def settle_reported(log, _line):
    pattern = r"UNUSEDSIGNAL: \S*tk_top\.v:\d+:\d+: .*'unit_settle'\[([0-9,:]+)\]"
    for match in re.finditer(pattern, log):
        if SETTLE_L2_BIT in bit_list(match.group(1)):
            return "UNUSEDSIGNAL on unit_settle[%s]" % match.group(1)
    return ""


def high_sum_reported(log, line):
    match = re.search(r"tk_counters_count\.v:%d:\d+: warning: (.*)" % line, log)
    return match.group(1) if match else ""


CHECKS = {"settle": settle_reported, "high_sum": high_sum_reported, "bare_carry": high_sum_reported}


def copy_rtl(folder):
    rtl = os.path.join(folder, "rtl")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl)
    return rtl


def write_file_list(rtl):
    lines = []
    with open(os.path.join(ROOT, "rtl", "tk_top.f"), encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line == "+incdir+rtl":
                line = "+incdir+" + rtl
            elif line.startswith("rtl/"):
                line = os.path.join(rtl, line[len("rtl/"):])
                if not os.path.exists(line):
                    raise RuntimeError("file list names %s, which the copy lacks" % line)
            else:
                raise RuntimeError("unexpected file list line: %s" % line)
            lines.append(line)
    path = os.path.join(rtl, "tk_top_planted.f")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def plant(rtl, slip):
    path = os.path.join(rtl, slip["file"])
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    count = text.count(slip["old"])
    if count != 1:
        raise RuntimeError("%s holds %r %d times, not once" % (slip["file"], slip["old"], count))
    line = text[:text.index(slip["old"])].count("\n") + 1
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text.replace(slip["old"], slip["new"]))
    return line


def run_lint(slip, file_list, build):
    # Run the project's own lint target on the copy, outside any calling make,
    # so that its waivers apply and the caller's variables do not
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    command = ["make", "--no-print-directory", "-C", ROOT, slip["target"],
               "RTL_F=" + file_list, "BUILD=" + build, "COVERAGE=0"]
    proc = subprocess.run(command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, check=False)
    return proc.returncode, proc.stdout


def check_slip(slip, folder):
    start = time.monotonic()
    rtl = copy_rtl(folder)
    file_list = write_file_list(rtl)
    line = plant(rtl, slip)
    print("planted: %s: %s (%s line %d)" % (slip["name"], slip["what"], slip["file"], line),
          flush=True)

    # Lint the copy
    print("planted: %s: running %s" % (slip["name"], slip["target"]), flush=True)
    code, output = run_lint(slip, file_list, os.path.join(folder, "build"))
    log_path = os.path.join(folder, "build", "lint", slip["log"])
    log = ""
    if os.path.exists(log_path):
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            log = handle.read()
    elapsed = time.monotonic() - start

    # Demand a failed lint whose report names the slip
    report = CHECKS[slip["name"]](log, line)
    if code != 0 and report:
        print("planted: %s: reported in %.0f s: %s" % (slip["name"], elapsed, report), flush=True)
        return ""
    tail = "\n".join(output.strip().splitlines()[-8:])
    print("planted: %s: not reported (make exit %d, %.0f s), last lines:\n%s"
          % (slip["name"], code, elapsed, tail), flush=True)
    return "%s slip not reported by %s" % (slip["name"], slip["target"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", NAME))
    args = parser.parse_args()
    build = os.path.abspath(args.build)

    failures = []
    for slip in SLIPS:
        try:
            failure = check_slip(slip, os.path.join(build, slip["name"]))
        except (OSError, RuntimeError) as error:
            failure = "%s slip: %s" % (slip["name"], error)
            print("planted: %s" % failure, flush=True)
        if failure:
            failures.append(failure)

    if failures:
        print("FAIL %s: %s" % (NAME, "; ".join(failures)))
        return 1
    print("PASS %s" % NAME)
    return 0


if __name__ == "__main__":
    sys.exit(main())
