#!/usr/bin/env python3
# ============================================================================
# apply.py : replace one drawn line with its planted fault
# ============================================================================
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
if lines[number - 1] != old:
    sys.exit(1)
lines[number - 1] = new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
