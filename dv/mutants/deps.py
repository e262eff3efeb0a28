#!/usr/bin/env python3
"""Prints the files of rtl/bmj_files.f that module TOP needs, in list order: deps.py TOP."""
import re
import sys

with open("rtl/bmj_files.f") as listing:
    files = [entry.strip() for entry in listing if entry.strip() and not entry.startswith("-")]

# Modules and packages by defining file
defined = {}
words = {}
for path in files:
    with open(path) as source:
        text = re.sub(r"//[^\n]*", "", source.read())
    words[path] = set(re.findall(r"\b\w+\b", text))
    for name in re.findall(r"^\s*(?:module|package)\s+(\w+)", text, re.M):
        defined[name] = path

top = sys.argv[1]
if top not in defined:
    sys.exit(f"deps: no module {top} in rtl/bmj_files.f")

# Every file whose module or package a needed file names
needed = {defined[top]}
todo = [defined[top]]
while todo:
    for word in words[todo.pop()]:
        path = defined.get(word)
        if path and path not in needed:
            needed.add(path)
            todo.append(path)
print(" ".join(path for path in files if path in needed))
