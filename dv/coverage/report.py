#!/usr/bin/env python3
# ============================================================================
# report.py : unit table and cover points of a coverage run
# ============================================================================
# usage: report.py units RTL_INFO TOP_INFO UNITS_TSV MINIMUM
#        report.py covers MERGED_DAT COVER_POINTS_TSV
#        report.py flatten MERGED_DAT OUT_DAT
# The figures are sums of the lcov records (DA and BRDA lines) of each file,
# the same counts that lcov --summary gives for the whole RTL.
import fnmatch
import os
import re
import sys


def read_table(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        first, rest = line.rstrip("\n").split("\t", 1)
        rows.append((first, rest))
    return rows


def read_info(path):
    files = {}
    current = None
    for line in open(path):
        line = line.strip()
        if line.startswith("SF:"):
            current = files.setdefault(os.path.basename(line[3:]), {"lines": {}, "branches": []})
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            hits = current["lines"]
            hits[number] = hits.get(number, 0) + int(count)
        elif line.startswith("BRDA:") and current is not None:
            # one record a coverage point, as lcov counts them
            taken = line[5:].split(",")[3]
            current["branches"].append(0 if taken == "-" else int(taken))
        elif line == "end_of_record":
            current = None
    return files


def figures(files, names):
    lines = [0, 0]
    branches = [0, 0]
    for name in names:
        record = files.get(name)
        if record is None:
            continue
        lines[0] += sum(1 for count in record["lines"].values() if count > 0)
        lines[1] += len(record["lines"])
        branches[0] += sum(1 for count in record["branches"] if count > 0)
        branches[1] += len(record["branches"])
    return lines, branches


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else None


def text(pair):
    value = percent(pair)
    return "   -    " if value is None else f"{value:6.1f} %"


def units(rtl_info, top_info, units_tsv, minimum):
    files = read_info(rtl_info)
    top = read_info(top_info)
    table = read_table(units_tsv)
    status = 0

    owner = {}
    for unit, patterns in table:
        for name in files:
            if any(fnmatch.fnmatch(name, pattern) for pattern in patterns.split()):
                if name in owner:
                    print(f"coverage: {name} belongs to {owner[name]} and {unit}")
                    status = 1
                owner[name] = unit
    for name in sorted(files):
        if name not in owner:
            print(f"coverage: {name} belongs to no unit of {units_tsv}")
            status = 1

    print()
    print(f"{'Unit':<14}{'Lines':>10}{'Num':>7}{'Branches':>11}{'Num':>7}"
          f"{'Top lines':>12}{'Top branches':>14}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit, _ in table:
        names = [name for name in files if owner.get(name) == unit]
        lines, branches = figures(files, names)
        top_lines, top_branches = figures(top, names)
        total_lines = [a + b for a, b in zip(total_lines, lines)]
        total_branches = [a + b for a, b in zip(total_branches, branches)]
        flag = ""
        if lines[1] == 0:
            flag = "  no coverage points"
            status = 1
        elif percent(lines) < minimum or (branches[1] and percent(branches) < minimum):
            flag = f"  BELOW {minimum:g} %"
            status = 1
        print(f"{unit:<14}{text(lines):>10}{lines[1]:>7}{text(branches):>11}{branches[1]:>7}"
              f"{text(top_lines):>12}{text(top_branches):>14}{flag}")
    flag = ""
    if percent(total_lines) < minimum or percent(total_branches) < minimum:
        flag = f"  BELOW {minimum:g} %"
        status = 1
    print(f"{'total':<14}{text(total_lines):>10}{total_lines[1]:>7}{text(total_branches):>11}"
          f"{total_branches[1]:>7}{'':>12}{'':>14}{flag}")
    print()
    return status


# Coverage data records: C '<key><value>...' count, keys and values
# separated by the control characters 0x01 and 0x02
RECORD = re.compile(r"^C '(.*)' (\d+)$")


# A point is written once for each hierarchy that holds it: each instance,
# parameter set and testbench. Dropping the hierarchy field lets
# verilator_coverage sum the points of one source position, so a line or
# branch of the RTL counts once, as hit when any testbench hit it.
def flatten(merged, out_path):
    with open(out_path, "w", errors="surrogateescape") as out:
        for line in open(merged, errors="surrogateescape"):
            match = RECORD.match(line.rstrip("\n"))
            if not match:
                out.write(line)
                continue
            items = [item for item in match.group(1).split("\x01") if not item.startswith("h\x02")]
            out.write("C '%s' %s\n" % ("\x01".join(items), match.group(2)))
    return 0


def covers(merged, points_tsv):
    counts = {}
    for line in open(merged, errors="replace"):
        match = RECORD.match(line.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        hier = fields.get("h", "")
        if fields.get("t") != "user" or ".u_cover." not in hier:
            continue
        label = hier.split(".u_cover.", 1)[1]
        counts[label] = counts.get(label, 0) + int(match.group(2))

    status = 0
    table = read_table(points_tsv)
    if not counts:
        print(f"coverage: no cover point of pen_cover in {merged}")
        status = 1
    print(f"{'Cover point':<28}{'Hits':>9}  Test plan")
    for label, plan in table:
        count = counts.get(label)
        if count is None:
            state = "  MISSING"
            status = 1
        elif count == 0:
            state = "  NOT HIT"
            status = 1
        else:
            state = ""
        shown = "-" if count is None else str(count)
        print(f"{label:<28}{shown:>9}  {plan}{state}")
    listed = {label for label, _ in table}
    for label in sorted(set(counts) - listed):
        print(f"{label:<28}{counts[label]:>9}  not listed in {points_tsv}")
        status = 1
    hit = sum(1 for label, _ in table if counts.get(label))
    print(f"coverage: {hit} of {len(table)} cover points hit")
    return status


def main():
    if len(sys.argv) == 6 and sys.argv[1] == "units":
        sys.exit(units(sys.argv[2], sys.argv[3], sys.argv[4], float(sys.argv[5])))
    if len(sys.argv) == 4 and sys.argv[1] == "covers":
        sys.exit(covers(sys.argv[2], sys.argv[3]))
    if len(sys.argv) == 4 and sys.argv[1] == "flatten":
        sys.exit(flatten(sys.argv[2], sys.argv[3]))
    print(__doc__ or "usage: report.py units|covers|flatten ...")
    sys.exit(2)


if __name__ == "__main__":
    main()
