#!/usr/bin/env python3
"""Apply one mutant row to a file of a copied tree.

The drawn line may have moved since the draw, so the occurrence of its text
nearest to the recorded line number is replaced. Exits 1 if the text is gone.
"""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as source:
    lines = source.read().split("\n")
hits = [number for number, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(1)
target = min(hits, key=lambda hit: abs(hit - (line - 1)))
lines[target] = lines[target].replace(old, new, 1)
with open(path, "w") as sink:
    sink.write("\n".join(lines))
