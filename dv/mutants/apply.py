#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one mutant row to a copy of a source file
# ============================================================================
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[line - 1]
if text.strip() != old:
    sys.exit(1)
lines[line - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
