#!/usr/bin/env python3
# ============================================================================
# check_galois.py : GF(2) ranks and GF(2^8) solutions of the model
# ============================================================================

import os
import sys

try:
    import galois
    import numpy as np
except ImportError as error:
    print("FAIL galois is not installed: %s" % error)
    print("0 passed, 1 failed")
    sys.exit(1)

GF2 = galois.GF(2)
GF256 = galois.GF(2**8, irreducible_poly=0x11D)


def read_cases(path):
    cases = []
    case = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "case":
                case = {"name": words[1], "shape": [int(x) for x in words[2:]], "lines": []}
            elif words[0] == "end":
                cases.append(case)
                case = None
            elif case is None:
                raise ValueError("line outside a case: %s" % line.strip())
            else:
                case["lines"].append(words)
    if case is not None:
        raise ValueError("unterminated case in %s" % path)
    return cases


# ============================================================================
# GF(2): rank and determined set of H on the erased columns
# ============================================================================


def check_gf2(case):
    rows = [[int(x) for x in w[1:]] for w in case["lines"] if w[0] == "r"]
    fields = {w[0]: [int(x) for x in w[1:]] for w in case["lines"] if w[0] != "r"}
    erased = fields["erased"]
    column = {v: j for j, v in enumerate(erased)}
    matrix = np.zeros((len(rows), len(erased)), dtype=np.uint8)
    for i, row in enumerate(rows):
        for v in row:
            matrix[i, column[v]] ^= 1
    h = GF2(matrix)
    rank = int(np.linalg.matrix_rank(h))
    # A variable is determined exactly when every null-space vector is zero on it
    null = h.null_space()
    determined = [v for j, v in enumerate(erased) if null.shape[0] == 0 or not np.any(null[:, j])]
    errors = []
    if rank != fields["rank"][0]:
        errors.append("rank %d, model %d" % (rank, fields["rank"][0]))
    if determined != fields.get("determined", []):
        errors.append("determined set differs (%d against model %d)" %
                      (len(determined), len(fields.get("determined", []))))
    return errors


# ============================================================================
# GF(2): a RESUME predicted by rank, and the set a chain ends with
# ============================================================================


def check_resume(case):
    rows = [[int(x) for x in w[1:]] for w in case["lines"] if w[0] == "r"]
    fields = {w[0]: [int(x) for x in w[1:]] for w in case["lines"] if w[0] != "r"}
    invalid = fields["invalid"]
    erased = fields["erased"]
    column = {v: j for j, v in enumerate(invalid)}
    matrix = np.zeros((len(rows), len(invalid)), dtype=np.uint8)
    for i, row in enumerate(rows):
        for v in row:
            matrix[i, column[v]] ^= 1
    h = GF2(matrix)
    kept = [column[v] for v in erased]
    hx = h[:, kept] if kept else None
    nullity_in = len(invalid) - int(np.linalg.matrix_rank(h))
    nullity_out = len(erased) - (int(np.linalg.matrix_rank(hx)) if kept else 0)
    errors = []
    if nullity_in - nullity_out != fields["pivots"][0]:
        errors.append("new pivots %d, model %d" % (nullity_in - nullity_out, fields["pivots"][0]))
    determined = []
    if kept:
        null = hx.null_space()
        determined = [v for j, v in enumerate(erased) if null.shape[0] == 0 or not np.any(null[:, j])]
    if determined != fields.get("determined", []):
        errors.append("determined set differs (%d against model %d)" %
                      (len(determined), len(fields.get("determined", []))))
    return errors


# ============================================================================
# GF(2^8): erased symbols from the parity-check table
# ============================================================================


def load_table(cases_dir, name):
    h = []
    with open("%s/%s" % (cases_dir, name)) as f:
        for line in f:
            w = line.split()
            if w and w[0] == "row":
                h.append([int(x, 16) for x in w[2:]])
    return GF256(np.array(h, dtype=np.uint8))


def check_rs(case, tables, cases_dir):
    n, k = case["shape"]
    if case["name"] not in tables:
        tables[case["name"]] = load_table(cases_dir, case["name"])
    h = tables[case["name"]]
    erased = []
    status = None
    columns = []
    for w in case["lines"]:
        if w[0] == "erased":
            erased = [int(x) for x in w[1:]]
        elif w[0] == "status":
            status = w[1]
        elif w[0] == "received":
            columns.append([[int(x) for x in w[1:]], None])
        elif w[0] == "model":
            columns[-1][1] = [int(x) for x in w[1:]]
    received = [j for j in range(n) if j not in erased]
    errors = []
    he = h[:, erased]
    full = len(erased) <= n - k and int(np.linalg.matrix_rank(he)) == len(erased)
    if full != (status == "complete"):
        errors.append("model status %s, galois full rank %s" % (status, full))
    if not full or not erased:
        return errors
    for got, model in columns:
        x = GF256(np.array(got, dtype=np.uint8))
        rhs = h[:, received] @ x[received]
        # Solve over the whole table: least rows give a square system
        aug = np.concatenate([he, rhs.reshape(-1, 1)], axis=1).row_reduce()
        solution = aug[:len(erased), -1]
        expect = [int(v) for v in got]
        for j, v in enumerate(erased):
            expect[v] = int(solution[j])
        if expect != model:
            errors.append("solution differs")
            break
    return errors


# ============================================================================
# GF(2^8): open and invalid sets of an RS state image
# ============================================================================


# The erased set X is determined as a whole when the job inverts the table,
# which it does for a source in X or for any X under RESTORE_PARITY, and the
# inversion finds the columns of X independent
def check_rs_image(case):
    n, k, restore = case["shape"]
    h = GF256(np.array([[int(x) for x in w[1:]] for w in case["lines"] if w[0] == "h"], dtype=np.uint8))
    fields = {w[0]: [int(x) for x in w[1:]] for w in case["lines"] if w[0] != "h"}
    erased = fields["erased"]
    inverts = any(v < k for v in erased) or (bool(erased) and bool(restore))
    solved = inverts and len(erased) <= n - k and int(np.linalg.matrix_rank(h[:, erased])) == len(erased)
    written = [v for v in erased if v < k or restore] if solved else []
    errors = []
    if not fields["kept"][0]:
        errors.append("no image kept")
    if fields.get("written", []) != written:
        errors.append("written %s, galois %s" % (fields.get("written", []), written))
    if fields.get("open", []) != ([] if solved else erased):
        errors.append("open %s, galois %s" % (fields.get("open", []), [] if solved else erased))
    if fields.get("invalid", []) != [v for v in erased if v not in written]:
        errors.append("invalid set differs")
    return errors


# ============================================================================
# GF(2): residual parity-check matrix of CHECK decoding
# ============================================================================


def label(check):
    x = 0x9E370000 | check
    x ^= x >> 16
    x = (x * 0x7FEB352D) & 0xFFFFFFFF
    x ^= x >> 15
    x = (x * 0x846CA68B) & 0xFFFFFFFF
    return x ^ (x >> 16)


def peel_closure(rows, erased):
    resolved = set()
    changed = True
    while changed:
        changed = False
        for row in rows:
            open_vars = [v for v in row if v in erased and v not in resolved]
            if len(open_vars) == 1:
                resolved.add(open_vars[0])
                changed = True
    return resolved


def check_residual(case):
    n, m = case["shape"]
    rows = [[int(x) for x in w[1:]] for w in case["lines"] if w[0] == "h"]
    fields = {w[0]: [int(x) for x in w[1:]] for w in case["lines"] if w[0] not in ("h", "hp")}
    model_rows = [[int(x) for x in w[1:]] for w in case["lines"] if w[0] == "hp"]
    erased = fields["erased"]
    erased_set = set(erased)
    received = [j for j in range(n) if j not in erased_set]
    position = {j: i for i, j in enumerate(received)}
    if fields["capacity"][0]:
        kept = peel_closure(rows, erased_set)
        system = [c for c in range(m) if all(v in kept for v in rows[c] if v in erased_set)]
    else:
        system = list(range(m))
    h = np.zeros((m, n), dtype=np.uint8)
    for c, row in enumerate(rows):
        for v in row:
            h[c, v] ^= 1
    hs = GF2(h[system, :])
    if erased:
        he = hs[:, erased]
        rank = int(np.linalg.matrix_rank(he))
        null = he.T.null_space()
    else:
        rank = 0
        null = GF2(np.eye(len(system), dtype=np.uint8))
    errors = []
    count = len(system) - rank
    if count != fields["count"][0] or rank != fields["rank"][0]:
        errors.append("count %d rank %d, model %d and %d" % (count, rank, fields["count"][0], fields["rank"][0]))
        return errors
    if null.shape[0] != count or len(model_rows) != count:
        errors.append("left null space %d rows, model %d" % (null.shape[0], len(model_rows)))
        return errors
    if not received:
        return errors
    reference = null @ hs[:, received] if count else GF2(np.zeros((0, len(received)), dtype=np.uint8))
    model = np.zeros((count, len(received)), dtype=np.uint8)
    for r, row in enumerate(model_rows):
        for j in row[1:]:
            if j not in position:
                errors.append("row of check %d holds erased segment %d" % (row[0], j))
                return errors
            model[r, position[j]] = 1
    model = GF2(model)
    if count:
        a = int(np.linalg.matrix_rank(model))
        b = int(np.linalg.matrix_rank(reference))
        both = int(np.linalg.matrix_rank(np.concatenate([model, reference], axis=0)))
        if not a == b == both:
            errors.append("row spaces differ: ranks %d, %d and %d together" % (a, b, both))
    seen = [j for i, j in enumerate(received) if count and np.any(reference[:, i])]
    if seen != fields.get("detectable", []):
        errors.append("detectable segments differ")
    columns = {}
    for i, j in enumerate(received):
        if j in seen:
            columns.setdefault(tuple(int(x) for x in reference[:, i]), []).append(j)
    unique = sorted(js[0] for js in columns.values() if len(js) == 1)
    if unique != fields.get("locatable", []):
        errors.append("locatable segments differ")
    mu = [0] * n
    for row in model_rows:
        for j in row[1:]:
            mu[j] ^= label(row[0])
    if mu != fields["mu"]:
        errors.append("label sums differ")
    return errors


# ============================================================================
# GF(2^8): residual checks and location of RS CHECK decoding
# ============================================================================


def read_rs_check(path):
    cases = []
    case = None
    with open(path) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "case":
                case = {"name": w[1], "n": int(w[2]), "k": int(w[3]), "hp": [], "wrong": []}
            elif w[0] == "end":
                cases.append(case)
                case = None
            elif case is None:
                raise ValueError("line outside a case: %s" % line.strip())
            elif w[0] == "hp":
                case["hp"].append([int(x) for x in w[1:]])
            elif w[0] in ("erased", "column", "syndrome", "wrong"):
                case[w[0]] = [int(x) for x in w[1:]]
            elif w[0] == "located":
                case["located"] = int(w[1])
            else:
                raise ValueError("unknown line: %s" % line.strip())
    if case is not None:
        raise ValueError("unterminated case in %s" % path)
    return cases


def check_rs_residual(case, tables, cases_dir):
    n, k = case["n"], case["k"]
    if case["name"] not in tables:
        tables[case["name"]] = load_table(cases_dir, case["name"])
    h = tables[case["name"]]
    erased = case.get("erased", [])
    received = [j for j in range(n) if j not in erased]
    errors = []

    # Residual count: the left null space of independent erased columns
    he = h[:, erased]
    rank = int(np.linalg.matrix_rank(he)) if erased else 0
    count = n - k - len(erased) if rank == len(erased) and len(erased) <= n - k else 0
    if len(case["hp"]) != count:
        return ["residual count %d, model %d" % (count, len(case["hp"]))]
    if count == 0:
        return errors
    model = GF256(np.array(case["hp"], dtype=np.uint8))
    if erased and np.any(model[:, erased]):
        errors.append("model row not zero on an erased column")
    null = he.T.null_space() if erased else GF256(np.eye(n - k, dtype=np.uint8))
    reference = null @ h

    # Model rows as a basis change of the reference rows
    reduced = reference.row_reduce()
    pivots = [int(np.flatnonzero(row)[0]) for row in reduced if np.any(row)]
    if len(pivots) != count:
        return errors + ["reference rows of rank %d, not %d" % (len(pivots), count)]
    change = model[:, pivots] @ np.linalg.inv(reference[:, pivots])
    if int(np.linalg.matrix_rank(change)) != count:
        errors.append("basis change is singular")
    if not np.array_equal(change @ reference, model):
        errors.append("model H' is not a basis change of the left null space applied to H")

    # Syndrome of the dumped byte column, and location in the reference basis
    column = GF256(np.array(case["column"], dtype=np.uint8))
    syndrome_ref = reference[:, received] @ column[received]
    syndrome = GF256(np.array(case["syndrome"], dtype=np.uint8))
    if not np.array_equal(change @ syndrome_ref, syndrome):
        errors.append("model syndrome differs from the basis change of the reference syndrome")
    located = -1
    if count >= 3 and np.any(syndrome_ref):
        columns = reference[:, received]
        # cross[q, a, j] = S(q) h'(a, j), symmetric in q and a exactly when
        # column j is proportional to S
        cross = syndrome_ref[:, np.newaxis, np.newaxis] * columns[np.newaxis, :, :]
        symmetric = np.all(cross == np.transpose(cross, (1, 0, 2)), axis=(0, 1))
        matches = [j for i, j in enumerate(received) if symmetric[i] and np.any(columns[:, i])]
        located = matches[0] if len(matches) == 1 else -1
    if located != case["located"]:
        errors.append("located %d in the reference basis, model %d" % (located, case["located"]))
    return errors


def main():
    args = sys.argv[1:]
    rs_only = bool(args) and args[0] == "--rs-only"
    if rs_only:
        args = args[1:]
    if len(args) != 2:
        print("usage: check_galois.py [--rs-only] OUT_DIR CASES_DIR")
        sys.exit(2)
    out, cases_dir = args
    passed = failed = 0
    gf2 = [] if rs_only else read_cases("%s/gf2_cases.txt" % out)
    rs = read_cases("%s/rs_cases.txt" % out)
    if (not gf2 and not rs_only) or not rs:
        print("FAIL no cases dumped by the model self-test")
        print("0 passed, 1 failed")
        sys.exit(1)
    for case in gf2:
        errors = check_gf2(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL gf2 %s: %s" % (case["name"], e))
    tables = {}
    for case in rs:
        errors = check_rs(case, tables, cases_dir)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL gf256 %s: %s" % (case["name"], e))
    resumes = [] if rs_only else read_cases("%s/resume_cases.txt" % out)
    chains = [] if rs_only else read_cases("%s/chain_cases.txt" % out)
    if not rs_only and (not resumes or not chains):
        print("FAIL no RESUME or chain cases dumped by the model self-test")
        failed += 1
    for case in resumes:
        errors = check_resume(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL resume %s: %s" % (case["name"], e))
    for case in chains:
        errors = check_gf2(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL chain %s: %s" % (case["name"], e))
    rs_images = [] if rs_only else read_cases("%s/rs_image_cases.txt" % out)
    if not rs_only and not rs_images:
        print("FAIL no RS image cases dumped by the model self-test")
        failed += 1
    for case in rs_images:
        errors = check_rs_image(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL rs image %s: %s" % (case["name"], e))
    residual = [] if rs_only else read_cases("%s/residual_cases.txt" % out)
    if not rs_only and not residual:
        print("FAIL no residual cases dumped by the model self-test")
        failed += 1
    if label(0) != 0x08C635AD or label(1) != 0xF2A50E6A:
        print("FAIL label function of the check differs from its examples")
        failed += 1
    for case in residual:
        errors = check_residual(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL residual %s: %s" % (case["name"], e))
    rs_check_path = "%s/rs_check_cases.txt" % out
    rs_check = []
    if os.path.exists(rs_check_path) or not rs_only:
        rs_check = read_rs_check(rs_check_path) if os.path.exists(rs_check_path) else []
        if not rs_check:
            print("FAIL no RS CHECK cases dumped")
            failed += 1
    for case in rs_check:
        errors = check_rs_residual(case, tables, cases_dir)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL rs residual %s: %s" % (case["name"], e))
    print("galois %s: %d GF(2) cases, %d GF(2^8) cases, %d residual cases, %d RS residual cases, "
          "%d RESUME cases, %d chains, %d RS images" %
          (galois.__version__, len(gf2), len(rs), len(residual), len(rs_check), len(resumes), len(chains),
           len(rs_images)))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
