#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off table of the routed layouts
# ============================================================================
"""Usage: pnr_report.py PNR_DIR LAYOUT [LAYOUT ...]"""

import os
import re
import sys
from collections import Counter
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CELL_PREFIX = "sg13g2_"
UNREAD_SHOWN = 5

# Figures of the sign-off report and the form of their values
COUNT = r"\d+"
DECIMAL = r"-?\d+(?:\.\d+)?"
SIGNOFF_FIGURES = {
    "cells": COUNT,
    "macros": COUNT,
    "cell_area_um2": DECIMAL,
    "macro_area_um2": DECIMAL,
    "die_um": rf"{DECIMAL}x{DECIMAL}",
    "core_area_um2": DECIMAL,
    "utilization": DECIMAL,
    "unrouted_nets": COUNT,
}
for corner in CORNERS:
    SIGNOFF_FIGURES[f"setup_slack_{corner}"] = DECIMAL
    SIGNOFF_FIGURES[f"hold_slack_{corner}"] = DECIMAL

# Timing reports this slack or more where no path is constrained
NO_PATH_SLACK = 1e6

# Router DRC report and log
POINT = rf"\(\s*{DECIMAL},\s*{DECIMAL}\s*\)"
DRC_ENTRY = re.compile(r"violation type: \S.*$")
DRC_DETAIL = re.compile(rf"\s+(srcs: .*|bbox = {POINT} - {POINT} on Layer \S+)$")
DRC_COUNT = re.compile(r"Number of violations = (\d+)")

# Lines of the GDS merge log
MERGE_LINES = {
    "version": re.compile(r"KLayout \S+$"),
    "start": re.compile(r"\[INFO\] Reporting cells prior to loading DEF \.\.\.$"),
    "cell": re.compile(r"\[INFO\] '[^']*'$"),
    "input": re.compile(r"\t\S+$"),
    "allowed": re.compile(r"\[INFO\] GDS_ALLOW_EMPTY="),
    "empty": re.compile(r"\[WARNING\] LEF Cell '[^']+' ignored\. Matches GDS_ALLOW_EMPTY\.$"),
    "matched": re.compile(r"\[INFO\] All LEF cells have matching GDS/OAS cells$"),
    "no_orphans": re.compile(r"\[INFO\] No orphan cells in the final layout$"),
    "seal": re.compile(r"\[INFO\] Merging '[^']+' as child of '[^']+'$"),
    "error": re.compile(r"\[ERROR\] (.*)$"),
    "done": re.compile(r"Elapsed time: "),
}


class Layout:
    def __init__(self, pnr_dir, name):
        self.name = name
        self.base = pnr_dir / name
        self.reports = self.base / "reports" / PLATFORM / name / "base"
        self.logs = self.base / "logs" / PLATFORM / name / "base"
        self.results = self.base / "results" / PLATFORM / name / "base"
        self.figures = {}
        self.faults = []
        self.gds = "fault"

    def fault(self, text):
        self.faults.append(text)

    def where(self, path):
        try:
            return str(path.relative_to(self.base))
        except ValueError:
            return str(path)

    # Lines that cannot be read, the first few of them in full
    def unread(self, path, lines):
        for number, line in lines[:UNREAD_SHOWN]:
            self.fault(f"{self.where(path)}:{number}: cannot read '{line.strip()}'")
        if len(lines) > UNREAD_SHOWN:
            self.fault(f"{self.where(path)}: {len(lines) - UNREAD_SHOWN} more lines "
                       "that cannot be read")

    def read(self, path, what="report"):
        if not path.is_file():
            self.fault(f"missing {what} {self.where(path)}")
            return None
        return path.read_text(errors="replace")


# ============================================================================
# Sign-off report and router DRC
# ============================================================================

def read_signoff(layout):
    path = layout.reports / "6_signoff.rpt"
    text = layout.read(path)
    if text is None:
        return
    where = layout.where(path)
    given = set()
    unread = []
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        name = words[0]
        if name not in SIGNOFF_FIGURES:
            unread.append((number, line))
            continue
        if name in given:
            layout.fault(f"{where}:{number}: {name} given twice")
            continue
        given.add(name)
        if len(words) != 2 or not re.fullmatch(SIGNOFF_FIGURES[name], words[1]):
            unread.append((number, line))
            continue
        if SIGNOFF_FIGURES[name] == COUNT:
            layout.figures[name] = int(words[1])
        elif SIGNOFF_FIGURES[name] == DECIMAL:
            layout.figures[name] = float(words[1])
        else:
            layout.figures[name] = words[1]
    layout.unread(path, unread)
    missing = [name for name in SIGNOFF_FIGURES if name not in given]
    if missing:
        layout.fault(f"{where}: no {', '.join(missing)}")


# The report must list as many violations as the last count of the log
def read_drc(layout):
    report = layout.reports / "5_route_drc.rpt"
    log = layout.logs / "5_2_route.log"
    listed = None
    text = layout.read(report)
    if text is not None:
        listed = 0
        unread = []
        for number, line in enumerate(text.splitlines(), 1):
            if not line.strip():
                continue
            if DRC_ENTRY.match(line):
                listed += 1
            elif not DRC_DETAIL.match(line):
                unread.append((number, line))
        layout.unread(report, unread)
    logged = None
    text = layout.read(log, "log")
    if text is not None:
        counts = DRC_COUNT.findall(text)
        if counts:
            logged = int(counts[-1])
        else:
            layout.fault(f"{layout.where(log)}: no count of violations")
    if listed is not None and logged is not None and listed != logged:
        layout.fault(f"{layout.where(report)} lists {listed} violations, "
                     f"{layout.where(log)} counts {logged}")
    drc = logged if logged is not None else listed
    if drc is not None:
        layout.figures["drc"] = drc


def timing_and_routing(layout):
    figures = layout.figures
    if figures.get("unrouted_nets", 0) != 0:
        layout.fault(f"{figures['unrouted_nets']} unrouted nets")
    if figures.get("drc", 0) != 0:
        layout.fault(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{check}_slack_{corner}", 0.0)
            if slack < 0:
                layout.fault(f"{check} slack {slack:.3f} ns at {corner}")
            elif slack >= NO_PATH_SLACK:
                layout.fault(f"{check} slack {slack:g} ns at {corner}, so no path was timed")


# ============================================================================
# GDS merge
# ============================================================================

# Masters of the routed DEF and their instance counts
def read_components(layout):
    path = layout.results / "6_final.def"
    if not path.is_file():
        layout.fault(f"missing layout {layout.where(path)}")
        return None
    where = layout.where(path)
    masters = Counter()
    declared = None
    with path.open(errors="replace") as stream:
        for number, line in enumerate(stream, 1):
            words = line.split()
            if declared is None:
                if words[:1] != ["COMPONENTS"]:
                    continue
                if len(words) != 3 or not words[1].isdigit() or words[2] != ";":
                    layout.fault(f"{where}:{number}: cannot read '{line.strip()}'")
                    return None
                declared = int(words[1])
                continue
            if words[:2] == ["END", "COMPONENTS"]:
                break
            if len(words) >= 3 and words[0] == "-":
                masters[words[2]] += 1
            elif words and not words[0].startswith(("+", ";")):
                layout.fault(f"{where}:{number}: cannot read '{line.strip()}'")
                return None
        else:
            layout.fault(f"{where}: no complete COMPONENTS section")
            return None
    if sum(masters.values()) != declared:
        layout.fault(f"{where}: {sum(masters.values())} components, {declared} declared")
        return None
    return masters


def read_merge_log(layout):
    path = layout.logs / "6_1_merge.log"
    text = layout.read(path, "log")
    if text is None:
        return
    where = layout.where(path)
    seen = Counter()
    unread = []
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        kind = next((kind for kind, pattern in MERGE_LINES.items() if pattern.match(line)), None)
        if kind is None:
            unread.append((number, line))
        elif kind == "error":
            layout.fault(f"{where}:{number}: {line.strip()}")
        seen[kind] += 1
    layout.unread(path, unread)
    for kind, meaning in (("start", "start of the merge"), ("input", "GDS file read"),
                          ("no_orphans", "orphan check"), ("done", "end of the merge")):
        if not seen[kind]:
            layout.fault(f"{where}: no {meaning}")


# The kit's own GDS of a macro
def kit_gds(name):
    root = os.environ.get("PDK_ROOT")
    if not root:
        return None
    return Path(root) / PLATFORM / "libs.ref" / "sg13g2_sram" / "gds" / f"{name}.gds"


def shape_total(layout, cell):
    return sum(layout.cell(index).shapes(layer).size()
               for index in [cell.cell_index()] + list(cell.called_cells())
               for layer in layout.layer_indexes())


def compare_macro(layout, where, name, merged, cell, memo, db, cell_digest):
    path = kit_gds(name)
    if path is None or not path.is_file():
        layout.fault(f"macro {name} not compared, because its GDS is not in the kit "
                     f"({path or 'PDK_ROOT is not set'})")
        return
    kit = db.Layout()
    kit.read(str(path))
    if not kit.has_cell(name):
        layout.fault(f"macro {name} not compared, because {path} does not hold it")
        return
    if cell_digest(merged, cell, memo) != cell_digest(kit, kit.cell(name), {}):
        layout.fault(f"macro {name} in {where} differs from {path} "
                     f"({shape_total(merged, cell)} shapes in its cells against "
                     f"{shape_total(kit, kit.cell(name))})")


def check_gds(layout):
    faults = len(layout.faults)
    masters = read_components(layout)
    read_merge_log(layout)
    path = layout.results / "6_final.gds"
    where = layout.where(path)
    if not path.is_file():
        layout.fault(f"missing GDS {where}")
        return
    if path.stat().st_size == 0:
        layout.fault(f"empty GDS {where}")
        return
    try:
        import klayout.db as db
        from sram_gds import cell_digest
    except ImportError as error:
        layout.fault(f"{where} not read: {error}")
        return
    merged = db.Layout()
    try:
        merged.read(str(path))
    except RuntimeError as error:
        layout.fault(f"{where}: cannot read: {str(error).splitlines()[0]}")
        return
    tops = [cell.name for cell in merged.top_cells()]
    if tops != [layout.name]:
        layout.fault(f"{where}: top cells {', '.join(tops) or 'none'}, not {layout.name} alone")
        return
    top = merged.cell(layout.name)

    placed = Counter()
    for instance in top.each_inst():
        placed[merged.cell(instance.cell_index).name] += instance.cell_inst.size()
    macros = {}
    if masters is not None:
        macros = {name: count for name, count in masters.items()
                  if not name.startswith(CELL_PREFIX)}
        counted = layout.figures.get("macros")
        if counted is not None and counted != sum(macros.values()):
            layout.fault(f"6_final.def places {sum(macros.values())} macros, "
                         f"the sign-off report counts {counted}")

    # Every other cell placed in the top cell holds geometry
    for name in sorted(placed):
        if name not in macros and merged.cell(name).bbox().empty():
            layout.fault(f"cell {name} is placed in {where} but holds no geometry")

    # Every macro of the DEF, as often as there and as in the kit's GDS
    memo = {}
    for name, count in sorted(macros.items()):
        cell = merged.cell(name)
        if cell is None:
            layout.fault(f"macro {name} is not in {where}")
            continue
        if placed[name] != count:
            layout.fault(f"macro {name} is placed {placed[name]} times in {where} "
                         f"and {count} times in 6_final.def")
        if cell.is_ghost_cell() or cell.bbox().empty():
            layout.fault(f"macro {name} holds no geometry in {where}")
            continue
        compare_macro(layout, where, name, merged, cell, memo, db, cell_digest)

    if len(layout.faults) == faults:
        layout.gds = "merged"


# ============================================================================
# Table
# ============================================================================

# Figure columns: title, width and format
COLUMNS = (
    ("cells", 8, "{cells}"),
    ("macros", 6, "{macros}"),
    ("area_um2", 11, "{area:.0f}"),
    ("util%", 6, "{utilization:.1f}"),
    ("setup_slow", 10, "{setup_slack_slow:.3f}"),
    ("setup_fast", 10, "{setup_slack_fast:.3f}"),
    ("hold_slow", 9, "{hold_slack_slow:.3f}"),
    ("hold_fast", 9, "{hold_slack_fast:.3f}"),
    ("unrouted", 8, "{unrouted_nets}"),
    ("drc", 5, "{drc}"),
)


def header():
    titles = [f"{title:>{width}}" for title, width, _ in COLUMNS]
    return " ".join([f"{'layout':<12}"] + titles + [f"{'gds':>6}", "result"])


def row(layout):
    figures = dict(layout.figures)
    if "cell_area_um2" in figures and "macro_area_um2" in figures:
        figures["area"] = figures["cell_area_um2"] + figures["macro_area_um2"]
    cells = [f"{layout.name:<12}"]
    for _, width, form in COLUMNS:
        try:
            text = form.format(**figures)
        except KeyError:
            text = "-"
        cells.append(f"{text:>{width}}")
    cells.append(f"{layout.gds:>6}")
    cells.append("fail" if layout.faults else "pass")
    return " ".join(cells)


# A missing report, section, figure or line that cannot be read fails the
# run, as does any miss
def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    pnr_dir = Path(argv[1])
    layouts = [Layout(pnr_dir, name) for name in argv[2:]]

    for layout in layouts:
        if not layout.base.is_dir():
            layout.fault(f"no layout folder {layout.base}")
            continue
        read_signoff(layout)
        read_drc(layout)
        timing_and_routing(layout)
        check_gds(layout)

    print(header())
    for layout in layouts:
        print(row(layout))
    for layout in layouts:
        for fault in layout.faults:
            print(f"{layout.name}: {fault}")
    return 1 if any(layout.faults for layout in layouts) else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
