#!/usr/bin/env python3
"""Equivalence proofs of mutants: apply one row to a copy, then run its eqy script."""

import os
import re
import signal
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
TABLE = os.path.join(os.path.dirname(HERE), "mutants.tsv")
LIMIT = 1200


def find_row(ident):
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == ident:
                return fields
    return None


def prove(ident, build):
    print("equiv: %s" % ident, flush=True)
    script = os.path.join(HERE, ident + ".eqy")
    row = find_row(ident)
    if row is None or not os.path.exists(script):
        print("FAIL equiv %s: no table row or no eqy script" % ident)
        return False
    path, old, new = row[2], row[6], row[7]

    # Apply the mutant to a copy of its file
    work = os.path.join(build, "equiv", ident)
    os.makedirs(work, exist_ok=True)
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = int(row[3]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(matches) == 1:
        number = matches[0]
    elif number not in matches:
        print("FAIL equiv %s: the line is gone, or moved and not unique" % ident)
        return False
    lines[number] = lines[number].replace(old, new)
    gate = os.path.join(work, os.path.basename(path))
    with open(gate, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))

    # Copy the macro models without their messages and X checks. The reader
    # refuses the messages, and the prover would take each X as a free value.
    models = os.path.join(work, "models")
    os.makedirs(models, exist_ok=True)
    for name in os.listdir(os.path.join(ROOT, "dv", "models")):
        with open(os.path.join(ROOT, "dv", "models", name), encoding="utf-8") as handle:
            text = handle.read()
        text = re.sub(r"\$error\([^;]*\);", ";", text)
        text = re.sub(r"\(\^[^()]*\) === 1'bx", "1'b0", text)
        with open(os.path.join(models, name), "w", encoding="utf-8") as handle:
            handle.write(text)

    # Fill in the paths and run eqy
    with open(script, encoding="utf-8") as handle:
        text = handle.read()
    for key, value in (("@ROOT@", ROOT), ("@GATE@", gate), ("@MODELS@", models)):
        text = text.replace(key, value)
    config = os.path.join(work, ident + ".eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(text)
    command = ["eqy", "-f", "-j", os.environ.get("JOBS", "2"), "-d", os.path.join(work, "eqy"), config]
    proc = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        log, _ = proc.communicate(timeout=LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        print("FAIL equiv %s: not decided within %d s" % (ident, LIMIT))
        return False
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    passed = os.path.exists(os.path.join(work, "eqy", "PASS")) and "DONE (PASS, rc=0)" in log
    if proc.returncode != 0 or not passed:
        print(log[-3000:])
        print("FAIL equiv %s: eqy did not prove equivalence (see %s)" % (ident, work))
        return False
    print("PASS equiv %s" % ident)
    return True


def main():
    build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    idents = sys.argv[1:]
    if not idents:
        idents = sorted(name[:-4] for name in os.listdir(HERE) if name.endswith(".eqy"))
    failed = [ident for ident in idents if not prove(ident, build)]

    # Summarize a run of several rows, after each row's own verdict
    if len(idents) > 1:
        print("FAIL equiv: %s" % " ".join(failed) if failed else "PASS equiv")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
