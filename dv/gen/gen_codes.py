#!/usr/bin/env python3
# ============================================================================
# gen_codes.py : test codes and RS tables for the model and testbench
# ============================================================================
"""Writes the code files of dv/tests/cases.

File format, one item a line, '#' lines are comments:

  code binary n <n> k <k> m <m>
  col <v> <check> <check> ...      one line per variable, in index order

  code rs n <n> k <k>
  row <i> <hex byte> ...            one line per row of H, n bytes each

Variables 0 to k - 1 are source segments and k to n - 1 parity segments.
"""

import argparse
import os
import random

OUT_DEFAULT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# ============================================================================
# Binary codes
# ============================================================================


def spread_sockets(degrees, checks, rng):
    """Assign each column's edges to distinct checks with balanced row degrees."""
    total = sum(degrees)
    sockets = [i % checks for i in range(total)]
    for _ in range(100):
        rng.shuffle(sockets)
        cols = []
        at = 0
        ok = True
        for d in degrees:
            chosen = sockets[at:at + d]
            at += d
            if len(set(chosen)) != d:
                ok = False
                break
            cols.append(sorted(chosen))
        if ok:
            return cols
    # Fall back to filling the least used checks, ties broken at random
    load = [0] * checks
    cols = []
    for d in degrees:
        order = sorted(range(checks), key=lambda c: (load[c], rng.random()))
        chosen = sorted(order[:d])
        for c in chosen:
            load[c] += 1
        cols.append(chosen)
    return cols


def staircase(k, m):
    """Accumulator: parity k + i sits in checks i and i + 1."""
    return [[i, i + 1] if i + 1 < m else [i] for i in range(m)]


def spaced_sockets(degrees, checks, gap, rng):
    """Least used checks first, at least gap apart within a column.

    A column of odd degree also keeps gap clear of the last check. The
    accumulator joins checks a and b through parity a to b - 1, and the
    last check alone through the open tail, so close checks in one column
    would form a low-weight codeword.
    """
    load = [0] * checks
    cols = []
    for d in degrees:
        order = sorted(range(checks), key=lambda c: (load[c], rng.random()))
        chosen = []
        for c in order:
            if d % 2 and c >= checks - gap:
                continue
            if all(abs(c - x) >= gap for x in chosen):
                chosen.append(c)
                if len(chosen) == d:
                    break
        for c in chosen:
            load[c] += 1
        cols.append(sorted(chosen))
    return cols


def ira(k, m, info_degrees, rng):
    # Highest-degree information columns first, as the pivot rule prefers
    info_degrees = sorted(info_degrees, reverse=True)
    gap = max(2, m // 32)
    return spaced_sockets(info_degrees, m, gap, rng) + staircase(k, m)


def gf2_rank(rows, width):
    rows = [r for r in rows]
    rank = 0
    for bit in range(width):
        pivot = None
        for i in range(rank, len(rows)):
            if (rows[i] >> bit) & 1:
                pivot = i
                break
        if pivot is None:
            continue
        rows[rank], rows[pivot] = rows[pivot], rows[rank]
        for i in range(len(rows)):
            if i != rank and (rows[i] >> bit) & 1:
                rows[i] ^= rows[rank]
        rank += 1
    return rank


def parity_full_rank(cols, k, m):
    rows = [0] * m
    for v in range(k, len(cols)):
        for c in cols[v]:
            rows[c] ^= 1 << (v - k)
    return gf2_rank(rows, len(cols) - k) == m


def ldpc(n, k, degrees, rng):
    """LDPC code whose parity columns are of full rank, so it can encode."""
    m = n - k
    for _ in range(1000):
        cols = spread_sockets(degrees, m, rng)
        if parity_full_rank(cols, k, m):
            return cols
    raise RuntimeError("no full-rank parity part found")



def peel_inactivations(cols, n, m, erased):
    """Inactivations that peeling needs, lowest erased index first, as the model runs it."""
    rows = [[] for _ in range(m)]
    for v in range(n):
        for c in cols[v]:
            rows[c].append(v)
    count = [0] * m
    xored = [0] * m
    for v in erased:
        for c in cols[v]:
            count[c] += 1
            xored[c] ^= v
    resolved = set()
    ripple = [c for c in range(m) if count[c] == 1]
    inactive = []

    def remove(v, skip):
        for c in cols[v]:
            if c != skip:
                count[c] -= 1
                xored[c] ^= v
                if count[c] == 1:
                    ripple.append(c)

    pending = sorted(erased)
    while len(resolved) < len(erased):
        while ripple:
            c = ripple.pop(0)
            if count[c] != 1:
                continue
            v = xored[c]
            resolved.add(v)
            count[c] = 0
            xored[c] = 0
            remove(v, c)
        if len(resolved) == len(erased):
            break
        v = next(x for x in pending if x not in resolved)
        inactive.append(v)
        resolved.add(v)
        remove(v, -1)
    return inactive


def erased_rank(cols, m, erased):
    rows = [0] * m
    for i, v in enumerate(sorted(erased)):
        for c in cols[v]:
            rows[c] ^= 1 << i
    return gf2_rank(rows, len(erased))


def inact_cap(rng, k, m, dense, density):
    """Code whose stopping set takes exactly 128 or 129 inactivations.

    Sources 0 to 128 form the block that is inactivated in index order, and
    every dense row holds at least two of sources 128 to 136, so the ripple
    stays empty until source 128 is inactivated. Rows 0 to 7 then free
    sources 129 to 136 one each. Sources 240 to 247 are the only erased
    variables of rows 176 to 183, so they peel before the first
    inactivation.
    """
    n = k + m
    tail = list(range(128, 137))
    rows = [set() for _ in range(m)]
    for c in range(dense):
        for v in range(128):
            if rng.random() < density:
                rows[c].add(v)
        if c < 8:
            rows[c].update([128, 129 + c])
        else:
            rows[c].update(rng.sample(tail, rng.choice([2, 2, 3, 4])))
    for i in range(8):
        v = 240 + i
        rows[dense + i].add(v)
        for c in rng.sample(range(8, dense), 2):
            rows[c].add(v)
    cols = [[] for _ in range(n)]
    for c in range(m):
        for v in rows[c]:
            cols[v].append(c)
    for v in list(range(137, 240)) + list(range(248, k)):
        cols[v] = sorted(rng.sample(range(m), 3))
    # every private row gets a received source so that no parity is forced to zero
    for c in range(dense + 8, m):
        cols[rng.choice(range(137, 240))].append(c)
    cols = [sorted(set(c)) for c in cols[:k]] + staircase(k, m)
    return cols


def inact_cap_code(seed):
    k, m, dense = 256, 192, 176
    for attempt in range(100):
        rng = random.Random(seed + attempt)
        cols = inact_cap(rng, k, m, dense, 0.2)
        extras = list(range(240, 248))
        full = list(range(1, 137)) + extras
        over = list(range(0, 137)) + extras
        if len(peel_inactivations(cols, k + m, m, full)) != 128:
            continue
        if len(peel_inactivations(cols, k + m, m, over)) != 129:
            continue
        if erased_rank(cols, m, full) != len(full) or erased_rank(cols, m, over) != len(over):
            continue
        return cols, seed + attempt
    raise RuntimeError("no inactivation capacity code found")


def write_binary(path, script, name, n, k, m, cols, seed, note):
    with open(path, "w") as f:
        f.write("# Generated by dv/gen/%s. Do not edit.\n" % script)
        f.write("# %s, seed %d\n" % (name, seed))
        for line in note:
            f.write("# %s\n" % line)
        f.write("code binary n %d k %d m %d\n" % (n, k, m))
        for v, c in enumerate(cols):
            f.write("col %d %s\n" % (v, " ".join(str(x) for x in c)))


def review_padded(core, n, k, extra_sources):
    """Small review case embedded in a (32, 16) code.

    core lists the checks of the case as source indices, and check i gets
    parity k + i. The remaining checks each hold their own parity and two
    sources of extra_sources, so they carry no erased variable of the case
    and the block encodes by forward substitution.
    """
    m = n - k
    rows = [sorted(c) + [k + i] for i, c in enumerate(core)]
    for j in range(len(core), m):
        at = j - len(core)
        first = extra_sources[at % len(extra_sources)]
        second = extra_sources[(at + 5) % len(extra_sources)]
        rows.append(sorted({first, second}) + [k + j])
    cols = [[] for _ in range(n)]
    for c, row in enumerate(rows):
        for v in row:
            cols[v].append(c)
    return cols


# ============================================================================
# GF(2^8) and RS tables
# ============================================================================

GF_EXP = [0] * 512
GF_LOG = [0] * 256
_x = 1
for _i in range(255):
    GF_EXP[_i] = _x
    GF_LOG[_x] = _i
    _x <<= 1
    if _x & 0x100:
        _x ^= 0x11D
for _i in range(255, 512):
    GF_EXP[_i] = GF_EXP[_i - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


def gf_inv(a):
    return GF_EXP[255 - GF_LOG[a]]


def gf_pow2(e):
    return GF_EXP[e % 255]


def rs_root_form(n, k):
    """Rows are the roots alpha^i, i = 0 .. n-k-1, of the generator.

    Symbol j of a codeword is the coefficient of x^(n-1-j), so row i
    evaluates the codeword polynomial at alpha^i.
    """
    r = n - k
    return [[gf_pow2(i * (n - 1 - j)) for j in range(n)] for i in range(r)]


def gf_invert(a):
    size = len(a)
    m = [row[:] + [1 if i == j else 0 for j in range(size)] for i, row in enumerate(a)]
    for col in range(size):
        pivot = next(i for i in range(col, size) if m[i][col])
        m[col], m[pivot] = m[pivot], m[col]
        inv = gf_inv(m[col][col])
        m[col] = [gf_mul(x, inv) for x in m[col]]
        for i in range(size):
            if i != col and m[i][col]:
                f = m[i][col]
                m[i] = [x ^ gf_mul(f, y) for x, y in zip(m[i], m[col])]
    return [row[size:] for row in m]


def rs_systematic_form(n, k):
    """Root form left-multiplied so that the parity columns are the identity."""
    h = rs_root_form(n, k)
    r = n - k
    a = gf_invert([row[k:] for row in h])
    out = []
    for i in range(r):
        out.append([0] * n)
        for t in range(r):
            if a[i][t]:
                for j in range(n):
                    out[i][j] ^= gf_mul(a[i][t], h[t][j])
    return out


def write_rs(path, script, n, k, h, form):
    with open(path, "w") as f:
        f.write("# Generated by dv/gen/%s. Do not edit.\n" % script)
        f.write("# RS (%d, %d), %s form, field polynomial 0x11D, generator 2,"
                " first consecutive root 0\n" % (n, k, form))
        f.write("code rs n %d k %d\n" % (n, k))
        for i, row in enumerate(h):
            f.write("row %d %s\n" % (i, " ".join("%02x" % x for x in row)))


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT_DEFAULT)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    script = os.path.basename(__file__)

    def out(name):
        return os.path.join(args.out, name)

    # Team code: 481 columns of degree 4 and 543 of degree 3 give 3,553
    # information edges, 5,600 with the 2,047 staircase edges.
    seed = 2048
    rng = random.Random(seed)
    cols = ira(1024, 1024, [4] * 481 + [3] * 543, rng)
    write_binary(out("ira_2048_1024.code"), script, "IRA (2048, 1024)", 2048, 1024, 1024, cols, seed,
                 ["information columns of degree 4 then 3, accumulator parity"])

    small = [
        ("ira_32_16.code", "IRA (32, 16)", 32, 16, [3] * 16, 32),
        ("ira_128_64.code", "IRA (128, 64)", 128, 64, [4] * 16 + [3] * 48, 128),
        ("ira_256_128.code", "IRA (256, 128)", 256, 128, [3] * 128, 256),
    ]
    for name, title, n, k, degrees, seed in small:
        rng = random.Random(seed)
        write_binary(out(name), script, title, n, k, n - k, ira(k, n - k, degrees, rng), seed,
                     ["accumulator parity"])

    ldpcs = [
        ("ldpc_reg_64.code", "regular LDPC (64, 32), column degree 3", 64, 32, [3] * 64, 64),
        ("ldpc_reg_256.code", "regular LDPC (256, 128), column degree 3", 256, 128, [3] * 256, 256),
        ("ldpc_irr_96.code", "irregular LDPC (96, 48), column degrees 2, 3 and 6", 96, 48,
         [6] * 8 + [3] * 40 + [3] * 16 + [2] * 32, 96),
        ("ldpc_irr_384.code", "irregular LDPC (384, 192), column degrees 2, 3 and 8", 384, 192,
         [8] * 16 + [3] * 176 + [3] * 64 + [2] * 128, 384),
    ]
    for name, title, n, k, degrees, seed in ldpcs:
        rng = random.Random(seed)
        write_binary(out(name), script, title, n, k, n - k, ldpc(n, k, degrees, rng), seed,
                     ["parity columns of full rank"])

    # More than 4,096 parity segments: one staircase that peels, one ring
    # in which every check holds two parity segments and nothing peels.
    seed = 4400
    rng = random.Random(seed)
    write_binary(out("ira_4400_200.code"), script, "IRA (4400, 200)", 4400, 200, 4200,
                 ira(200, 4200, [3] * 200, rng), seed, ["accumulator parity, peels on encode"])
    rng = random.Random(seed + 1)
    info = spread_sockets([3] * 200, 4200, rng)
    ring = [[i, (i + 1) % 4200] for i in range(4200)]
    write_binary(out("ring_4400_200.code"), script, "ring code (4400, 200)", 4400, 200, 4200,
                 info + ring, seed + 1, ["parity ring, does not peel on encode"])

    # Review cases of CHECK decoding. With sources 0, 1 and 2 erased, ee1 peels
    # 0, inactivates 1 and leaves a leftover row that reduces to zero, which
    # alone sees an error in source 3. In ee2 source 0 is inactivated, and an
    # error in parity 19 changes the same residual checks as parity 20.
    write_binary(out("ee1_32_16.code"), script, "review case (32, 16) of a zero leftover row", 32, 16, 16,
                 review_padded([[0, 3], [0, 1, 2], [1, 2]], 32, 16, list(range(4, 16))), 0,
                 ["checks 0 to 2 hold sources 0 3, 0 1 2 and 1 2 with parities 16 to 18,",
                  "the other checks sources 4 to 15 only"])
    write_binary(out("ee2_32_16.code"), script, "review case (32, 16) of an inactive variable's labels", 32, 16, 16,
                 review_padded([[0, 1], [1, 2], [0, 2], [0, 1, 2], [0, 1, 2]], 32, 16, list(range(3, 16))), 0,
                 ["checks 0 to 4 hold sources 0 1, 1 2, 0 2, 0 1 2 and 0 1 2 with parities 16 to 20,",
                  "the other checks sources 3 to 15 only"])

    # Stopping set of 128 inactivations, and 129 with source 0 erased too
    cols, seed = inact_cap_code(129)
    write_binary(out("inact_cap_448_256.code"), script, "inactivation capacity code (448, 256)", 448, 256, 192,
                 cols, seed,
                 ["sources 1 to 136 and 240 to 247 erased need 128 inactivations,",
                  "sources 0 to 136 and 240 to 247 erased need 129, both of full rank"])

    for n, k in [(255, 223), (15, 11), (64, 56), (40, 8), (3, 2)]:
        write_rs(out("rs_%d_%d_root.code" % (n, k)), script, n, k, rs_root_form(n, k), "root")
        write_rs(out("rs_%d_%d_sys.code" % (n, k)), script, n, k, rs_systematic_form(n, k),
                 "systematic")


if __name__ == "__main__":
    main()
