#!/usr/bin/env python3
"""Collects per-unit synthesis and timing results into one report."""
import re
import sys
from pathlib import Path

PERIOD_PS = 2083
PATHS_PER_UNIT = 5
FANOUT_LIMIT = 32


def read_stat(path):
    text = path.read_text()
    cells = None
    match = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    if match:
        cells = int(match.group(1))
    area = re.search(r"Chip area for module '\\?\S+':\s+([\d.]+)", text)
    macros = {}
    for found in re.finditer(r"^\s*(\d+)\s+\S+\s+(fakeregfile_\w+)\s*$", text, re.M):
        macros[found.group(2)] = int(found.group(1))
    if cells is None or area is None:
        raise ValueError(f"{path}: cell count or area not found")
    return cells, float(area.group(1)), macros


def read_timing(path):
    text = path.read_text()
    worst = re.search(r"^worst slack max (\S+)", text, re.M)
    tns = re.search(r"^tns max (\S+)", text, re.M)
    if not worst or not tns:
        raise ValueError(f"{path}: worst slack or tns not found")
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block).group(1)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        arrival = re.search(r"^\s*(-?[\d.]+)\s+data arrival time", block, re.M)
        if not slack or not arrival:
            raise ValueError(f"{path}: unparsed path from {start}")
        fanouts = [int(found.group(1)) for found in re.finditer(r"^\s+(\d+)\s+-?[\d.]+\s+-?[\d.]+ [\^v] ", block, re.M)]
        paths.append((float(slack.group(1)), float(arrival.group(1)), max(fanouts, default=0), start, end))
    paths.sort()
    return float(worst.group(1)), float(tns.group(1)), paths


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    summary = []
    details = []
    failed = []
    for unit in units:
        work = out / unit
        stat = work / "reports/asap7" / unit / "base/synth_stat.txt"
        timing = work / "timing.rpt"
        status = (work / "status").read_text().strip() if (work / "status").exists() else "not run"
        try:
            if status != "done":
                raise ValueError(status)
            cells, area, macros = read_stat(stat)
            worst, tns, paths = read_timing(timing)
        except (ValueError, OSError) as error:
            summary.append(f"| {unit} | failed: {error} | | | | |")
            failed.append(unit)
            continue
        macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
        summary.append(f"| {unit} | {cells} | {sum(macros.values())} | {area:.0f} | {worst:.1f} | {tns:.1f} |")
        details.append(f"\n## {unit}\n\nMacros: {macro_text}.\n")
        details.append("| Slack (ps) | Arrival (ps) | Largest fanout | Startpoint | Endpoint |")
        details.append("|---|---|---|---|---|")
        for slack, arrival, fanout, start, end in paths[:PATHS_PER_UNIT]:
            details.append(f"| {slack:.1f} | {arrival:.1f} | {fanout} | {start} | {end} |")
        low = [entry for entry in paths if entry[2] <= FANOUT_LIMIT]
        if low:
            slack, arrival, fanout, start, end = low[0]
            details.append(f"\nWorst of the {len(paths)} reported paths with no net over {FANOUT_LIMIT} loads: "
                           f"{slack:.1f} ps, {start} to {end}.")
        else:
            details.append(f"\nEvery one of the {len(paths)} reported paths has a net over {FANOUT_LIMIT} loads.")
        if worst < 0:
            failed.append(unit)

    lines = [
        "# Synthesis results, large build, ASAP7",
        "",
        f"Slow corner (SS RVT), {PERIOD_PS} ps clock, reset excluded, before placement.",
        "Cells include the fakeregfile macros. Area is in square micrometres.",
        "Nets are not buffered before placement, so paths through a net with",
        "hundreds of loads (RAM address and data fanning out to a tile grid) are",
        "dominated by that net. Each unit lists its worst paths with the largest",
        f"fanout on each, and the worst path whose nets all stay at {FANOUT_LIMIT} loads or fewer.",
        "",
        "| Unit | Cells | Macros | Area | Worst slack (ps) | TNS (ps) |",
        "|---|---|---|---|---|---|",
        *summary,
        *details,
        "",
    ]
    (out / "report.md").write_text("\n".join(lines))
    print("\n".join(lines[:len(lines) - len(details) - 1]))
    if failed:
        print("failing units: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
