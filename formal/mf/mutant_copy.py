#!/usr/bin/env python3
"""Apply one row of dv/mutants.tsv to a copy of its file and rename the copy's module."""
import sys

table, ident, module, suffix, out = sys.argv[1:6]
rows = [line.split("\t") for line in open(table).read().split("\n") if line]
row = next((r for r in rows if r[0] == ident), None)
if row is None:
    sys.exit(f"mutant_copy.py: no row {ident} in {table}")
path, number, old, new = row[2], int(row[3]), row[5], row[6]
lines = open(path).read().split("\n")
# the line is found by its text, nearest to its drawn number, as the mutant runner does
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(f"mutant_copy.py: line of {ident} is gone from {path}")
index = min(hits, key=lambda i: abs(i - (number - 1)))
lines[index] = lines[index].replace(old, new)
text = "\n".join(lines)
if f"module {module}\n" not in text:
    sys.exit(f"mutant_copy.py: module {module} not found in {path}")
open(out, "w").write(text.replace(f"module {module}\n", f"module {module}{suffix}\n", 1))
