#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off table of the routed layouts
# ============================================================================
"""Usage: pnr_report.py PNR_DIR LAYOUT [LAYOUT ...]"""

import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")

# Figures of the sign-off report and their types
SIGNOFF_FIGURES = {
    "cells": int,
    "macros": int,
    "cell_area_um2": float,
    "macro_area_um2": float,
    "die_um": str,
    "core_area_um2": float,
    "utilization": float,
    "unrouted_nets": int,
}
for corner in CORNERS:
    SIGNOFF_FIGURES[f"setup_slack_{corner}"] = float
    SIGNOFF_FIGURES[f"hold_slack_{corner}"] = float

DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)
DRC_COUNT = re.compile(r"Number of violations = (\d+)")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in SIGNOFF_FIGURES:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if words[0] in figures:
            raise ReportError(f"{path}:{number}: {words[0]} given twice")
        try:
            figures[words[0]] = SIGNOFF_FIGURES[words[0]](words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    missing = [name for name in SIGNOFF_FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


# The router's DRC report must agree with the last count in its log
def read_drc(report, log):
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    listed = sum(1 for line in report.read_text().splitlines() if DRC_ENTRY.match(line))
    counts = DRC_COUNT.findall(log.read_text())
    if not counts:
        raise ReportError(f"{log}: no count of violations")
    logged = int(counts[-1])
    if logged != listed:
        raise ReportError(f"{report} lists {listed} violations, {log} counts {logged}")
    return listed


def layout_figures(pnr_dir, layout):
    base = pnr_dir / layout
    reports = base / "reports" / PLATFORM / layout / "base"
    logs = base / "logs" / PLATFORM / layout / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    return figures


def misses(figures):
    found = []
    if figures["unrouted_nets"] != 0:
        found.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc"] != 0:
        found.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_slack_{corner}"]
            if slack < 0:
                found.append(f"{check} slack {slack:.3f} ns at {corner}")
    return found


# A report that is missing or unread fails the run, as does any figure
def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    pnr_dir = Path(argv[1])
    layouts = argv[2:]

    header = (f"{'layout':<12} {'cells':>8} {'macros':>6} {'area_um2':>11} {'util%':>6} "
              f"{'setup_slow':>10} {'setup_fast':>10} {'hold_slow':>9} {'hold_fast':>9} "
              f"{'unrouted':>8} {'drc':>5}  result")
    print(header)
    failed = False
    for layout in layouts:
        try:
            f = layout_figures(pnr_dir, layout)
        except ReportError as error:
            print(f"{layout:<12} error: {error}")
            failed = True
            continue
        found = misses(f)
        failed |= bool(found)
        area = f["cell_area_um2"] + f["macro_area_um2"]
        print(f"{layout:<12} {f['cells']:>8} {f['macros']:>6} {area:>11.0f} "
              f"{f['utilization']:>6.1f} {f['setup_slack_slow']:>10.3f} "
              f"{f['setup_slack_fast']:>10.3f} {f['hold_slack_slow']:>9.3f} "
              f"{f['hold_slack_fast']:>9.3f} {f['unrouted_nets']:>8} {f['drc']:>5}  "
              f"{'pass' if not found else 'MISS: ' + '; '.join(found)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
