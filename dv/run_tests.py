#!/usr/bin/env python3
"""Test runner: runs `make test-<name>` for every test in parallel."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def load_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_one(name, build, timeout):
    log_path = os.path.join(build, "logs", name + ".log")
    start = time.monotonic()
    cmd = ["make", "--no-print-directory", "test-" + name, "BUILD=" + build]
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            proc = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
    elapsed = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.rstrip() for line in log if line.strip()]
    verdict_line = ""
    for line in reversed(lines):
        if line.startswith("PASS ") or line.startswith("FAIL "):
            verdict_line = line
            break
    if code is None:
        return name, False, "time-out after %d s" % timeout, elapsed
    if code != 0:
        reason = verdict_line or (lines[-1] if lines else "no output")
        return name, False, "exit %d: %s" % (code, reason), elapsed
    if verdict_line != "PASS " + name:
        return name, False, "no PASS line (last: %s)" % (verdict_line or "none"), elapsed
    return name, True, "", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="")
    parser.add_argument("--first", default="",
                        help="tests to start ahead of the others, longest first")
    parser.add_argument("--summary", default="")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    known = load_known(args.known)
    tests = list(dict.fromkeys(args.tests))
    first = [name for name in args.first.split() if name in tests]
    tests = first + [name for name in tests if name not in first]
    if not tests:
        print("no tests registered")
        print("0 passed, 1 failed")
        return 1

    print("running %d tests on %d jobs" % (len(tests), args.jobs), flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, args.build, args.timeout) for name in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, reason, elapsed = future.result()
            results.append((name, ok, reason))
            if ok:
                print("  pass  %-32s %6.1f s" % (name, elapsed), flush=True)
            elif name in known:
                print("  known %-32s %6.1f s  %s" % (name, elapsed, reason), flush=True)
            else:
                print("  FAIL  %-32s %6.1f s  %s" % (name, elapsed, reason), flush=True)

    passed = sum(1 for _, ok, _ in results if ok)
    known_fail = [name for name, ok, _ in results if not ok and name in known]
    failed = [name for name, ok, _ in results if not ok and name not in known]
    for name in known_fail:
        print("known failure %s: %s (listed in doc/known_issues.rst)" % (name, known[name]))
    for name in failed:
        print("failed: %s (log in %s/logs/%s.log)" % (name, args.build, name))
    if known_fail:
        print("%d known failures, not counted below" % len(known_fail))
    summary = "%d passed, %d failed" % (passed, len(failed))
    if args.summary:
        with open(args.summary, "w", encoding="utf-8") as handle:
            handle.write(summary + "\n")
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
