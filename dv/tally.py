#!/usr/bin/env python3
# ============================================================================
# tally.py : sum the results of the test targets
# ============================================================================
import re
import sys
from pathlib import Path

RESULT = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed(?:, (\d+) skipped)?\s*$")
CLOCK = re.compile(r"(\d+)m([\d.,]+)s")


# Wall and CPU seconds of a target: its .wall file, and the children's line
# of the shell's times builtin in its .times file
def cost(logs, target):
    try:
        wall = int((logs / f"{target}.wall").read_text().strip())
        children = (logs / f"{target}.times").read_text().splitlines()[1]
        cpu = sum(int(m) * 60 + float(s.replace(",", ".")) for m, s in CLOCK.findall(children))
    except (OSError, ValueError, IndexError):
        return "time not recorded"
    return f"wall {wall} s, CPU {cpu:.0f} s"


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
            print(f"{target:<16} no result line (exit {rc}), counted as one failure  ({cost(logs, target)})")
            failed += 1
            bad.append(target)
            continue
        p, f = int(lines[-1].group(1)), int(lines[-1].group(2))
        if rc != 0 and f == 0:
            f = 1
        passed += p
        failed += f
        state = "ok" if rc == 0 and f == 0 else "FAILED"
        print(f"{target:<16} {p} passed, {f} failed  {state}  ({cost(logs, target)})")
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
