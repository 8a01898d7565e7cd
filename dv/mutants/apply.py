#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one mutant row to a copy of a source file
# ============================================================================
# usage: apply.py COPY SOURCE LINE OLD NEW
# The drawn line is followed from the commit that recorded the row to the
# copy by a line diff of the source file, so edits elsewhere in the file do
# not move the mutant onto another line with the same text. Exit 1: the line
# is gone. Exit 2: the row is in no commit, so its line cannot be followed.
import difflib
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

copy, source, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]


def git(*args):
    run = subprocess.run(["git", *args], capture_output=True, text=True)
    return run.stdout if run.returncode == 0 else None


# Oldest commit of the table that holds the row's file, line and old text
def drawn_commit():
    for commit in (git("log", "--reverse", "--format=%H", "--", TABLE) or "").split():
        for row in (git("show", f"{commit}:{TABLE}") or "").split("\n"):
            fields = row.split("\t")
            if len(fields) > 6 and fields[3:5] == [source, str(line)] and fields[6] == old:
                return commit
    return None


commit = drawn_commit()
drawn = git("show", f"{commit}:{source}") if commit else None
if drawn is None:
    sys.exit(2)
drawn = [text.strip() for text in drawn.split("\n")]
if line > len(drawn) or drawn[line - 1] != old:
    sys.exit(2)

try:
    lines = open(copy).read().split("\n")
except FileNotFoundError:
    sys.exit(1)
matcher = difflib.SequenceMatcher(None, drawn, [text.strip() for text in lines], autojunk=False)
hit = None
for block in matcher.get_matching_blocks():
    if block.a <= line - 1 < block.a + block.size:
        hit = block.b + line - 1 - block.a
if hit is None:
    sys.exit(1)

text = lines[hit]
lines[hit] = text[: len(text) - len(text.lstrip())] + new
open(copy, "w").write("\n".join(lines))
