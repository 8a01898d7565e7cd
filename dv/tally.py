#!/usr/bin/env python3
# ============================================================================
# tally.py : sum the results of the test targets
# ============================================================================
import re
import sys
from pathlib import Path

RESULT = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed(?:, (\d+) skipped)?\s*$")


def main():
    logs = Path(sys.argv[1])
    passed = failed = 0
    bad = []
    for target in sys.argv[2:]:
        log = logs / f"{target}.log"
        rc_file = logs / f"{target}.rc"
        text = log.read_text(errors="replace") if log.exists() else ""
        rc = int(rc_file.read_text().strip() or 1) if rc_file.exists() else 1
        lines = [m for m in (RESULT.match(line) for line in text.splitlines()) if m]
        if not lines:
            print(f"{target:<16} no result line (exit {rc}), counted as one failure")
            failed += 1
            bad.append(target)
            continue
        p, f = int(lines[-1].group(1)), int(lines[-1].group(2))
        if rc != 0 and f == 0:
            f = 1
        passed += p
        failed += f
        state = "ok" if rc == 0 and f == 0 else "FAILED"
        print(f"{target:<16} {p} passed, {f} failed  {state}")
        if state != "ok":
            bad.append(target)
    for target in bad:
        print(f"--- tail of {target} ---")
        log = logs / f"{target}.log"
        if log.exists():
            print("\n".join(log.read_text(errors="replace").splitlines()[-25:]))
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
