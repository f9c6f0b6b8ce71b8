#!/usr/bin/env python3
"""Miter of a unit and its mutated copy, proved from reset with SymbiYosys."""

import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
TABLE = os.path.join(os.path.dirname(HERE), "mutants.tsv")
SUFFIX = "_mutant"


def find_row(ident):
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == ident:
                return fields
    return None


def read_spec(path):
    """Lines of KEY VALUE..., where a key may repeat."""
    spec = {"files": [], "defines": [], "parameters": [], "quiet": [], "after_reset": [],
            "resets": [], "ignore": [], "engine": [], "depth": ["2"], "timeout": ["600"]}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, value = line.partition(" ")
            if key not in spec and key != "top":
                raise ValueError("%s: unknown key %s" % (path, key))
            if key in ("files", "defines", "parameters", "quiet", "after_reset", "resets"):
                spec[key].extend(value.split())
            elif key == "ignore":
                spec[key].append(value.split())
            else:
                spec[key] = [value.strip()]
    for key in ("top", "files", "engine"):
        if not spec.get(key):
            raise ValueError("%s: no %s line" % (path, key))
    return spec


def apply_row(lines, row):
    """Change the row's line: the one line that holds its old text, or else the
    line at its number if that line holds the text, as the mutant runner does."""
    number, old, new = int(row[3]) - 1, row[6], row[7]
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(matches) == 1:
        number = matches[0]
    elif number not in matches:
        return False
    lines[number] = lines[number].replace(old, new)
    return True


def run_yosys(script, log, cwd):
    proc = subprocess.run(["yosys", "-q", "-l", log, "-p", script], cwd=cwd,
                          capture_output=True, text=True, check=False)
    return proc.returncode == 0


def elaborate(spec, work, defines):
    """Elaborate and flatten the original unit once, for its ports and its state."""
    top = spec["top"][0]
    overrides = " ".join("-G " + setting for setting in spec["parameters"])
    script = "read_slang %s -Igold %s --top %s %s; prep -top %s; flatten; write_json design.json" % (
        defines, " ".join("gold/" + name for name in spec["files"]), top, overrides, top)
    if not run_yosys(script, "design.log", work):
        raise RuntimeError("yosys could not elaborate %s, see %s/design.log" % (top, work))
    with open(os.path.join(work, "design.json"), encoding="utf-8") as handle:
        design = json.load(handle)
    if top not in design["modules"]:
        raise RuntimeError("no module %s in the elaborated design" % top)
    return design["modules"][top]


def state_of(module):
    """Registers and memories of the flattened unit, by hierarchical name.

    Each flip-flop bit is named once, by a register name where it has one, so
    that the wires which only rename a register add nothing."""
    flop_bits = set()
    memories = []
    for cell in module["cells"].values():
        if "dff" in cell["type"]:
            flop_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
        elif cell["type"].startswith("$mem"):
            parameters = cell["parameters"]
            memories.append((parameters["MEMID"].lstrip("\\"), int(parameters["OFFSET"], 2),
                             int(parameters["SIZE"], 2), int(parameters["WIDTH"], 2)))

    def preference(name):
        return (not name.endswith("_reg"), name.count("."), len(name), name)

    named = set()
    registers = {}
    for name in sorted(module["netnames"], key=preference):
        net = module["netnames"][name]
        if net.get("hide_name") or "$" in name:
            continue
        offset = net.get("offset", 0)
        width = len(net["bits"])
        for position, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and bit in flop_bits and bit not in named:
                named.add(bit)
                index = offset + (width - 1 - position if net.get("upto") else position)
                registers.setdefault(name, (offset, width, set()))[2].add(index)
    return registers, memories, len(flop_bits - named)


def slices(offset, width, indices, skip):
    """Part selects that cover the indices but not those to skip."""
    keep = sorted(set(indices) - set(skip))
    if len(keep) == width and keep == list(range(offset, offset + width)):
        return [""]
    runs = []
    for index in keep:
        if runs and runs[-1][1] == index - 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    return ["[%d]" % low if low == high else "[%d:%d]" % (high, low) for low, high in runs]


def state_terms(spec, registers, memories):
    """Equalities that always hold, and those that hold unless the last cycle was a reset."""
    ignored = {}
    for fields in spec["ignore"]:
        ignored[fields[0]] = {int(bit) for bit in fields[1:]} or None
    known = set(registers) | {memory[0] for memory in memories}
    for name in list(ignored) + spec["after_reset"]:
        if name not in known:
            raise RuntimeError("%s names no register or memory of the unit" % name)
    always = []
    relaxed = []
    for name, (offset, width, indices) in sorted(registers.items()):
        if name in ignored and ignored[name] is None:
            continue
        terms = ["gold.%s%s == gate.%s%s" % (name, part, name, part)
                 for part in slices(offset, width, indices, ignored.get(name) or set())]
        (relaxed if name in spec["after_reset"] else always).extend(terms)
    for name, first, size, width in memories:
        if name in ignored and ignored[name] is None:
            continue
        parts = slices(0, width, range(width), ignored.get(name) or set())
        for word in range(first, first + size):
            terms = ["gold.%s[%d]%s == gate.%s[%d]%s" % (name, word, part, name, word, part)
                     for part in parts]
            (relaxed if name in spec["after_reset"] else always).extend(terms)
    return always, relaxed


def write_harness(spec, module, terms, path):
    top = spec["top"][0]
    always, relaxed = terms
    ports = [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    if "clk" not in dict(inputs) or "rst_n" not in dict(inputs):
        raise RuntimeError("%s has no clk or rst_n input" % top)
    if not outputs:
        raise RuntimeError("%s has no outputs" % top)
    for name in spec["resets"]:
        if dict(inputs).get(name) != 1:
            raise RuntimeError("%s has no one-bit input %s" % (top, name))

    def vector(width):
        return "[%d:0] " % (width - 1) if width > 1 else ""

    def conjunction(items):
        return " &&\n      ".join("(%s)" % item for item in items) if items else "1'b1"

    text = ["// Mutant miter", "", "module miter ("]
    text.append(",\n".join("    input %s%s" % (vector(width), "rst_in" if name == "rst_n" else name)
                           for name, width in inputs))
    text += [");", "",
             "  // Reset in the first cycle, then whenever the input asks",
             "  reg first_reg = 1'b1;", "  reg was_reset_reg;",
             "  wire rst_n = rst_in && !first_reg;", "",
             "  always @(posedge clk) begin", "    first_reg <= 1'b0;",
             "    was_reset_reg <= %s;" % " || ".join(["!rst_n"] + spec["resets"]), "  end", ""]
    for side in ("gold", "gate"):
        for name, width in outputs:
            text.append("  wire %s%s_%s;" % (vector(width), side, name))
    text.append("")
    settings = [setting.split("=", 1) for setting in spec["parameters"]]
    overrides = " #(%s)" % ", ".join(".%s(%s)" % (name, value) for name, value in settings) if settings else ""
    for side, name in (("gold", top), ("gate", top + SUFFIX)):
        text.append("  %s%s %s (" % (name, overrides, side))
        connections = ["      .%s(%s)" % (port, port) for port, _ in inputs]
        connections += ["      .%s(%s_%s)" % (port, side, port) for port, _ in outputs]
        text.append(",\n".join(connections))
        text += ["  );", ""]
    gold = ", ".join("gold_" + name for name, _ in outputs)
    gate = ", ".join("gate_" + name for name, _ in outputs)
    text += ["  // Compare the state of the two copies",
             "  wire same_state = %s;" % conjunction(always), "",
             "  wire same_after_reset = %s;" % conjunction(relaxed), "",
             "  // Power up both copies alike",
             "  always @(*) begin",
             "    if (first_reg) assume (same_state && same_after_reset);",
             "  end", "",
             "  // Compare every output, and the state that makes the proof inductive",
             "  always @(*) begin",
             "    if (!first_reg) assert ({%s} == {%s} && same_state && (was_reset_reg || same_after_reset));"
             % (gold, gate),
             "  end", "", "endmodule", ""]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text))


def build(ident, work):
    """Write the copies, the harness and the sby file of one row."""
    row = find_row(ident)
    if row is None:
        raise RuntimeError("no table row %s" % ident)
    spec = read_spec(os.path.join(HERE, ident + ".miter"))
    path = row[2]
    if os.path.basename(path) not in spec["files"]:
        raise RuntimeError("%s is not among the miter's files" % path)

    if os.path.exists(work):
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(work, side))
        for name in os.listdir(os.path.join(ROOT, "rtl")):
            if name.endswith(".vh"):
                shutil.copy(os.path.join(ROOT, "rtl", name), os.path.join(work, side, name))

    # Copy the original files
    modules = set()
    sources = {}
    for name in spec["files"]:
        source = os.path.join(ROOT, "rtl", name)
        if not os.path.exists(source):
            source = os.path.join(ROOT, "dv", "models", name)
        with open(source, encoding="utf-8") as handle:
            sources[name] = handle.read()
        # Drop the messages and X checks of a macro model. The reader refuses the
        # messages, and the prover would take each X as a free value of its own.
        if name in spec["quiet"]:
            sources[name] = re.sub(r"\$error\([^;]*\);", ";", sources[name])
            sources[name] = re.sub(r"\(\^[^()]*\) === 1'bx", "1'b0", sources[name])
        modules.update(re.findall(r"^\s*module\s+(\w+)", sources[name], re.M))
        with open(os.path.join(work, "gold", name), "w", encoding="utf-8") as handle:
            handle.write(sources[name])

    # Apply the row to the mutated set and rename its modules
    rename = re.compile(r"\b(%s)\b" % "|".join(sorted(modules, key=len, reverse=True)))
    for name, text in sources.items():
        lines = text.split("\n")
        if name == os.path.basename(path) and not apply_row(lines, row):
            raise RuntimeError("the line of %s is gone from %s, or moved and not unique" % (ident, path))
        text = rename.sub(lambda match: match.group(1) + SUFFIX, "\n".join(lines))
        with open(os.path.join(work, "gate", "gate_" + name), "w", encoding="utf-8") as handle:
            handle.write(text)

    # Write the harness from the elaborated original
    defines = " ".join("-D" + name for name in spec["defines"])
    module = elaborate(spec, work, defines)
    registers, memories, unnamed = state_of(module)
    if unnamed:
        print("miter: %d flip-flop bits have no name and stay out of the state compare" % unnamed)
    terms = state_terms(spec, registers, memories)
    print("miter: %s has %d registers and %d memories, compared in %d terms" % (
        spec["top"][0], len(registers), len(memories), len(terms[0]) + len(terms[1])), flush=True)
    write_harness(spec, module, terms, os.path.join(work, "miter.sv"))

    # Write the sby file
    gold_files = ["gold/" + name for name in spec["files"]]
    gate_files = ["gate/gate_" + name for name in spec["files"]]
    headers = sorted("gold/" + name for name in os.listdir(os.path.join(work, "gold"))
                     if name.endswith(".vh"))
    sby = ["[options]", "mode prove", "depth %s" % spec["depth"][0], "",
           "[engines]", spec["engine"][0], "", "[script]",
           "read_slang %s -I. %s --top miter" % (
               defines, " ".join(os.path.basename(name) for name in gold_files + gate_files)
               + " miter.sv"),
           "prep -top miter", "flatten", "memory_map", "opt -fast", "", "[files]"]
    sby += headers + gold_files + gate_files + ["miter.sv", ""]
    with open(os.path.join(work, ident + ".sby"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(sby))
    return spec


def prove(ident, build_dir):
    """Build and run the proof of one row; True when sby reports PASS."""
    work = os.path.join(build_dir, "equiv", ident)
    print("miter: %s, work in %s" % (ident, work), flush=True)
    try:
        spec = build(ident, work)
    except (OSError, RuntimeError, ValueError) as error:
        print("FAIL miter %s: %s" % (ident, error))
        return False
    limit = int(spec["timeout"][0])
    try:
        proc = subprocess.run(["sby", "-f", "-d", "sby", ident + ".sby"], cwd=work,
                              capture_output=True, text=True, timeout=limit, check=False)
    except subprocess.TimeoutExpired:
        print("FAIL miter %s: not decided within %d s" % (ident, limit))
        return False
    log = proc.stdout + proc.stderr
    with open(os.path.join(work, "sby.log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    words = []
    status_path = os.path.join(work, "sby", "status")
    if os.path.exists(status_path):
        with open(status_path, encoding="utf-8") as handle:
            words = handle.read().split()
    status = words[0] if words else ""
    if status == "FAIL":
        print("FAIL miter %s: counterexample, the outputs differ (trace in %s/sby)" % (ident, work))
        return False
    if proc.returncode != 0 or status != "PASS":
        print("\n".join(log.splitlines()[-20:]))
        print("FAIL miter %s: sby %s (exit %d), see %s" % (ident, status or "gave no status",
                                                         proc.returncode, work))
        return False
    engine = spec["engine"][0]
    method = "PDR" if engine.endswith("pdr") else "%s-step induction" % spec["depth"][0]
    print("PASS miter %s: %s and its mutant agree at every output from reset (%s, %s)" % (
        ident, spec["top"][0], engine, method))
    return True


def main():
    build_dir = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    idents = sys.argv[1:] or sorted(name[:-6] for name in os.listdir(HERE) if name.endswith(".miter"))
    failed = [ident for ident in idents if not prove(ident, build_dir)]
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
