#!/usr/bin/env python3
"""Write a lockstep upset testbench of a routed unit against its RTL"""

import argparse
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s*)?([A-Za-z_][A-Za-z0-9_]*)\s*;")
FLOP = re.compile(r"^\s*(sg13g2_s?df\w*)\s+(\\\S+|\S+)\s*\(")
COPY = re.compile(r"^(.*)copy([012])_reg(\[\d+\])?(\$.*)?$")


def read_netlist(path, unit):
    text = path.read_text()
    header = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.MULTILINE)
    if not header:
        sys.exit(f"upset_bench: no module {unit} in {path}")
    body = text[header.start():]
    body = body[:body.index("\nendmodule") + 10]
    ports = []
    copies = {}
    for line in body.splitlines():
        port = PORT.match(line)
        if port:
            width = int(port.group(3)) - int(port.group(4)) + 1 if port.group(2) else 1
            ports.append((port.group(1), port.group(5), width))
            continue
        flop = FLOP.match(line)
        if not flop:
            continue
        name = flop.group(2).lstrip("\\")
        copy = COPY.match(name)
        if copy:
            key = (copy.group(1), copy.group(3) or "[0]")
            copies.setdefault(key, {})[int(copy.group(2))] = name
    renamed = text[:header.start()] + f"module {unit}_routed (" + text[header.end():]
    return ports, copies, renamed


def write_bench(unit, ports, flops, cycles, every, seed):
    lines = [f"// Upsets into the routed {unit}", "", "`timescale 1ns / 1ps", "",
             f"module tb_upset_{unit};", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    inputs = [(name, width) for kind, name, width in ports if kind == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, width) for kind, name, width in ports if kind == "output"]
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] rtl_{name};")
        lines.append(f"  wire [{width - 1}:0] net_{name};")
    for instance, prefix in ((unit, "rtl"), (f"{unit}_routed", "net")):
        connections = [f"      .clk(clk)", f"      .rst_n(rst_n)"]
        connections += [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({prefix}_{name})" for name, _ in outputs]
        lines += ["", f"  {instance} u_{prefix} (", ",\n".join(connections), "  );"]
    lines += ["", "  always #5 clk = ~clk;", "",
              "  integer cycle;", "  integer errors;", "  integer upsets;", "  integer pick;",
              "  reg flip;", "",
              "  // Compare every output of the two copies",
              "  task compare;", "    begin"]
    for name, _ in outputs:
        lines += [f"      if (rtl_{name} !== net_{name}) begin",
                  "        errors = errors + 1;",
                  "        if (errors <= 10)",
                  f"          $display(\"tb_upset_{unit}: cycle %0d: {name} RTL %h routed %h\", cycle, rtl_{name}, net_{name});",
                  "      end"]
    lines += ["    end", "  endtask", "",
              "  // Drive every input at random", "  task drive;", "    begin"]
    for name, width in inputs:
        words = (width + 31) // 32
        value = "{" + ", ".join(["$urandom"] * words) + "}" if words > 1 else "$urandom"
        lines.append(f"      {name} = {value};")
    lines += ["    end", "  endtask", "",
              "  // Flip one copy in both designs for one cycle",
              "  // The routed flip-flop output is forced to its complement and the RTL copy is",
              "  // inverted at the same time. The refresh from the vote must repair both at the",
              "  // next edge, where the force is released.",
              "  task upset(input integer index);", "    begin",
              "      @(posedge clk);", "      #1;", "      case (index)"]
    for index, (rtl_path, net_name) in enumerate(flops):
        net = f"u_net.\\{net_name} "
        lines += [f"        {index}: begin",
                  f"          flip = ~{net}.Q;",
                  f"          force {net}.Q = flip;",
                  f"          u_rtl.{rtl_path} = ~u_rtl.{rtl_path};",
                  f"          if (upsets < 3) $display(\"tb_upset_{unit}: cycle %0d: upset {rtl_path}\", cycle);",
                  "          @(negedge clk);",
                  "          compare;",
                  "          @(posedge clk);",
                  "          #1;",
                  f"          release {net}.Q;",
                  "        end"]
    lines += ["        default: ;", "      endcase", "    end", "  endtask", "",
              "  initial begin",
              "    errors = 0;", "    upsets = 0;",
              f"    pick = $urandom({seed});",
              f"    $display(\"tb_upset_{unit}: {len(flops)} triplicated flip-flops, {cycles} cycles, an upset every {every}\");",
              "    drive;",
              "    repeat (8) @(negedge clk);",
              "    rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);",
              "      compare;",
              "      drive;",
              f"      if (cycle % {every} == {every - 1}) begin",
              f"        upset($urandom % {max(len(flops), 1)});",
              "        upsets = upsets + 1;",
              "      end",
              "    end",
              "    if (errors == 0 && upsets > 0) begin",
              f"      $display(\"tb_upset_{unit}: %0d upsets, outputs equal to the RTL in every cycle\", upsets);",
              f"      $display(\"PASS tb_upset_{unit}\");",
              "    end else begin",
              f"      $display(\"FAIL tb_upset_{unit}: %0d cycles with a different output after %0d upsets\", errors, upsets);",
              "      $error(\"routed outputs differ from the RTL\");",
              "    end",
              "    $finish;",
              "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--cycles", type=int, default=4000)
    parser.add_argument("--every", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    ports, copies, renamed = read_netlist(args.netlist, args.unit)
    print(f"upset_bench: {args.unit}: {len(ports)} ports, {len(copies)} triplicated bits")

    # Refuse a triplet that lost a copy
    merged = [key for key, found in copies.items() if sorted(found) != [0, 1, 2]]
    for prefix, bit in merged[:10]:
        print(f"upset_bench: FAIL {prefix}copy*_reg{bit} has copies {sorted(copies[(prefix, bit)])}")
    if merged:
        print(f"upset_bench: FAIL {len(merged)} triplicated bits without three flip-flops")
        return 1
    if not copies:
        print(f"upset_bench: FAIL {args.unit} has no triplicated register")
        return 1

    flops = []
    for (prefix, bit), found in sorted(copies.items()):
        for copy, name in sorted(found.items()):
            flops.append((f"{prefix}copy{copy}_reg{bit}", name))
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"{args.unit}_routed.v").write_text(renamed)
    (args.out / f"tb_upset_{args.unit}.sv").write_text(
        write_bench(args.unit, ports, flops, args.cycles, args.every, args.seed))
    print(f"upset_bench: wrote {args.out}/tb_upset_{args.unit}.sv")
    return 0


if __name__ == "__main__":
    sys.exit(main())
