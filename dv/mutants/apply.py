#!/usr/bin/env python3
"""Replaces one drawn line of a copied RTL file with its mutant text."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
current = lines[number - 1]
if current.strip() != old:
    sys.exit(1)
indent = current[:len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
