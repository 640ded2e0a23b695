#!/usr/bin/env python3
# =============================================================================
# xstart_unit.py
# Reset-from-X bench for one unit netlist
# =============================================================================
"""Writes an Icarus Verilog bench for one unit netlist. The bench holds reset
for the given cycles and then checks, in every cycle from the first reset edge
on, that each control output (a name holding valid, ready, credit, busy, done,
irq or err, or a name o_<word>_req or o_<word>_ack) is 0 or 1. Inputs are idle: every input whose name
ends in ready is 1 and every other input is 0. Nothing in the bench or the
netlist starts with a value."""

import argparse
import pathlib
import re
import sys

CONTROL = re.compile(r"valid|ready|credit|busy|done|irq|err|^o_\w+_(req|ack)$")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", re.M)


def ports(netlist, top):
    text = pathlib.Path(netlist).read_text()
    start = re.search(rf"^module {re.escape(top)}\b", text, re.M)
    if not start:
        sys.exit(f"no module {top} in {netlist}")
    end = text.index("\nendmodule", start.start())
    found = []
    for kind, msb, lsb, name in PORT.findall(text[start.start():end]):
        width = int(msb) - int(lsb) + 1 if msb else 1
        found.append((kind, name, width))
    return found


def bench(top, found, cycles):
    lines = ["module xstart_unit_tb;", "",
             "  reg i_clk;", "  reg i_rst_n;", "  integer reset_cycles;",
             "  integer cycle;", "  integer unknown_count;", "  reg checking;", "",
             "  initial i_clk = 1'b0;", "  always #1 i_clk = ~i_clk;", ""]
    connections = []
    checked = []
    for kind, name, width in found:
        if name in ("i_clk", "i_rst_n"):
            connections.append(f".{name}({name})")
            continue
        if kind == "input":
            value = f"{{{width}{{1'b1}}}}" if name.endswith("ready") else f"{width}'d0"
            lines.append(f"  wire [{width - 1}:0] {name} = {value};")
        else:
            lines.append(f"  wire [{width - 1}:0] {name};")
            if CONTROL.search(name):
                checked.append(name)
        connections.append(f".{name}({name})")
    if not checked:
        sys.exit(f"{top}: no control output found")
    lines += ["", f"  {top} u_unit ("]
    lines += [f"      {c}{',' if i + 1 < len(connections) else ''}" for i, c in enumerate(connections)]
    lines += ["  );", "",
              "  always @(negedge i_clk) begin",
              "    if (checking) begin"]
    for name in checked:
        lines += [f"      if (^{name} === 1'bx) begin",
                  f"        if (unknown_count < 50) $display(\"cycle %0d: {name} is %b\", cycle, {name});",
                  "        unknown_count = unknown_count + 1;",
                  "      end"]
    lines += ["      cycle = cycle + 1;", "    end", "  end", "",
              "  initial begin",
              "    unknown_count = 0;",
              "    cycle = 0;",
              "    checking = 1'b0;",
              "    if (!$value$plusargs(\"reset_cycles=%d\", reset_cycles)) reset_cycles = 1;",
              "    i_rst_n = 1'b0;",
              "    repeat (reset_cycles) @(posedge i_clk);",
              "    i_rst_n <= 1'b1;",
              "    checking = 1'b1;",
              f"    repeat ({cycles}) begin",
              "      @(negedge i_clk);",
              "    end",
              "    @(posedge i_clk);",
              f"    $display(\"checked {len(checked)} control outputs of {top}: {' '.join(checked)}\");",
              "    if (unknown_count == 0) $display(\"TEST PASSED xstart\");",
              "    else $display(\"TEST FAILED xstart: %0d unknown outputs\", unknown_count);",
              "    $finish;",
              "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("out")
    parser.add_argument("--cycles", type=int, default=400)
    opts = parser.parse_args()
    pathlib.Path(opts.out).write_text(bench(opts.top, ports(opts.netlist, opts.top), opts.cycles))
    return 0


if __name__ == "__main__":
    sys.exit(main())
