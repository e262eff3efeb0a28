#!/usr/bin/env python3
"""Draws mutant lines from the RTL units into dv/mutants/mutants.tsv."""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "status", "reason"]
UNITS = ["lookup", "timer", "rx_tcp", "cc", "tx_compute", "ctx", "conn", "rx_parse",
         "tx_sched", "tx_build", "dma", "rx_place", "host", "exc", "stats"]

# Fault operators, in the order they are listed in the table header.
# The lookarounds keep each one to a single token, so a relational < is never
# part of <= or <<, and + 1 or - 1 is always a binary operation.
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("<", r"(?<![<\-=])<(?![<=])", "<="),
    (">", r"(?<![>\-=|])>(?![>=])", ">="),
    (">=", r"(?<![>])>=", ">"),
    ("+ 1", r"[\w)\]}]\s*(?P<op>\+)(?=\s*1(?:'[bdh]1)?(?![\w']))", "-"),
    ("- 1", r"[\w)\]}]\s*(?P<op>-)(?=\s*1(?:'[bdh]1)?(?![\w']))", "+"),
    ("1'b1", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("1'b0", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("~", r"(?<![\^])~(?![\^&|])", ""),
    ("!", r"!(?!=)", ""),
    ("|", r"(?<![|])\|(?![|=\->])", "&"),
    ("&", r"(?<![&])&(?![&=])", "|"),
]

DECL = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(\w+(?:::\w+)?)\s+(?:signed\s+)?"
    r"((?:\[[^\]]*\]\s*)*)([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*)\s*(?:[,;=)]|$)")
ASSIGN = re.compile(
    r"^\s*(?:[\w']+\s*:\s*)?(?:assign\s+)?([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*)\s*(<=|=)(?!=)")
HEADER = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:unique0?\s+|priority\s+)?(?:if|case[zx]?)\s*\(")
RESET = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)")
SKIP = re.compile(r"\$\w+|\"|\b(?:assert|assume|cover|property|localparam|parameter|typedef|"
                  r"genvar|for|import|module|input|output|inout)\b")


def rtl_files():
    files = []
    with open(os.path.join(ROOT, "rtl", "bmj_files.f")) as listing:
        for entry in listing:
            path = entry.strip()
            if not re.fullmatch(r"rtl/\w+/bmj_\w+\.sv", path):
                continue
            if path == "rtl/common/bmj_pkg.sv" or path.startswith("rtl/top/"):
                continue
            files.append(path)
    return files


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = os.path.basename(path)[len("bmj_"):-len(".sv")]
    matches = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    if not matches:
        sys.exit(f"draw: no unit for {path}")
    return max(matches, key=len)


def read_flist(path):
    files = set()
    with open(os.path.join(ROOT, path)) as flist:
        for entry in flist:
            words = entry.split()
            if len(words) == 2 and words[0] == "-f":
                files |= read_flist(words[1])
            elif words and not words[0].startswith("-"):
                files.add(words[0])
    return files


def unit_tests():
    """Every test line as (directory, name, files), in listing order."""
    tests = []
    base = os.path.join(ROOT, "dv", "unit")
    for directory in sorted(os.listdir(base)):
        listing = os.path.join(base, directory, "tests.txt")
        if not os.path.exists(listing):
            continue
        with open(listing) as lines:
            for line in lines:
                words = line.split()
                if not words or words[0].startswith("#"):
                    continue
                tests.append((directory, words[0], read_flist(words[2])))
    return tests


def test_for(path, unit, tests):
    own = [name for directory, name, files in tests if directory == unit and path in files]
    if own:
        return own[0], unit
    other = [(name, directory) for directory, name, files in tests if path in files]
    if other:
        return other[0]
    return "-", "-"


def declarations(lines):
    widths = {}
    keywords = {"assign", "return", "begin", "end", "else", "if", "case", "module"}
    for line in lines:
        code = line.split("//")[0]
        match = DECL.match(code)
        if not match or match.group(1) in keywords or match.group(3) in keywords:
            continue
        kind, packed, name, unpacked = match.groups()
        kind = kind.split("::")[-1]
        widths[name] = (kind, packed.count("["), unpacked.count("["))
        rest = code[match.end() - 1:]
        for more in re.finditer(r",\s*([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*)(?=[,;])", rest):
            widths[more.group(1)] = (kind, packed.count("["), more.group(2).count("["))
    return widths


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def typedefs():
    """Struct fields, enums and plain vector types declared anywhere under rtl/."""
    structs, enums, vectors = {}, set(), {}
    for directory, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for name in names:
            if not name.endswith(".sv"):
                continue
            with open(os.path.join(directory, name)) as source:
                text = re.sub(r"//[^\n]*|/\*.*?\*/", "", source.read(), flags=re.S)
            for body, type_name in re.findall(
                    r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
                fields = {}
                for statement in body.split(";"):
                    match = re.match(r"\s*(\w+(?:::\w+)?)\s*(?:signed\s+)?((?:\[[^\]]*\]\s*)*)"
                                     r"(.*)", statement, re.S)
                    if not match:
                        continue
                    kind, packed, names_text = match.groups()
                    for field in re.findall(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)", names_text):
                        fields[field[0]] = (kind.split("::")[-1], packed.count("["),
                                            field[1].count("["))
                structs[type_name] = fields
            enums |= set(re.findall(r"typedef\s+enum\b[^{;]*\{[^}]*\}\s*(\w+)\s*;", text))
            for packed, type_name in re.findall(
                    r"typedef\s+(?:logic|bit)\s*(?:signed\s+)?((?:\[[^\]]*\]\s*)*)(\w+)\s*;", text):
                vectors[type_name] = packed.count("[")
    return structs, enums, vectors


TYPES = None


def one_bit(declared, parts):
    """True or False for a resolved target, None when it cannot be resolved."""
    structs, enums, vectors = TYPES
    kind, packed, unpacked = declared
    for part in parts:
        if part.startswith("["):
            if ":" in part:
                return False
            if unpacked:
                unpacked -= 1
            elif packed:
                packed -= 1
            else:
                return None
        else:
            if unpacked or packed or kind not in structs or part not in structs[kind]:
                return None
            kind, packed, unpacked = structs[kind][part]
    if unpacked:
        return None
    if kind in enums:
        return packed == 0 or None
    if kind in ("logic", "wire", "reg", "bit"):
        return packed == 0
    if kind in vectors:
        return packed == 0 and vectors[kind] == 0
    if kind in structs:
        return False
    return None


def classify(target, widths, header):
    """control or datapath, None when the target cannot be resolved."""
    if header:
        return "control"
    base = re.match(r"\w+", target).group(0)
    if base not in widths:
        return None
    parts = re.findall(r"\[[^\]]*\]|\.\w+", target[len(base):])
    parts = [part.lstrip(".") for part in parts]
    names = [base] + [part for part in parts if not part.startswith("[")]
    if any("state" in name for name in names):
        return "control"
    result = one_bit(widths[base], parts)
    if result is None:
        return None
    return "control" if result else "datapath"


def candidates(path):
    global TYPES
    if TYPES is None:
        TYPES = typedefs()
    with open(os.path.join(ROOT, path)) as source:
        lines = source.read().split("\n")
    widths = declarations(lines)
    found = []
    block_comment = False
    excluded = 0
    procedural = False
    depth = 0
    for number, line in enumerate(lines, 1):
        code = line
        if block_comment:
            if "*/" not in code:
                continue
            cut = code.index("*/") + 2
            code = " " * cut + code[cut:]
            block_comment = False
        code = re.sub(r"/\*.*?\*/", lambda found: " " * len(found.group(0)), code)
        if "/*" in code:
            code = code.split("/*")[0]
            block_comment = True
        code = code.split("//")[0]
        stripped = code.strip()

        # Assertion regions
        if stripped.startswith("`ifndef SYNTHESIS"):
            excluded += 1
            continue
        if excluded:
            if stripped.startswith("`if"):
                excluded += 1
            elif stripped.startswith("`endif"):
                excluded -= 1
            continue

        # Procedural context
        starts = re.search(r"\b(always_ff|always_comb|always_latch|always|function|task)\b", code)
        if starts and not procedural:
            procedural = True
            depth = 0
        if procedural:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if re.search(r"\b(endfunction|endtask)\b", code) or (depth <= 0 and not starts):
                procedural = False
                continue
        if starts or not stripped or SKIP.search(code) or "\t" in line:
            continue

        # Statement start and the text the fault may touch
        header = bool(HEADER.match(code)) and procedural
        if header and RESET.search(code):
            continue
        target = None
        begin = 0
        if header:
            begin = code.index("(")
        elif stripped.startswith("return ") and procedural:
            target, begin = "return", code.index("return") + 6
        else:
            match = ASSIGN.match(code)
            if not match or (match.group(2) == "<=" and not procedural):
                continue
            if not procedural and not stripped.startswith("assign "):
                continue
            target, begin = match.group(1), match.end()
        if target == "return":
            kind = "datapath"
        else:
            kind = classify(target or "", widths, header)
        if kind is None:
            continue

        sites = []
        for name, pattern, replacement in OPERATORS:
            for hit in re.finditer(pattern, code):
                span = hit.span("op") if "op" in hit.groupdict() else hit.span()
                if span[0] < begin or bracket_depth(code, span[0]) > 0:
                    continue
                sites.append((name, span[0], span[1], replacement))
        if sites:
            found.append((path, number, kind, line, sites))
    return found


def random_source(seed, label, size=1 << 16):
    data = bytearray()
    counter = 0
    while len(data) < size:
        data += hashlib.sha256(f"{seed}/{label}/{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(data)
    handle.close()
    return handle.name


def shuf(items, count, seed, label):
    source = random_source(seed, label)
    try:
        picked = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="".join(f"{item}\n" for item in items), capture_output=True, text=True,
            check=True).stdout.split("\n")
    finally:
        os.unlink(source)
    return [item for item in picked if item]


def read_table():
    if not os.path.exists(TABLE):
        return [], []
    header, rows = [], []
    with open(TABLE) as table:
        for line in table:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as table:
        for line in header:
            table.write(line + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")


HEADER_TEXT = """\
# Mutants: deliberate test bugs. Each row is a one-line RTL fault that run.sh
# applies to a copy of rtl/ under build/mutants. The product RTL is never changed.
#
# A line is control when it is an if or case condition inside always_ff,
# always_comb or a function, or when it assigns a one-bit signal, an enum-typed
# signal or a signal whose name contains "state". Every other mutable
# assignment (a wider signal, a struct field or a function result) is datapath.
# Declarations, reset conditions, assertions under SYNTHESIS guards, for
# headers, system tasks and index expressions are never drawn.
#
# Operators: == to !=, != to ==, && to ||, || to &&, < to <=, > to >=, >= to >,
# + 1 to - 1, - 1 to + 1, 1'b1 to 1'b0, 1'b0 to 1'b1, ~ removed, ! removed,
# | to &, & to |.
#
# Status is pending until the unit of the named test passes its own tests, then
# active. A surviving mutant shown equivalent becomes equivalent, and at most
# two may be waived. Both need a reason. A row is removed only when its mutant
# does not build or its line is gone (draw.py --prune). New draws append rows
# with a new seed."""


def draw(count, seed, ready):
    header, rows = read_table()
    if rows and any(line.startswith(f"# Draw seed {seed} ") for line in header):
        sys.exit(f"draw: seed {seed} was already drawn")
    if not header:
        header = HEADER_TEXT.split("\n")
    taken = {(row["file"], row["line"]) for row in rows}
    tests = unit_tests()

    pool = {"control": [], "datapath": []}
    sites = {}
    for path in rtl_files():
        for file, number, kind, line, found in candidates(path):
            if (file, str(number)) in taken:
                continue
            key = f"{file}:{number}"
            pool[kind].append(key)
            sites[key] = (kind, line, found)

    picked = []
    for kind in ("control", "datapath"):
        share = count // 2 if kind == "control" else count - count // 2
        if len(pool[kind]) < share:
            sys.exit(f"draw: only {len(pool[kind])} {kind} lines left")
        picked += shuf(sorted(pool[kind]), share, seed, kind)

    start = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for offset, key in enumerate(picked):
        ident = f"M{start + offset:02d}"
        file, number = key.split(":")
        kind, line, found = sites[key]
        labels = [f"{index}" for index in range(len(found))]
        choice = int(shuf(labels, 1, seed, ident)[0])
        name, begin, end, replacement = found[choice]
        code = line.strip()
        new = (line[:begin] + replacement + line[end:]).strip()
        unit = unit_of(file)
        test, test_unit = test_for(file, unit, tests)
        status = "active" if test_unit in ready else "pending"
        rows.append({"id": ident, "file": file, "line": number, "unit": unit, "class": kind,
                     "old": code, "new": new, "test": test, "status": status, "reason": "-"})

    header.append(f"# Draw seed {seed} rows M{start:02d}-M{start + count - 1:02d}")
    write_table(header, rows)
    print(f"drew {count} rows from {len(pool['control'])} control and "
          f"{len(pool['datapath'])} datapath lines")


def activate(unit):
    header, rows = read_table()
    tests = unit_tests()
    changed = 0
    for row in rows:
        if row["unit"] != unit or row["status"] != "pending":
            continue
        if row["test"] == "-":
            row["test"], _ = test_for(row["file"], unit, tests)
            if row["test"] == "-":
                sys.exit(f"activate: {row['id']} has no test listing {row['file']}")
        row["status"] = "active"
        changed += 1
    write_table(header, rows)
    print(f"{changed} rows of {unit} now active")


def prune(results):
    """Removes rows that run.sh found without a build or without their line."""
    header, rows = read_table()
    verdicts = {}
    with open(results) as lines:
        for line in lines:
            words = line.split()
            if len(words) >= 2:
                verdicts[words[0]] = words[1]
    kept = []
    for row in rows:
        verdict = verdicts.get(row["id"])
        if verdict == "line-gone":
            with open(os.path.join(ROOT, row["file"])) as source:
                lines = source.read().split("\n")
            number = int(row["line"])
            if number <= len(lines) and lines[number - 1].strip() == row["old"]:
                kept.append(row)
                continue
        if verdict in ("line-gone", "no-build"):
            header.append(f"# Removed {row['id']} ({row['unit']}), {verdict}")
            print(f"removed {row['id']} {verdict}")
            continue
        kept.append(row)
    write_table(header, kept)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="bemidji-1")
    parser.add_argument("--ready", default="", help="comma list of test directories that pass")
    parser.add_argument("--activate", metavar="UNIT")
    parser.add_argument("--list", action="store_true", help="print the candidate pool")
    parser.add_argument("--prune", metavar="RESULTS", help="results.txt of a run.sh run")
    args = parser.parse_args()
    if args.prune:
        prune(args.prune)
        return
    if args.list:
        for path in rtl_files():
            for file, number, kind, line, found in candidates(path):
                ops = ",".join(name for name, _, _, _ in found)
                print(f"{kind}\t{file}:{number}\t{ops}\t{line.strip()}")
        return
    if args.activate:
        activate(args.activate)
        return
    if os.path.exists(TABLE) and args.seed == "bemidji-1":
        sys.exit("draw: table exists, so give a new --seed to add rows")
    draw(args.count, args.seed, set(filter(None, args.ready.split(","))))


if __name__ == "__main__":
    main()
