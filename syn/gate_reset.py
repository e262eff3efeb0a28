#!/usr/bin/env python3
"""Runs a unit's gate-level netlist through reset in Icarus from all-X flops
and fails if any control output bit is still unknown afterwards. Data
outputs may stay unknown, because they are qualified by a valid.

Usage: gate_reset.py UNIT NETLIST WORKDIR [CELL_MODEL ...]
"""
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 8
SETTLE_CYCLES = 4

# Handshakes, strobes and counter increments
CONTROL = re.compile(r"(valid|ready|_done|_we|_en|_ack|_pop|_push|_irq|_inc)$")


def ports(netlist, unit):
    """Direction, width and name of each port, from the netlist's declarations."""
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.M)
    if not start:
        raise ValueError(f"{netlist}: module {unit} not found")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", body, re.M):
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        found.append((direction, width, name))
    if not found:
        raise ValueError(f"{netlist}: no port declarations parsed for {unit}")
    return found


def testbench(unit, port_list):
    names = {name for _, _, name in port_list}
    for required in ("i_clk", "i_rst_n"):
        if required not in names:
            raise ValueError(f"{unit} has no {required}")
    lines = ["`timescale 1ns/1ps", "module gate_reset_tb;", "  reg i_clk = 0;", "  reg i_rst_n = 0;"]
    for direction, width, name in port_list:
        if name in ("i_clk", "i_rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = " = 0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines.append("  integer unknown = 0;")
    lines.append("  integer data_unknown = 0;")
    lines.append(f"  {unit} dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in port_list))
    lines.append("  );")
    lines.append("  always #1 i_clk = ~i_clk;")
    lines.append("  integer start = 0;")
    lines.append("  initial begin")
    lines.append("    #0.5;")
    for direction, width, name in port_list:
        if direction == "output":
            lines.append(f"    if ($isunknown({name})) start = start + 1;")
    lines.append('    $display("outputs unknown before reset: %0d", start);')
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge i_clk);")
    lines.append("    #0.5 i_rst_n = 1;")
    lines.append(f"    repeat ({SETTLE_CYCLES}) @(posedge i_clk);")
    lines.append("    #0.5;")
    control = [name for direction, _, name in port_list if direction == "output" and CONTROL.search(name)]
    data = [name for direction, _, name in port_list if direction == "output" and not CONTROL.search(name)]
    for name in control:
        lines.append(f"    if ($isunknown({name})) begin")
        lines.append(f'      $display("UNKNOWN control {name} %b", {name});')
        lines.append("      unknown = unknown + 1;")
        lines.append("    end")
    for name in data:
        lines.append(f"    if ($isunknown({name})) begin")
        lines.append(f'      $display("unknown data {name}");')
        lines.append("      data_unknown = data_unknown + 1;")
        lines.append("    end")
    lines.append(f'    $display("control outputs unknown after reset: %0d of {len(control)}", unknown);')
    lines.append(f'    $display("data outputs unknown after reset: %0d of {len(data)}", data_unknown);')
    lines.append('    if (unknown == 0 && start > 0) $display("RESET PASSED"); else $display("RESET FAILED");')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    unit, netlist, work = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    models = sys.argv[4:]
    work.mkdir(parents=True, exist_ok=True)
    bench = work / "gate_reset_tb.v"
    bench.write_text(testbench(unit, ports(netlist, unit)))
    binary = work / "gate_reset.vvp"
    subprocess.run(["iverilog", "-g2012", "-o", str(binary), str(bench), str(netlist), *models], check=True)
    run = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True, check=True)
    print(run.stdout, end="")
    if "RESET PASSED" not in run.stdout:
        sys.exit(1)


if __name__ == "__main__":
    main()
