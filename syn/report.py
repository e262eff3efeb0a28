#!/usr/bin/env python3
"""Collects per-unit synthesis, placement and timing results into syn/results.md."""
import re
import sys
from pathlib import Path

PERIOD_PS = 2083
PATHS_PER_UNIT = 5
TILE_BITS = {"fakeregfile_128x64": 128 * 64, "fakeregfile_64x64": 64 * 64, "fakeregfile_32x46": 32 * 46}
PIN_LINE = re.compile(r"^\s+(\d+)\s+-?[\d.]+\s+-?[\d.]+ [\^v] (\S+) \((\S+)\)", re.M)


def read_stat(path):
    text = path.read_text()
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for module '\\?\S+':\s+([\d.]+)", text)
    macros = {}
    for found in re.finditer(r"^\s*(\d+)\s+\S+\s+(fakeregfile_\w+)\s*$", text, re.M):
        macros[found.group(2)] = int(found.group(1))
    if cells is None or area is None:
        raise ValueError(f"{path.name}: cell count or area not found")
    return int(cells.group(1)), float(area.group(1)), macros


def read_rams(path):
    """Bits stored in arrays over 4,096 bits, how many of them sit in flops, tiles, and arrays under half full."""
    stored = 0
    in_flops = 0
    tiles = 0
    sparse = []
    for line in path.read_text().splitlines():
        found = re.match(r"^ram (\S+) (\d+) x (\d+) bits, (\d+) tiles of (\d+) x (\d+)(.*)$", line)
        if not found:
            raise ValueError(f"{path.name}: unparsed line: {line}")
        bits = int(found.group(2)) * int(found.group(3))
        stored += bits
        if found.group(7).endswith("flops"):
            in_flops += bits
            continue
        count = int(found.group(4))
        tiles += count
        fill = bits / (count * int(found.group(5)) * int(found.group(6)))
        if fill < 0.5:
            sparse.append(f"{found.group(1)} ({fill:.2f})")
    return stored, in_flops, tiles, sparse


def read_timing(path):
    """Worst slack, and each reported path with its cells, buffers and largest fanout."""
    text = path.read_text()
    worst = re.search(r"^worst slack max (\S+)", text, re.M)
    if not worst:
        raise ValueError(f"{path.name}: worst slack not found")
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block).group(1)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not slack:
            raise ValueError(f"{path.name}: unparsed path from {start}")
        arrival = block.split("data arrival time")[0]
        pins = [pin for pin in PIN_LINE.findall(arrival) if pin[2] != "in"]
        buffers = sum(1 for _, _, cell in pins if re.match(r"(BUF|INV|HB)", cell))
        fanout = max((int(count) for count, _, _ in pins), default=0)
        paths.append((float(slack.group(1)), len(pins), buffers, fanout, start, end))
    paths.sort()
    return float(worst.group(1)), paths


def read_previous(path):
    """Rows and sections of the committed results, by unit, for units not run again."""
    rows, sections = {}, {}
    if not path.exists():
        return rows, sections
    text = path.read_text()
    for line in text.splitlines():
        found = re.match(r"^\| (bmj_\w+) \|", line)
        if found:
            rows.setdefault(found.group(1), []).append(line)
    for found in re.finditer(r"\n## (bmj_\w+), .*?(?=\n## |\Z)", text, re.S):
        sections.setdefault(found.group(1), []).append(found.group(0).rstrip("\n"))
    return rows, sections


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    committed = Path(__file__).resolve().parent / "results.md"
    previous_rows, previous_sections = read_previous(committed)
    summary = []
    details = []
    failed = []
    revisions = set()
    totals = {"macros": 0, "area": 0.0, "units": [], "reduced": [], "synthesized": []}
    for unit in units:
        # A unit with no run here keeps its committed row and section
        if not (out / unit).exists() and not (out / f"{unit}.reduced").exists() and unit in previous_rows:
            for row in previous_rows[unit]:
                summary.append(row)
                cells = [cell.strip() for cell in row.split("|")[1:-1]]
                revisions.add(cells[2])
                if unit not in totals["units"] and cells[5]:
                    totals["units"].append(unit)
                    if cells[1] != "full":
                        totals["reduced"].append(unit)
                    totals["macros"] += int(cells[5].replace(",", ""))
                    totals["area"] += float(cells[7].replace(",", ""))
                slacks = (cells[8], cells[11])
                if cells[3] != "done" or any(not slack or slack.startswith("not") or float(slack) < 0 for slack in slacks):
                    failed.append(unit)
            details.extend(previous_sections.get(unit, []))
            continue
        runs = [out / unit]
        if (out / f"{unit}.reduced").exists():
            runs.append(out / f"{unit}.reduced")
            # A unit sized down from the start has no full-size row
            if not (out / unit).exists():
                runs = runs[1:]
        for work in runs:
            status = "not run"
            if (work / "status").exists():
                status = (work / "status").read_text().strip()
            elif (work / "revision").exists():
                status = "not finished"
            params = (work / "params").read_text().strip() if (work / "params").exists() else ""
            revision = (work / "revision").read_text().strip() if (work / "revision").exists() else "?"
            size = f"reduced ({params})" if params else "full"
            if (work / "note").exists():
                size += ", " + (work / "note").read_text().strip()

            # Synthesis figures stand whenever synthesis and its timing finished
            try:
                cells, area, macros = read_stat(work / "reports/asap7" / unit / "base/synth_stat.txt")
                stored, in_flops, tiles, sparse = read_rams(work / "rams.txt")
                early, early_paths = read_timing(work / "timing.rpt")
            except (ValueError, OSError) as error:
                verdict = status if status in ("not run", "not finished") else f"failed: {status}, {error}"
                summary.append(f"| {unit} | {size} | {revision} | {verdict} |" + " |" * 10)
                failed.append(unit)
                continue
            late = None
            paths = []
            if status == "done":
                try:
                    late, paths = read_timing(work / "timing_placed.rpt")
                except (ValueError, OSError) as error:
                    status = f"failed: {error}"
            elif status == "not finished":
                status = "placement not finished"

            revisions.add(revision)
            if work.name == unit or unit not in totals["units"]:
                if work.name != unit:
                    totals["reduced"].append(unit)
                if late is None:
                    totals["synthesized"].append(unit)
                totals["units"].append(unit)
                totals["macros"] += sum(macros.values())
                totals["area"] += area
            macro_bits = sum(TILE_BITS[name] * count for name, count in macros.items())
            fill = f"{stored - in_flops:,} / {macro_bits:,}"
            if in_flops:
                fill += f" (+{in_flops:,} in flops)"
            if tiles != sum(macros.values()):
                fill += f", {tiles:,} tiles listed"
            if sparse:
                fill += ", under half full: " + ", ".join(sparse)
            _, early_depth, early_buffers, early_fanout, _, _ = early_paths[0]
            row = (f"| {unit} | {size} | {revision} | {status} | {cells:,} | {sum(macros.values()):,} | {fill} | "
                   f"{area:,.0f} | {early:.1f} | {early_depth} ({early_buffers}) | {early_fanout} |")
            if late is None:
                row += " not placed | | |"
                failed.append(unit)
            else:
                _, depth, buffers, fanout, _, _ = paths[0]
                row += f" {late:.1f} | {depth} ({buffers}) | {fanout} |"
                if late < 0:
                    failed.append(unit)
            if early < 0 and unit not in failed:
                failed.append(unit)
            summary.append(row)
            macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
            details.append(f"\n## {unit}, {size}\n\nMacros: {macro_text}.\n")
            details.append("| Timing | Slack (ps) | Cells (buffers) | Largest fanout | Startpoint | Endpoint |")
            details.append("|---|---|---|---|---|---|")
            for slack, depth, buffers, fanout, start, end in early_paths[:1]:
                details.append(f"| early | {slack:.1f} | {depth} ({buffers}) | {fanout} | {start} | {end} |")
            for slack, depth, buffers, fanout, start, end in paths[:PATHS_PER_UNIT]:
                details.append(f"| buffered | {slack:.1f} | {depth} ({buffers}) | {fanout} | {start} | {end} |")

    missing = [unit for unit in units if unit not in totals["units"]]
    revision_text = ", ".join(sorted(revisions)) or "none"
    block = [
        f"Revisions of the synthesized runs: {revision_text}.",
        "",
        f"Sum of the synthesized unit rows ({len(totals['units'])} of {len(units)} units): "
        f"{totals['macros']:,} macros, {totals['area']:,.0f} square micrometres.",
    ]
    if totals["reduced"]:
        block.append("Reduced runs in the sum: " + ", ".join(totals["reduced"]) + ".")
    if totals["synthesized"]:
        block.append("Synthesized but not placed: " + ", ".join(totals["synthesized"]) + ".")
    if missing:
        block.append("Not in the sum, for want of a synthesized run: " + ", ".join(missing) + ".")
    lines = [
        "# Synthesis and placement results, large build, ASAP7",
        "",
        "Generated by syn/report.py from the outputs of make synth, so edits by",
        "hand are lost on the next run. A unit without a run in the output",
        "folder keeps its row and section from the previous results.",
        "",
        f"Slow corner (SS RVT), {PERIOD_PS} ps clock, with the clock uncertainty,",
        "input drive and output load of syn/constraint.sdc. Early slack is taken",
        "on the synthesized netlist, with no buffering and the reset left out, and",
        "buffered slack, reset included, after floorplan, global placement and the",
        "resizer's repair, with placement parasitics. Cells include the",
        "fakeregfile macros, area is in square micrometres and counts the",
        "macros. Bits are those stored in",
        "arrays over 4,096 bits against the bits of the tiles holding them, and",
        "any tiled array under half full is named. A worst path's cells count",
        "every cell from the launching register, tile or input to the endpoint,",
        "with buffers and inverters in parentheses, and its fanout is the largest",
        "on the path. Revision is the last commit of the RTL or of a file that",
        "sets the results. A unit run with SYNTH_PLACE=0 has synthesis figures",
        "only. Each unit's section gives the worst path before placement and the",
        "five worst after the repair.",
        "",
        "| Unit | Size | Revision | Status | Cells | Macros | Bits / tile bits | Area | Early slack (ps) "
        "| Early path cells | Early path fanout | Buffered slack (ps) | Buffered path cells | Buffered path fanout |",
        "|---|---|---|---|---|---|---|---|---|---|---|---|---|---|",
        *summary,
        "",
        *block,
        *details,
        "",
    ]
    # The committed copy beside this script is replaced on every run
    (out / "report.md").write_text("\n".join(lines))
    committed.write_text("\n".join(lines))
    print("\n".join(lines[:len(lines) - len(details) - 1]))
    if failed:
        print("failing units: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
