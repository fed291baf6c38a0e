#!/usr/bin/env python3
"""Apply one mutant row to a file of a copied tree; exit 1 if its line is gone."""
import sys

path, number, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
# The recorded line first, else the nearest line with the same text, since
# edits above it shift the line number
i = int(number) - 1
if i >= len(lines) or lines[i].strip() != old:
    hits = [k for k, l in enumerate(lines) if l.strip() == old]
    if not hits:
        sys.exit(1)
    i = min(hits, key=lambda k: abs(k - (int(number) - 1)))
indent = lines[i][: len(lines[i]) - len(lines[i].lstrip())]
lines[i] = indent + new
open(path, "w").write("\n".join(lines))
