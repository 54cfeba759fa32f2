#!/usr/bin/env python3
"""Writes and runs the reset check of one block netlist in Icarus."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Data bits of outputs, by top module: the lowest bits of a port that may stay
# unknown after reset, and why, or None for a port that is data throughout. The
# rest of every output is control.
DATA_OUTPUTS = {
    "aln_ltx": {
        # rescue_cell, the last field of the struct, is read from the ring
        # RAM, whose words are not reset, and is qualified by rescue_valid
        "lmgr_o": 2048,
    },
    "aln_csr_lane": {
        # The mirror RAM's read word, which is not reset, used by aln_csr
        # only in the cycle after its own registered read request
        "read_row_o": None,
    },
}

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")


def read_ports(netlist, top):
    ports = []
    inside = False
    for line in open(netlist):
        if re.match(rf"^\s*module\s+{top}\b", line):
            inside = True
        elif inside and re.match(r"^\s*endmodule", line):
            break
        elif inside:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                ports.append((direction, name, width))
    if not ports:
        sys.exit(f"gate_reset: no ports of {top} in {netlist}")
    return ports


def testbench(top, ports, data):
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    lines = ["`timescale 1ns / 1ps", "module tb_gate_reset;", "  reg clk_i = 1'b0;",
             "  reg rst_ni = 1'b0;", "  integer unknown = 0;"]
    lines += [f"  reg [{width - 1}:0] {name} = {width}'bx;" for name, width in inputs]
    lines += [f"  wire [{width - 1}:0] {name};" for name, width in outputs]
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += [f"  {top} dut (\n{connections}\n  );", "", "  always #1 clk_i = ~clk_i;", ""]

    # Reset from X
    # Inputs stay unknown for the first cycles of reset and then go idle, as
    # they would once the neighbouring blocks have been reset too.
    lines += ["  initial begin", "    repeat (2) @(negedge clk_i);"]
    lines += [f"    {name} = '0;" for name, _ in inputs]
    lines += ["    repeat (4) @(negedge clk_i);", "    rst_ni = 1'b1;",
              "    repeat (4) @(negedge clk_i);"]
    for name, width in outputs:
        low = data.get(name, 0)
        if low is None:
            low = width
        elif low >= width:
            sys.exit(f"gate_reset: {name} has no control bits above bit {low}")
        if low:
            bits = f"{name}[{low - 1}:0]"
            lines.append(f'    $display("data    {bits}: %0s", (^{bits} === 1\'bx) ? "unknown" : "known");')
        if low == width:
            continue
        control = f"{name}[{width - 1}:{low}]"
        lines.append(f"    if (^{control} === 1'bx) begin")
        lines.append(f'      $display("control {control}: unknown bits %b", {control});')
        lines.append("      unknown = unknown + 1;")
        lines.append(f'    end else $display("control {control}: known");')
    lines += ['    if (unknown != 0) $display("FAIL %0d control outputs unknown after reset", unknown);',
              '    else $display("PASS every control output known after reset");',
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--cells", required=True, type=Path)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("models", nargs="*", type=Path)
    args = parser.parse_args()

    cells = sorted(args.cells.glob("asap7sc7p5t_*.v"))
    if not cells or not args.netlist.is_file():
        sys.exit(f"gate_reset: missing netlist {args.netlist} or cell models in {args.cells}")
    ports = read_ports(args.netlist, args.top)
    data = DATA_OUTPUTS.get(args.top, {})
    args.work.mkdir(parents=True, exist_ok=True)
    bench = args.work / "tb_gate_reset.v"
    bench.write_text(testbench(args.top, ports, data))

    image = args.work / "tb_gate_reset.vvp"
    subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "tb_gate_reset", str(bench),
                    str(args.netlist), *map(str, args.models), *map(str, cells)], check=True)
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    print(result.stdout, end="")
    passed = any(line.startswith("PASS") for line in result.stdout.splitlines())
    if result.returncode != 0 or not passed:
        sys.exit(f"gate_reset: {args.top} failed")


if __name__ == "__main__":
    main()
