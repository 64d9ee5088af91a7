#!/usr/bin/env python3
# ============================================================================
# oc_gls_unit_reset.py : reset testbench for one unit netlist
# ============================================================================

import argparse
import re
import sys

# A control output is one whose meaning, the last word of its name before
# the stage suffix, ends in one of these words
CONTROL_WORDS = ("valid", "ready", "ack", "gnt", "grant", "busy", "kill", "pop", "push",
                 "pushed", "rejected", "irq", "hold", "free", "settled", "found", "stall",
                 "done", "ok", "pslverr")

RESET_CYCLES = 16
CHECK_CYCLES = 64


# ---- top module ports ----
def read_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module\s+\\?" + re.escape(top) + r"\s*\(", text, re.M)
    if not start:
        raise SystemExit(f"no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for found in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([\w$]+)\s*;",
                             body, re.M):
        direction, msb, lsb, name = found.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, name, width))
    return ports


# ---- flops with asynchronous reset ----
# Instances of reset flops in the top module and in every module below it,
# as hierarchical paths to their output pin
RESET_FLOP = re.compile(r"DFFASRHQN")
IDENTIFIER = r"(\\\S+|[A-Za-z_][\w$]*)"


def read_modules(text):
    modules = {}
    for found in re.finditer(r"^module\s+" + IDENTIFIER + r"\s*\(", text, re.M):
        end = text.index("endmodule", found.end())
        modules[found.group(1).lstrip("\\")] = text[found.end():end]
    return modules


def reset_flops(modules, top, path=()):
    flops = []
    for found in re.finditer(r"^\s+" + IDENTIFIER + r"\s+" + IDENTIFIER + r"\s*\(", modules[top], re.M):
        cell, instance = found.groups()
        if cell in ("input", "output", "wire", "assign", "reg"):
            continue
        if RESET_FLOP.match(cell):
            flops.append(path + (instance,))
        elif cell.lstrip("\\") in modules:
            flops += reset_flops(modules, cell.lstrip("\\"), path + (instance,))
    return flops


def hierarchical(path):
    return ".".join(name + " " if name.startswith("\\") else name for name in path)


def is_control(name):
    words = name.split("_")
    if len(words) > 1 and re.fullmatch(r"[a-z]\d?", words[-1]):
        words = words[:-1]
    return words[-1].endswith(CONTROL_WORDS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = [name for _, name, _ in ports]
    controls = [name for direction, name, _ in ports if direction == "output" and is_control(name)]

    # A unit whose outputs are all data (a lane or a RAM bank) keeps its
    # control state inside, so every flop with a reset is checked instead.
    flops = []
    if not controls:
        flops = reset_flops(read_modules(open(args.netlist).read()), args.top)

    # The testbench always has a clock and a reset, and a unit without those
    # ports (a combinational part) leaves them unconnected.
    lines = ["`timescale 1ns / 1ps", "", "module oc_gls_unit_reset_tb;", "",
             "  reg clk = 1'b0;", "  reg rst_n;", "  always #1.25 clk = ~clk;", ""]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "wire" if direction == "output" else "reg "
        value = "" if direction == "output" else f" = {width}'d0"
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines += ["", f"  {args.top} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", ""]

    # ---- control outputs after reset ----
    lines += ["  integer errors = 0;", "  initial begin", "    #0.5 rst_n = 1'b0;",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    #0.5 rst_n = 1'b1;",
              f"    for (int cycle = 1; cycle <= {CHECK_CYCLES}; cycle++) begin",
              "      @(negedge clk);"]
    for name in controls:
        lines += [f"      if ((^{name}) === 1'bx) begin",
                  "        errors = errors + 1;",
                  f"        $display(\"cycle %0d: {name} unknown (%b)\", cycle, {name});",
                  "      end"]
    for path in flops:
        pin = "u_dut." + hierarchical(path) + ".QN"
        lines += [f"      if ({pin} === 1'bx) begin",
                  "        errors = errors + 1;",
                  f"        $display(\"cycle %0d: reset flop {hierarchical(path).replace(chr(92), '')} unknown\", cycle);",
                  "      end"]
    lines += ["    end",
              f"    $display(\"control outputs checked: {len(controls)}\");",
              f"    $display(\"reset flops checked: {len(flops)}\");"]
    if not controls and not flops:
        lines.append("    $display(\"NONE: no control output\");")
    else:
        lines += ["    if (errors == 0) $display(\"PASS: every control output known after reset\");",
                  f"    else $display(\"FAIL: %0d unknown control outputs in {CHECK_CYCLES} cycles\", errors);"]
    lines += ["    $finish;", "  end", "", "endmodule", ""]
    open(args.output, "w").write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
