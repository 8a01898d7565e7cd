#!/usr/bin/env python3
# ============================================================================
# check_reedsolo.py : RS byte columns decoded by reedsolo
# ============================================================================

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


def main():
    if len(sys.argv) != 2:
        print("usage: check_reedsolo.py OUT_DIR")
        sys.exit(2)
    cases = read_cases("%s/rs_cases.txt" % sys.argv[1])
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
    print("reedsolo %s: %d cases" % (metadata.version("reedsolo"), len(cases)))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
