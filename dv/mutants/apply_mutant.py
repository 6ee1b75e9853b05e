#!/usr/bin/env python3
"""Replaces the old text of one mutant line by the new text, at or near its line."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
near = sorted(range(len(lines)), key=lambda index: abs(index - (line - 1)))
for index in near:
    if lines[index].split("//")[0].strip() == old:
        lines[index] = lines[index].replace(old, new, 1)
        open(path, "w").write("\n".join(lines))
        sys.exit(0)
sys.exit(1)
