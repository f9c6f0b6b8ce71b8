#!/usr/bin/env python3
"""Check that the C register header agrees with the Verilog definitions."""

import re
import sys

REQUIRED_PREFIXES = ("TK_REG_", "TK_CTRL_", "TK_STATUS_", "TK_WCMD_", "TK_CAUSE_",
                     "TK_UNIT_", "TK_MSG_W_", "TK_CLASS_", "TK_SUM_")
NOT_IN_C = {"TK_UNIT_W", "TK_CLASS_W", "TK_SUM_W", "TK_CAUSE_W"}


def verilog_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def c_value(text):
    text = text.strip().rstrip("uU")
    if re.fullmatch(r"0[xX][0-9a-fA-F]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def main(vh_path, h_path):
    verilog = {}
    for line in open(vh_path, encoding="utf-8"):
        match = re.match(r"\s*`define\s+(TK_\w+)\s+(\S+)\s*$", line)
        if match:
            verilog[match.group(1)] = verilog_value(match.group(2))
    c_defs = {}
    for line in open(h_path, encoding="utf-8"):
        match = re.match(r"\s*#define\s+(TK_\w+)\s+(\S+)\s*$", line)
        if match:
            c_defs[match.group(1)] = c_value(match.group(2))

    errors = []
    for name, value in sorted(c_defs.items()):
        if value is None:
            errors.append("C macro %s has no plain value" % name)
        elif name not in verilog:
            errors.append("C macro %s is missing from the Verilog header" % name)
        elif verilog[name] != value:
            errors.append("%s: C 0x%x, Verilog 0x%x" % (name, value, verilog[name]))
    for name in sorted(verilog):
        if name.startswith(REQUIRED_PREFIXES) and name not in NOT_IN_C and name not in c_defs:
            errors.append("Verilog macro %s is missing from the C header" % name)

    print("compared %d C macros with %d Verilog macros" % (len(c_defs), len(verilog)))
    for error in errors:
        print("  " + error)
    if errors:
        print("FAIL regs_header: %d mismatches" % len(errors))
        return 1
    print("PASS regs_header")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
