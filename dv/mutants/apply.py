#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one mutant row to a copy of a source file
# ============================================================================
# The drawn line is found by its text, nearest to its recorded number, so that
# edits above it do not lose the row. A row whose text is gone fails.
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
matches = [n for n, text in enumerate(lines, 1) if text.strip() == old]
if not matches:
    sys.exit(1)
hit = min(matches, key=lambda n: abs(n - line))
text = lines[hit - 1]
lines[hit - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
