#!/usr/bin/env python3
"""Check that every triplicated register survives in a synthesized netlist.

Reads the JSON form of a flat gate-level netlist. Each expected register group
(a name prefix and a width) must hold exactly three copies of every bit, each
copy its own flip-flop. With --voter, every bit of the q_o port must be driven
through logic that reads all three copies of that bit, and the D input of
every copy must read all three copies too (the refresh).
"""

import argparse
import json
import re
import sys

COPY_NAME = re.compile(r"^(?P<prefix>.*?)copy(?P<copy>[012])_reg(?:\[(?P<bit>\d+)\])?(?:\$.*)?$")


def load_module(path, top):
    with open(path, encoding="utf-8") as handle:
        design = json.load(handle)
    modules = design.get("modules", {})
    if top not in modules:
        sys.exit("netlist check: module %s not in %s" % (top, path))
    return modules[top]


def registers_of(module):
    """Cells with a clock pin are the flip-flops."""
    clock_bits = set(module["ports"].get("clk", {}).get("bits", []))
    found = {}
    for name, cell in module["cells"].items():
        clock = cell["connections"].get("CLK")
        if clock and set(clock) & clock_bits:
            found[name] = cell
    return found


def drivers_of(module):
    """Map each net bit to the cell and output pin that drive it."""
    drivers = {}
    for name, cell in module["cells"].items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"].get(pin, []):
                    drivers[bit] = name
    return drivers


def cone(module, drivers, registers, start_bits):
    """Register outputs reached backwards from start_bits through logic."""
    seen = set()
    reached = set()
    work = list(start_bits)
    while work:
        bit = work.pop()
        if bit in seen or isinstance(bit, str):
            continue
        seen.add(bit)
        name = drivers.get(bit)
        if name is None:
            continue
        if name in registers:
            reached.add(name)
            continue
        cell = module["cells"][name]
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "input":
                work.extend(cell["connections"].get(pin, []))
    return reached


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("--expect", action="append", default=[],
                        help="PREFIX:WIDTH of one triplicated register, PREFIX may be empty")
    parser.add_argument("--voter", action="store_true")
    args = parser.parse_args()

    module = load_module(args.netlist, args.top)
    registers = registers_of(module)
    print("netlist check: %s has %d flip-flops" % (args.top, len(registers)))

    groups = {}
    for name in registers:
        match = COPY_NAME.match(name)
        if match:
            bit = int(match.group("bit") or 0)
            key = match.group("prefix")
            groups.setdefault(key, {}).setdefault(int(match.group("copy")), {})[bit] = name

    errors = []
    for item in args.expect:
        prefix, _, width = item.rpartition(":")
        width = int(width)
        keys = [key for key in groups
                if key.rstrip(".") == prefix or key.rstrip(".").endswith("." + prefix)]
        if len(keys) != 1:
            errors.append("register %r: %d matching groups in %s" % (prefix, len(keys), sorted(groups)))
            continue
        copies = groups[keys[0]]
        for copy in range(3):
            bits = sorted(copies.get(copy, {}))
            if bits != list(range(width)):
                errors.append("register %r copy %d: bits %s, expected 0 to %d" % (prefix, copy, bits, width - 1))
        print("netlist check: %r keeps %s flip-flops in copies 0, 1 and 2" %
              (prefix, "/".join(str(len(copies.get(copy, {}))) for copy in range(3))))

    expected_total = sum(3 * int(item.rpartition(":")[2]) for item in args.expect)
    counted = sum(len(bits) for copies in groups.values() for bits in copies.values())
    if counted != expected_total:
        errors.append("%d copy flip-flops, expected %d" % (counted, expected_total))

    if args.voter and not errors:
        voter_errors = len(errors)
        drivers = drivers_of(module)
        copies = groups[next(iter(groups))]
        width = len(copies[0])
        q_bits = module["ports"]["q_o"]["bits"]
        for bit in range(width):
            want = {copies[copy][bit] for copy in range(3)}
            reached = cone(module, drivers, registers, [q_bits[bit]])
            if not want <= reached:
                errors.append("q_o[%d] does not read all three copies (reads %s)" % (bit, sorted(reached)))
            for copy in range(3):
                data = module["cells"][copies[copy][bit]]["connections"].get("D", [])
                reached = cone(module, drivers, registers, data)
                if not want <= reached:
                    errors.append("copy %d bit %d is not refreshed from the vote" % (copy, bit))
        flag = cone(module, drivers, registers, module["ports"]["mismatch_o"]["bits"])
        if len(flag) != 3 * width:
            errors.append("mismatch_o reads %d of %d copy flip-flops" % (len(flag), 3 * width))
        if len(errors) == voter_errors:
            print("netlist check: voter and refresh read all three copies of each of %d bits" % width)

    for error in errors:
        print("netlist check: " + error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
