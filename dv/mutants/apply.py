#!/usr/bin/env python3
"""Applies one mutant row to a copied tree: apply.py TREE ID."""
import os
import sys

tree, ident = sys.argv[1], sys.argv[2]
table = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")

row = None
with open(table) as rows:
    for entry in rows:
        fields = entry.rstrip("\n").split("\t")
        if fields[0] == ident:
            row = fields
if row is None:
    sys.exit(f"apply: no row {ident}")
path, number, old, new = row[1], int(row[2]), row[5], row[6]

# Exit 3 means the line no longer reads as the table says
try:
    with open(os.path.join(tree, path)) as source:
        lines = source.read().split("\n")
except OSError:
    sys.exit(3)
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit(3)

text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
with open(os.path.join(tree, path), "w") as source:
    source.write("\n".join(lines))
