#!/usr/bin/env python3
"""Icarus run of a gate-level netlist from X through reset: every control output must be known."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

CONTROL = r"(valid|ready|last|resp|irq)"
# Outputs held at 0 while rst_n is low (interface specification, Reset)
IN_RESET_ZERO = r"^(s_axil_(aw|w|ar)ready|s_axil_[br]valid|m_axi_(aw|w|ar)valid|irq)$"


def ports(netlist_files, top):
    """Direction, width and name of every port of the top module."""
    for path in netlist_files:
        text = Path(path).read_text()
        found = re.search(rf"^\s*module\s+{re.escape(top)}\s*[(;#]", text, re.M)
        if not found:
            continue
        body = text[found.start():text.index("endmodule", found.start())]
        header = re.search(rf"module\s+{re.escape(top)}\s*\(([^)]*)\)\s*;", body)
        result = []
        for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", body, re.M):
            direction, msb, lsb, names = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb else 1
            for name in names.split(","):
                result.append((direction, width, name.strip()))

        # Every port of the header must have been read, or outputs would go unchecked
        listed = sorted(name.strip() for name in header.group(1).split(",")) if header else None
        if listed != sorted(name for _, _, name in result):
            sys.exit(f"FAIL {top}: port declarations do not match the port list of the module header")
        return result
    sys.exit(f"FAIL module {top} not found in the netlist")


def testbench(top, port_list, pattern, zero_pattern, reset_cycles, check_cycles):
    lines = ["`timescale 1ns / 1ps", "module reset_check_tb;", "  reg clk = 1'b0;",
             f"  reg rst_n = 1'b{0 if reset_cycles else 1};",
             "  always #1.5 clk = ~clk;"]
    connections = []
    checked = []
    for direction, width, name in port_list:
        if name in ("clk", "rst_n"):
            connections.append(f"      .{name}({name})")
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            lines.append(f"  reg {vector}in_{name} = {width}'d0;")
            connections.append(f"      .{name}(in_{name})")
        else:
            lines.append(f"  wire {vector}out_{name};")
            connections.append(f"      .{name}(out_{name})")
            if re.search(pattern, name):
                checked.append(name)
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")

    # Cycle 0 is the last cycle of reset, after its last sampled edge, where
    # the outputs that the specification names must already be 0
    lines += ["  integer cycle;", "  integer unknown = 0;", "  integer wrong = 0;", "  initial begin",
              f"    repeat ({reset_cycles}) @(posedge clk);",
              f"    for (cycle = 0; cycle <= {check_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for name in checked:
        lines.append(f"      if (^out_{name} === 1'bx) begin")
        lines.append(f"        $display(\"X cycle %0d {name} %b\", cycle, out_{name});")
        lines.append("        unknown = unknown + 1;")
        if re.search(zero_pattern, name):
            lines.append(f"      end else if (cycle == 0 && out_{name} !== 0) begin")
            lines.append(f"        $display(\"NONZERO cycle 0 {name} %b\", out_{name});")
            lines.append("        wrong = wrong + 1;")
        lines.append("      end")
    lines += ["      rst_n <= 1'b1;", "    end",
              f"    $display(\"checked {len(checked)} outputs over {check_cycles + 1} cycles, %0d unknown, "
              "%0d not 0 in reset\", unknown, wrong);",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines), checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--models", nargs="+", required=True)
    parser.add_argument("--pattern", default=CONTROL)
    parser.add_argument("--zero-pattern", default=IN_RESET_ZERO)
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--check-cycles", type=int, default=16)
    parser.add_argument("netlist", nargs="+")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    text, checked = testbench(args.top, ports(args.netlist, args.top), args.pattern,
                              args.zero_pattern, args.reset_cycles, args.check_cycles)
    if not checked:
        sys.exit(f"FAIL {args.top}: no output matches {args.pattern}")
    (work / "reset_check_tb.v").write_text(text)

    compiled = subprocess.run(["iverilog", "-g2012", "-o", str(work / "reset_check.vvp"), "-s", "reset_check_tb",
                               str(work / "reset_check_tb.v"), *args.models, *args.netlist],
                              capture_output=True, text=True)
    (work / "iverilog.log").write_text(compiled.stdout + compiled.stderr)
    if compiled.returncode != 0:
        print(compiled.stderr[-3000:])
        sys.exit(f"FAIL {args.top}: iverilog exit {compiled.returncode}, see {work / 'iverilog.log'}")

    run = subprocess.run(["vvp", "-n", str(work / "reset_check.vvp")], capture_output=True, text=True)
    (work / "vvp.log").write_text(run.stdout + run.stderr)
    summary = [line for line in run.stdout.splitlines() if line.startswith("checked ")]
    unknown = [line for line in run.stdout.splitlines() if line.startswith(("X ", "NONZERO "))]
    for line in unknown[:40]:
        print(line)
    if run.returncode != 0 or len(summary) != 1:
        sys.exit(f"FAIL {args.top}: simulation did not finish, see {work / 'vvp.log'}")
    print(f"{args.top}: {summary[0]}")
    if unknown or not summary[0].endswith(" 0 unknown, 0 not 0 in reset"):
        sys.exit(f"FAIL {args.top}: control outputs unknown or not 0 in reset")
    print(f"PASS {args.top}")


if __name__ == "__main__":
    main()
