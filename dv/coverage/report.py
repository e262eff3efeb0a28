#!/usr/bin/env python3
"""Merges the coverage.dat of every test run and reports line, branch and cover point coverage.

Usage: report.py TEST_BUILD_DIR OUT_DIR. Fails when a passing test has no
coverage.dat, a file does not parse, an exclusion matches nothing, or a cover
point of cover_points.txt is missing from the data. A failing test stops at its
$fatal before the simulation writes its data, so it is listed without data. A
unit below the target is reported, not failed.
"""
import collections
import os
import re
import sys

TARGET = 90.0
HERE = os.path.dirname(os.path.abspath(__file__))

# Units by file name prefix, longest first
UNITS = [
    ("bmj_rx_parse", "rx_parse"), ("bmj_rx_place", "rx_place"), ("bmj_rx_tcp", "rx_tcp"),
    ("bmj_lookup", "lookup"), ("bmj_conn", "conn"), ("bmj_cc", "cc"), ("bmj_ctx", "ctx"),
    ("bmj_dma", "dma"), ("bmj_host", "host"), ("bmj_exc", "exc"), ("bmj_stats", "stats"),
    ("bmj_timer", "timer"), ("bmj_tx_build", "tx_build"), ("bmj_tx_compute", "tx_compute"),
    ("bmj_tx_sched", "tx_sched"), ("bmj_tx_gate", "tx_sched"), ("bmj_top", "top"), ("bmj_", "common"),
]
LINE = re.compile(r"^C '(.*)' (\d+)$")


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return os.path.basename(os.path.dirname(path))


def parse(path):
    """Yields (fields, count) for every point of one coverage.dat."""
    with open(path, encoding="utf-8", errors="strict") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage file")
        for number, text in enumerate(handle, 2):
            text = text.rstrip("\n")
            match = LINE.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                raise ValueError(f"{path}:{number}: point without file, line or type")
            yield fields, int(match.group(2))


def load_exclusions():
    """File, first and last line, and reason, from exclude.tsv."""
    rows = []
    with open(os.path.join(HERE, "exclude.tsv"), encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            path, lines, reason = text.rstrip("\n").split("\t")
            first, _, last = lines.partition("-")
            rows.append((path, int(first), int(last or first), reason))
    return rows


def main():
    build, out = sys.argv[1], sys.argv[2]
    os.makedirs(out, exist_ok=True)
    errors = []

    # Every test with a verdict must have left its data
    # The tests of the last run only, so data left from earlier runs stays out
    with open(os.path.join(build, "last_run.txt"), encoding="utf-8") as handle:
        runs = sorted(os.path.join(build, name) for name in handle.read().split())
    if not runs:
        errors.append(f"no test runs under {build}")
    hits = collections.defaultdict(int)
    info = {}
    user = collections.defaultdict(int)
    without = []
    for run in runs:
        path = os.path.join(run, "coverage.dat")
        if not os.path.exists(path):
            verdict = os.path.join(run, "verdict")
            passed = True
            if os.path.exists(verdict):
                with open(verdict, encoding="utf-8") as handle:
                    passed = handle.read().startswith("PASS")
            if passed:
                errors.append(f"{os.path.basename(run)}: passed without coverage.dat")
            else:
                without.append(os.path.basename(run))
            continue
        try:
            for fields, count in parse(path):
                kind = fields["t"]
                if kind in ("line", "branch"):
                    key = (fields["f"], int(fields["l"]), fields.get("S", ""), kind, fields.get("o", ""))
                    hits[key] += count
                    info[key] = fields
                elif kind == "covergroup":
                    # group.point.bin, merged over instances and tests
                    user[fields.get("h", "")] += count
        except (ValueError, UnicodeDecodeError) as error:
            errors.append(str(error))

    # RTL points only, less the listed exclusions
    exclusions = load_exclusions()
    used = set()
    per_unit = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    excluded = []
    for key, count in sorted(hits.items()):
        path, line, span, kind, comment = key
        if not path.startswith("rtl/"):
            continue
        rule = next((r for r in exclusions if r[0] == path and r[1] <= line <= r[2]), None)
        if rule:
            used.add(rule)
            excluded.append(f"{path}:{line} {kind} {comment} ({count} hits): {rule[3]}")
            continue
        unit = unit_of(path)
        figure = per_unit[unit][kind]
        figure[1] += 1
        if count:
            figure[0] += 1
        else:
            missed[unit].append(f"{path}:{span or line} {kind} {comment}")
    for rule in exclusions:
        if rule not in used:
            errors.append(f"exclusion {rule[0]}:{rule[1]}-{rule[2]} matches no point")

    # Cover points named in the test plan
    plan = []
    with open(os.path.join(HERE, "cover_points.txt"), encoding="utf-8") as handle:
        plan = [t.split()[0] for t in handle if t.strip() and not t.startswith("#")]

    report = []
    report.append(f"coverage of {len(runs) - len(without)} test runs, target {TARGET:.0f}% of lines and branches per unit")
    if without:
        report.append("failed tests without data: " + " ".join(without))
    report.append("")
    report.append(f"{'unit':12} {'lines':>16} {'branches':>16}  verdict")
    below = []
    for unit in sorted(per_unit):
        figures = per_unit[unit]
        cells = []
        short = False
        for kind in ("line", "branch"):
            hit, total = figures[kind]
            percent = 100.0 * hit / total if total else 100.0
            short |= percent < TARGET
            cells.append(f"{hit:5d}/{total:5d} {percent:5.1f}%")
        verdict = "below target" if short else "met"
        if short:
            below.append(unit)
        report.append(f"{unit:12} {cells[0]:>16} {cells[1]:>16}  {verdict}")
    report.append("")
    report.append("units below target: " + (" ".join(below) if below else "none"))
    report.append("")
    report.append("cover points (bins hit of bins):")
    bins_missed = []
    for name in plan:
        bins = {point: count for point, count in user.items() if point.startswith(name + ".")}
        if not bins:
            errors.append(f"cover point {name} not in the data")
            report.append(f"  missing  {name}")
            continue
        hit = sum(1 for count in bins.values() if count)
        verdict = "hit" if hit == len(bins) else "not hit"
        report.append(f"  {verdict:8} {name} ({hit}/{len(bins)})")
        bins_missed.extend(point for point, count in sorted(bins.items()) if not count)
    report.append("")
    report.append(f"bins not hit ({len(bins_missed)}):")
    report.extend("    " + point for point in bins_missed)
    report.append("")
    report.append(f"excluded points ({len(excluded)}):")
    report.extend("  " + text for text in excluded)
    for unit in below:
        report.append("")
        report.append(f"uncovered points of {unit} ({len(missed[unit])}):")
        report.extend("  " + text for text in missed[unit])
    if errors:
        report.append("")
        report.append("errors:")
        report.extend("  " + text for text in errors)

    with open(os.path.join(out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(out, "user_points.txt"), "w", encoding="utf-8") as handle:
        for name, count in sorted(user.items()):
            handle.write(f"{count} {name}\n")
    summary = [text for text in report if not text.startswith("    ")]
    cut = next((i for i, text in enumerate(summary) if text.startswith("excluded points")), len(summary))
    print("\n".join(summary[:cut]))
    print(f"full report with exclusions and uncovered points: {os.path.join(out, 'report.txt')}")
    if errors:
        print("errors:\n  " + "\n  ".join(errors))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
