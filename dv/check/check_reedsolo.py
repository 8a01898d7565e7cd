#!/usr/bin/env python3
# ============================================================================
# check_reedsolo.py : RS byte columns decoded by reedsolo
# ============================================================================

import os
import sys
from importlib import metadata

try:
    import reedsolo
except ImportError as error:
    print("FAIL reedsolo is not installed: %s" % error)
    print("0 passed, 1 failed")
    sys.exit(1)


def read_cases(path):
    cases = []
    case = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "case":
                case = {"name": words[1], "n": int(words[2]), "k": int(words[3]), "columns": []}
            elif words[0] == "erased":
                case["erased"] = [int(x) for x in words[1:]]
            elif words[0] == "status":
                case["status"] = words[1]
            elif words[0] == "received":
                case["columns"].append([[int(x) for x in words[1:]], None])
            elif words[0] == "model":
                case["columns"][-1][1] = [int(x) for x in words[1:]]
            elif words[0] == "end":
                cases.append(case)
                case = None
    return cases


def read_check_cases(path):
    cases = []
    case = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "case":
                case = {"name": words[1], "n": int(words[2]), "k": int(words[3]), "erased": [], "wrong": []}
            elif words[0] in ("erased", "column", "wrong"):
                case[words[0]] = [int(x) for x in words[1:]]
            elif words[0] == "located":
                case["located"] = int(words[1])
            elif words[0] == "end":
                cases.append(case)
                case = None
    return cases


def check_location(case, codecs):
    """Error positions that reedsolo finds in the byte column, given the
    erasures, against the segment the model located."""
    n, k = case["n"], case["k"]
    nsym = n - k
    if nsym not in codecs:
        codecs[nsym] = reedsolo.RSCodec(nsym)
    erased = case["erased"]
    column = case["column"]
    wrong = case["wrong"]
    located = case["located"]
    residual = nsym - len(erased)
    if residual < 3:
        return ["case with %d residual checks, location needs 3" % residual]
    try:
        _, codeword, _ = codecs[nsym].decode(bytearray(column), erase_pos=erased)
        found = [j for j in range(n) if j not in erased and codeword[j] != column[j]]
    except reedsolo.ReedSolomonError:
        found = None
    errors = []
    if len(wrong) == 1:
        if found != wrong:
            errors.append("reedsolo finds %s for the one wrong segment %d" % (found, wrong[0]))
        if located != wrong[0]:
            errors.append("model located %d, the wrong segment is %d" % (located, wrong[0]))
    elif len(wrong) == 2:
        if located >= 0:
            errors.append("model located %d with two wrong segments %s" % (located, wrong))
        if found is not None and len(found) <= 1:
            errors.append("reedsolo finds %s for two wrong segments %s" % (found, wrong))
        # Two errors lie within the decoding radius only from 4 residual
        # checks on. With 3, reedsolo may return another pair of positions.
        if residual >= 4 and found != wrong:
            errors.append("reedsolo finds %s, the wrong segments are %s" % (found, wrong))
    else:
        errors.append("case with %d wrong segments in its byte column" % len(wrong))
    return errors


def main():
    args = sys.argv[1:]
    need_check = bool(args) and args[0] == "--check"
    if need_check:
        args = args[1:]
    if len(args) != 1:
        print("usage: check_reedsolo.py [--check] OUT_DIR")
        sys.exit(2)
    out = args[0]
    cases = read_cases("%s/rs_cases.txt" % out)
    if not cases:
        print("FAIL no RS cases dumped by the model self-test")
        print("0 passed, 1 failed")
        sys.exit(1)
    passed = failed = 0
    codecs = {}
    for case in cases:
        n, k = case["n"], case["k"]
        nsym = n - k
        if nsym not in codecs:
            # Default code: polynomial 0x11D, generator 2, first root 0
            codecs[nsym] = reedsolo.RSCodec(nsym)
        codec = codecs[nsym]
        erased = case["erased"]
        errors = []
        for received, model in case["columns"]:
            if len(erased) > nsym:
                try:
                    codec.decode(bytearray(received), erase_pos=erased)
                    errors.append("reedsolo decoded more erasures than parity")
                except reedsolo.ReedSolomonError:
                    pass
                if case["status"] != "partial":
                    errors.append("model recovered more erasures than parity")
                continue
            _, codeword, _ = codec.decode(bytearray(received), erase_pos=erased)
            if list(codeword) != model:
                errors.append("recovered bytes differ")
                break
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL reedsolo %s: %s" % (case["name"], e))
    check_path = "%s/rs_check_cases.txt" % out
    check_cases = []
    if need_check or os.path.exists(check_path):
        check_cases = read_check_cases(check_path) if os.path.exists(check_path) else []
        if not check_cases:
            print("FAIL no RS CHECK cases dumped")
            failed += 1
    one = two = 0
    for case in check_cases:
        errors = check_location(case, codecs)
        one += len(case["wrong"]) == 1
        two += len(case["wrong"]) == 2
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL reedsolo location %s: %s" % (case["name"], e))
    print("reedsolo %s: %d cases, %d location cases with one wrong segment and %d with two" %
          (metadata.version("reedsolo"), len(cases), one, two))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
