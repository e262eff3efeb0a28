#!/usr/bin/env python3
"""Collects the routed figures of make pnr into syn/layout.md."""
import re
import sys
from pathlib import Path

PERIOD_PS = 2083
CORNERS = ("WC", "BC")
SLACK = r"(-?[\d.]+) (\S+)"
FIGURES = {
    "parasitics": r"(extracted)",
    "nets": r"(\d+)",
    "unrouted": r"(\d+)",
    "cells": r"(\d+)",
    "macros": r"(\d+)",
    "area": r"(\d+)",
    "input": SLACK,
    "output": SLACK,
}
for corner in CORNERS:
    FIGURES[f"setup {corner}"] = SLACK
    FIGURES[f"hold {corner}"] = SLACK


def read_layout(path):
    """Every line of the corner report, each exactly once."""
    figures = {}
    for line in path.read_text().splitlines():
        for key, pattern in FIGURES.items():
            found = re.fullmatch(key + " " + pattern, line)
            if found:
                break
        else:
            raise ValueError(f"{path}: unparsed line: {line}")
        if key in figures:
            raise ValueError(f"{path}: {key} given twice")
        figures[key] = found.groups()
    missing = [key for key in FIGURES if key not in figures]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return figures


def read_drc(report, log):
    """Violations left by the detailed router, one entry per violation, which
    must agree with the count of its last iteration."""
    text = report.read_text()
    count = len(re.findall(r"^violation type:", text, re.M))
    if text.strip() and count == 0:
        raise ValueError(f"{report}: no violation entry parsed")
    counts = re.findall(r"Number of violations = (\d+)\.", log.read_text())
    if not counts:
        raise ValueError(f"{log}: no violation count")
    if int(counts[-1]) != count:
        raise ValueError(f"{report}: {count} entries against {counts[-1]} in {log.name}")
    return count


def read_hold_buffers(logs):
    """Hold buffers inserted by the repairs after clock tree synthesis and
    after global routing."""
    total = 0
    for name in ("4_1_cts.log", "5_1_grt.log"):
        text = (logs / name).read_text()
        inserted = re.findall(r"Inserted (\d+) hold buffers", text)
        if inserted:
            total += sum(int(count) for count in inserted)
        elif "No hold violations found" not in text:
            raise ValueError(f"{logs / name}: no hold repair result")
    return total


def unit_row(out, unit):
    runs = [run for run in (out / unit, out / f"{unit}.reduced") if (run / "status").exists()]
    if not runs:
        return None, f"| {unit} | | | not run | | | | | | | | | | | | |"
    run = max(runs, key=lambda path: (path / "status").stat().st_mtime)
    status = (run / "status").read_text().strip()
    revision = (run / "revision").read_text().strip()
    params = (run / "params").read_text().strip()
    size = "full" if not params else params
    minutes = (run / "minutes").read_text().strip()
    note = ""
    if (run / "note").exists():
        note = f", {(run / 'note').read_text().strip()}"
    if status not in ("done", "routed, reset check failed"):
        return False, f"| {unit} | {size} | {revision} | {status} after {minutes} min | | | | | | | | | | | | |"
    figures = read_layout(run / "layout.rpt")
    drc = read_drc(run / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt",
                   run / "logs" / "asap7" / unit / "base" / "5_2_route.log")
    reset_log = (run / "gate_reset.log").read_text()
    reset = re.search(r"^control outputs unknown after reset: (\d+) of (\d+)$", reset_log, re.M)
    data = re.search(r"^data outputs unknown after reset: (\d+) of (\d+)$", reset_log, re.M)
    verdict = re.search(r"^RESET (PASSED|FAILED)$", reset_log, re.M)
    if not reset or not data or not verdict:
        raise ValueError(f"{run / 'gate_reset.log'}: no reset result")
    reset_met = status == "done" and verdict.group(1) == "PASSED" and reset.group(1) == "0"
    hold_buffers = read_hold_buffers(run / "logs" / "asap7" / unit / "base")
    nets = int(figures["nets"][0])
    routed = nets - int(figures["unrouted"][0])
    slacks = [float(figures[f"{kind} {corner}"][0]) for kind in ("setup", "hold") for corner in CORNERS]
    met = routed == nets and drc == 0 and min(slacks) >= 0 and reset_met
    cells = [f"{float(value):+.1f}" for value in slacks]
    return met, (
        f"| {unit} | {size} | {revision} | {'met' if met else 'not met'} in {minutes} min{note} "
        f"| {routed:,} / {nets:,} | {drc} | {' | '.join(cells)} "
        f"| {0.8 * PERIOD_PS - float(figures['output'][0]):.0f} "
        f"| {int(figures['cells'][0]):,} | {hold_buffers:,} | {figures['macros'][0]} | {int(figures['area'][0]):,} "
        f"| {reset.group(1)} of {reset.group(2)} (data {data.group(1)} of {data.group(2)}) |"
    )


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    failed = 0
    for unit in units:
        try:
            met, row = unit_row(out, unit)
        except (OSError, ValueError) as error:
            print(f"FAIL {unit}: {error}")
            rows.append(f"| {unit} | | | reports not read | | | | | | | | | | | | |")
            failed += 1
            continue
        rows.append(row)
        if met is not True:
            failed += 1
    text = [
        "# Layout results, ASAP7",
        "",
        "Generated by syn/pnr_report.py from the outputs of make pnr, so edits by",
        "hand are lost on the next run.",
        "",
        "Each unit is laid out alone by the stock ORFS flow to the routed and",
        "filled chip, and timed by syn/pnr_sta.tcl on the extracted parasitics",
        "at the slow (WC, SS) and fast (BC, FF) corners with propagated clocks",
        f"and a {PERIOD_PS} ps clock. Slack is in ps, area in square micrometres",
        "with the macros and without fill, taps and end caps. The output arrival",
        "is that of the latest output at the slow corner, which the unit reading",
        f"it assumes by {0.2 * PERIOD_PS:.0f} ps. Revision is the last commit of",
        "the RTL or of a file that sets the results. Hold buffers are those the",
        "repairs after clock tree synthesis and global routing inserted. The routed netlist is also",
        "taken through reset in Icarus by syn/gate_reset.py, from all flops at X",
        "and every input at 0, and the last column counts the control outputs",
        "(valids, readies, strobes and counter increments) still unknown",
        "afterwards, with the data outputs, which a valid qualifies, in",
        "parentheses. A unit is met only when every net is routed, the router",
        "leaves no violation, no slack is negative and no control output is",
        "unknown after reset.",
        "",
        "| Unit | Size | Revision | Status | Routed nets | Router DRC | Setup WC | Setup BC "
        "| Hold WC | Hold BC | Output arrival (ps) | Cells | Hold buffers | Macros | Area "
        "| Control outputs unknown after reset |",
        "|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|",
    ] + rows
    Path(__file__).with_name("layout.md").write_text("\n".join(text) + "\n")
    print("\n".join(rows))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
