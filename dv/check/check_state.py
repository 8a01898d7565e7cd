#!/usr/bin/env python3
# ============================================================================
# check_state.py : state images and profile identities of the model
# ============================================================================

import sys

POLY = 0x00A00805


# Bit at a time, most significant first, preset to ones, no final inversion
def crc32(data, state=0xFFFFFFFF):
    for byte in data:
        state ^= byte << 24
        for _ in range(8):
            state = ((state << 1) ^ POLY if state & 0x80000000 else state << 1) & 0xFFFFFFFF
    return state


def word(data, offset, size=4):
    return int.from_bytes(data[offset:offset + size], "little")


def bits(data, offset, count):
    return [i for i in range(count) if data[offset + i // 8] >> (i % 8) & 1]


def read_cases(path):
    cases = []
    case = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "state":
                case = {"type": "state", "name": " ".join(words[1:])}
            elif words[0] == "profile":
                case = {"type": "profile", "name": words[1], "profile": [int(words[1])]}
            elif words[0] == "end":
                cases.append(case)
                case = None
            elif case is None:
                raise ValueError("line outside a case: %s" % line.strip())
            elif words[0] == "bytes":
                case["bytes"] = bytes.fromhex(words[1]) if len(words) > 1 else b""
            else:
                case[words[0]] = [int(x) for x in words[1:]]
    if case is not None:
        raise ValueError("unterminated case in %s" % path)
    return cases


# ============================================================================
# State images
# ============================================================================

FIELDS = ["magic", "version", "kind", "profile", "TRAILERS", "RESTORE_PARITY", "generation", "identity",
          "n", "k", "T", "stride", "block base", "scratch base", "erased", "open", "invalid",
          "inactivations", "free columns", "body beats"]


def check_state(case):
    data = case["bytes"]
    w4 = word(data, 0x04)
    got = [word(data, 0x00), w4 & 0xFF, w4 >> 8 & 0xFF, w4 >> 16 & 3, w4 >> 24 & 1, w4 >> 25 & 1,
           word(data, 0x08), word(data, 0x0C), word(data, 0x10) & 0xFFFF, word(data, 0x10) >> 16,
           word(data, 0x14) & 0x1FFFF, word(data, 0x18) & 0xFFFFFF, word(data, 0x20, 5), word(data, 0x28, 5),
           word(data, 0x30) & 0xFFFF, word(data, 0x30) >> 16, word(data, 0x34) & 0xFFFF,
           word(data, 0x34) >> 16 & 0xFF, word(data, 0x34) >> 24, word(data, 0x38) & 0xFFFF]
    errors = ["%s %d, model %d" % (name, g, m) for name, g, m in zip(FIELDS, got, case["fields"]) if g != m]
    reserved = (w4 & 0xFCFC0000) | (word(data, 0x14) & 0xFFFE0000) | (word(data, 0x18) & 0xFF000000) | \
        word(data, 0x1C) | (word(data, 0x24) & 0xFFFFFF00) | (word(data, 0x2C) & 0xFFFFFF00) | \
        (word(data, 0x38) & 0xFFFF0000)
    if reserved:
        errors.append("reserved header bits set")
    if got[0] != 0x50454E53 or got[1] != 1 or got[2] not in (1, 2):
        errors.append("magic, version or kind")
    n, kind, body = got[8], got[2], got[19]
    w = (n + 127) // 128
    if len(data) != 64 + 32 * w + 16 * body:
        errors.append("image of %d bytes, header gives %d" % (len(data), 64 + 32 * w + 16 * body))
    if kind == 1 and body != 1 + got[15] + (got[15] + 3) // 4:
        errors.append("ELIM body of %d beats for %d open" % (body, got[15]))
    if kind == 2 and body:
        errors.append("ERASURES image with a body")
    invalid = bits(data, 0x40, 128 * w)
    opened = bits(data, 0x40 + 16 * w, 128 * w)
    if invalid != case["invalid"] or opened != case["open"]:
        errors.append("bitmaps differ from the model's sets")
    if len(invalid) != got[16] or len(opened) != got[15]:
        errors.append("counts differ from the bitmaps")
    if not set(opened) <= set(invalid):
        errors.append("open set not within the invalid set")
    crc = crc32(data[0x40:] + data[:0x3C] + bytes(4))
    if crc != word(data, 0x3C):
        errors.append("CRC %08x, stored %08x" % (crc, word(data, 0x3C)))
    return errors


# ============================================================================
# Profile identity: header beats and the body beats the loader reads
# ============================================================================


def check_profile(case):
    data = case["bytes"]
    kind, n, k, m, edges = word(data, 0) & 0xFF, word(data, 4) & 0xFFFF, word(data, 4) >> 16, \
        word(data, 8) & 0xFFFF, word(data, 12) & 0x1FFFF
    if kind == 1:
        beats = -(-(n + 1) // 4) + 2 * -(-edges // 8) + -(-(m + 1) // 4)
    elif kind == 2:
        beats = (n - k) * -(-n // 16)
    else:
        return ["profile kind %d" % kind]
    if len(data) < 32 + 16 * beats:
        return ["profile image of %d bytes, loader reads %d" % (len(data), 32 + 16 * beats)]
    identity = crc32(data[:32 + 16 * beats])
    if identity != case["profile"][0]:
        return ["identity %08x, model %08x" % (identity, case["profile"][0])]
    return []


def main():
    if len(sys.argv) != 2:
        print("usage: check_state.py OUT_DIR")
        sys.exit(2)
    passed = failed = 0
    if crc32(b"123456789") != 0x92393BE9:
        print("FAIL CRC-32 of 123456789 differs from its check value")
        failed += 1
    cases = read_cases("%s/state_cases.txt" % sys.argv[1])
    states = [c for c in cases if c["type"] == "state"]
    profiles = [c for c in cases if c["type"] == "profile"]
    if not states or not profiles:
        print("FAIL no state images or profile images dumped by the model self-test")
        failed += 1
    for case in cases:
        errors = check_state(case) if case["type"] == "state" else check_profile(case)
        passed += not errors
        failed += bool(errors)
        for e in errors:
            print("FAIL %s %s: %s" % (case["type"], case["name"], e))
    print("state images: %d images, %d profile identities" % (len(states), len(profiles)))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
