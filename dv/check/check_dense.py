#!/usr/bin/env python3
# ============================================================================
# check_dense.py : galois check of the dense elimination systems
# ============================================================================

import sys

try:
    import galois
    import numpy as np
except ImportError as error:
    print("FAIL galois is not installed: %s" % error)
    print("0 passed, 1 failed")
    sys.exit(1)

GF2 = galois.GF(2)


def read_systems(path):
    systems = []
    system = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "case":
                system = {"name": words[1], "cols": int(words[2]), "rows": [], "tests": []}
            elif system is None:
                raise ValueError("line outside a case: %s" % line.strip())
            elif words[0] == "r":
                system["rows"].append(int(words[1], 16))
            elif words[0] == "t":
                system["tests"].append((int(words[1]), int(words[2], 16), int(words[3])))
            elif words[0] == "rank":
                system["rank"] = int(words[1])
            elif words[0] == "determined":
                system["determined"] = [int(x) for x in words[1:]]
            elif words[0] == "end":
                systems.append(system)
                system = None
            else:
                raise ValueError("unknown line: %s" % line.strip())
    if system is not None:
        raise ValueError("unterminated case in %s" % path)
    return systems


def bits(value, cols):
    return [(value >> c) & 1 for c in range(cols)]


# A vector is in the row space exactly when the null space is orthogonal to it
def null_space(rows, cols):
    if not rows:
        return GF2(np.eye(cols, dtype=np.uint8))
    matrix = GF2(np.array([bits(r, cols) for r in rows], dtype=np.uint8))
    return matrix.null_space()


def check(system):
    cols = system["cols"]
    rows = system["rows"]
    errors = []
    for r in rows:
        if r >> cols:
            errors.append("row with a bit beyond %d columns" % cols)
            return errors
    if cols == 0:
        rank = 0
        null = None
    else:
        rank = int(np.linalg.matrix_rank(GF2(np.array([bits(r, cols) for r in rows], dtype=np.uint8)))) if rows else 0
        null = null_space(rows, cols)
    if rank != system["rank"]:
        errors.append("rank %d, model %d" % (rank, system["rank"]))
    determined = []
    if cols and rank:
        determined = [c for c in range(cols) if null.shape[0] == 0 or not np.any(null[:, c])]
    if determined != system["determined"]:
        errors.append("determined columns differ (%d against model %d)" %
                      (len(determined), len(system["determined"])))
    spaces = {}
    for index, (prefix, vector, model) in enumerate(system["tests"]):
        if cols == 0:
            expect = vector == 0
        else:
            if prefix not in spaces:
                spaces[prefix] = null_space(rows[:prefix], cols)
            space = spaces[prefix]
            if vector >> cols:
                expect = False
            elif space.shape[0] == 0:
                expect = True
            else:
                expect = not np.any(space @ GF2(np.array(bits(vector, cols), dtype=np.uint8)))
        if expect != bool(model):
            errors.append("test %d: galois %d, model %d" % (index, expect, model))
            break
    return errors


def main():
    if len(sys.argv) != 2:
        print("usage: check_dense.py SYSTEMS")
        sys.exit(2)
    try:
        systems = read_systems(sys.argv[1])
    except (OSError, ValueError) as error:
        print("FAIL %s" % error)
        print("0 passed, 1 failed")
        sys.exit(1)
    if not systems:
        print("FAIL no systems dumped by the testbench")
        print("0 passed, 1 failed")
        sys.exit(1)
    passed = failed = 0
    tests = 0
    for system in systems:
        errors = check(system)
        tests += len(system["tests"])
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL %s: %s" % (system["name"], e))
    print("galois %s: %d systems, %d test vectors" % (galois.__version__, len(systems), tests))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
