#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge coverage data, report RTL lines and branches
# ============================================================================
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# Verilator record types that count as branch arms
BRANCH_TYPES = {"branch"}
BRANCH_LINE_COMMENTS = {"case"}
COUNTED_TYPES = {"line", "branch"}

RECORD = re.compile(r"^C '(.*)' (\d+)$")
LINE_SPEC = re.compile(r"^\d+(-\d+)?$")


class CoverageError(Exception):
    pass


# ============================================================================
# Coverage data
# ============================================================================


def parse_record(text):
    fields = {}
    for part in text.split("\x01"):
        if not part:
            continue
        key, sep, value = part.partition("\x02")
        if not sep:
            raise CoverageError(f"record field without a value: {part!r}")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise CoverageError(f"record without field {key}: {text!r}")
    return fields


def expand_lines(spec):
    lines = set()
    for item in spec.split(","):
        if not LINE_SPEC.match(item):
            raise CoverageError(f"unreadable line list {spec!r}")
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_dat(path):
    records = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = RECORD.match(raw)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        records.append((parse_record(match.group(1)), int(match.group(2))))
    return records


def merge(tool, inputs, merged, annotate):
    run = [tool, "--write", str(merged)] + [str(p) for p in inputs]
    result = subprocess.run(run, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise CoverageError(f"merge failed: {result.stderr.strip()}")
    run = [tool, "--annotate", str(annotate), "--annotate-min", "1", str(merged)]
    result = subprocess.run(run, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"annotation failed: {result.stderr.strip()}")


# ============================================================================
# Exclusions
# ============================================================================


def sim_only_lines(text, macro):
    """Lines that exist only when MACRO is not defined."""
    lines = set()
    stack = []
    for number, raw in enumerate(text.splitlines(), 1):
        words = raw.split()
        word = words[0] if words else ""
        named = len(words) > 1 and words[1] == macro
        outer = bool(stack and stack[-1][0])
        if word in ("`ifdef", "`ifndef"):
            # [sim-only now, sim-only in the else part]
            if named:
                stack.append([outer or word == "`ifndef", outer or word == "`ifdef"])
            else:
                stack.append([outer, outer])
        elif word in ("`else", "`elsif") and stack:
            stack[-1][0] = stack[-1][1]
        elif word == "`endif" and stack:
            stack.pop()
        if (stack and stack[-1][0]) or (word == "`endif" and outer):
            lines.add(number)
    return lines


def function_lines(source, function, name, number):
    """Lines from the header of a function to its endfunction."""
    header = re.compile(rf"^\s*function\b.*\b{re.escape(function)}\s*\(")
    for first, raw in enumerate(source, 1):
        if header.search(raw):
            for last in range(first, len(source) + 1):
                if source[last - 1].strip().startswith("endfunction"):
                    return set(range(first, last + 1))
    raise CoverageError(f"exclusions line {number}: {name} has no function {function}")


class Exclusion:
    def __init__(self, number, fields):
        self.number = number
        self.kind = fields[0]
        self.pattern = fields[1]
        self.used = 0
        if self.kind in ("ifndef", "function") and len(fields) == 4:
            self.name = fields[2]
            self.reason = fields[3]
        elif self.kind == "lines" and len(fields) == 5:
            first, _, last = fields[2].partition("-")
            self.first = int(first)
            self.last = int(last or first)
            self.anchor = fields[3]
            self.reason = fields[4]
        else:
            raise CoverageError(f"exclusions line {number}: unknown form")
        if not self.reason:
            raise CoverageError(f"exclusions line {number}: no reason given")

    def lines(self, name, text):
        if not fnmatch.fnmatch(name, self.pattern):
            return set()
        if self.kind == "ifndef":
            return sim_only_lines(text, self.name)
        source = text.splitlines()
        if self.kind == "function":
            return function_lines(source, self.name, name, self.number)
        if self.first > len(source) or self.anchor not in source[self.first - 1]:
            raise CoverageError(
                f"exclusions line {self.number}: {name}:{self.first} no longer reads "
                f"{self.anchor!r}"
            )
        return set(range(self.first, self.last + 1))


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        rules.append(Exclusion(number, [field.strip() for field in raw.split("|")]))
    return rules


# ============================================================================
# Figures
# ============================================================================


class FileFigures:
    def __init__(self):
        self.points = {}
        self.excluded = set()
        self.line_total = 0
        self.line_hit = 0
        self.branch_total = 0
        self.branch_hit = 0
        self.missed_lines = []
        self.missed_branches = []


def point_lines(fields):
    if "S" in fields:
        return expand_lines(fields["S"])
    if fields["t"] == "line":
        return {int(fields["l"])}
    return set()


def figures(root, records, rules):
    files = defaultdict(FileFigures)
    user = {}
    for fields, count in records:
        kind = fields["t"]
        name = fields["f"]
        path = (root / name).resolve() if not Path(name).is_absolute() else Path(name)
        key = (int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        if kind == "user":
            label = f"{name}:{key[0]} {fields.get('o', '')}"
            user[label] = user.get(label, 0) + count
            continue
        if kind not in COUNTED_TYPES:
            continue
        try:
            rel = str(path.relative_to(root))
        except ValueError:
            continue
        if not rel.startswith("rtl/"):
            continue
        entry = files[rel].points.setdefault(key, [0, point_lines(fields)])
        entry[0] += count

    for rel, fig in files.items():
        text = (root / rel).read_text(errors="replace")
        excluded_lines = set()
        for rule in rules:
            matched = rule.lines(rel, text)
            hits = [k for k in fig.points if k[0] in matched]
            rule.used += len(hits)
            excluded_lines |= matched
        line_state = {}
        for key, (count, lines) in sorted(fig.points.items()):
            line, _, kind, comment = key
            if line in excluded_lines:
                fig.excluded.add(key)
                continue
            if kind in BRANCH_TYPES or (kind == "line" and comment in BRANCH_LINE_COMMENTS):
                fig.branch_total += 1
                if count:
                    fig.branch_hit += 1
                else:
                    fig.missed_branches.append((line, comment))
            for number in lines - excluded_lines:
                line_state[number] = line_state.get(number, True) and count > 0
        fig.line_total = len(line_state)
        fig.line_hit = sum(1 for hit in line_state.values() if hit)
        fig.missed_lines = sorted(n for n, hit in line_state.items() if not hit)
    return files, user


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number <= spans[-1][1] + 2:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def compiled_files(build, sources, root):
    seen = set()
    for source in sources:
        for listing in (build / source).glob("obj*/*__verFiles.dat"):
            for raw in listing.read_text(errors="replace").splitlines():
                match = re.search(r'"([^"]+\.s?v)"$', raw)
                if match:
                    path = Path(match.group(1))
                    path = path if path.is_absolute() else root / path
                    seen.add(str(path.resolve()))
    return seen


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()
    root = args.root.resolve()
    report = []

    def say(line=""):
        print(line)
        report.append(line)

    # Sources
    say("coverage sources")
    good = []
    for source in args.sources:
        status = args.build / "status" / source
        code = status.read_text().strip() if status.exists() else "none"
        state = "ok" if code == "0" else f"failed (exit {code}, see logs/{source}.log)"
        say(f"  {source:<8} {state}")
        if code == "0":
            good.append(source)
    missing = [s for s in args.sources if s not in good]

    inputs = sorted((args.build / "data").glob("*.dat"))
    if not inputs:
        raise CoverageError("no coverage data was written")
    merged = args.build / "merged.dat"
    merge(args.tool, inputs, merged, args.build / "annotate")
    records = read_dat(merged)
    rules = read_exclusions(args.exclusions)
    files, user = figures(root, records, rules)

    # Per file
    built = compiled_files(args.build, good, root)
    say()
    say(f"{'file':<28} {'lines':>15} {'branches':>15} {'excluded':>9}")
    line_hit = line_total = branch_hit = branch_total = 0
    unbuilt = []
    for path in sorted((root / "rtl").glob("*.sv")):
        rel = str(path.relative_to(root))
        fig = files.get(rel)
        if fig is None:
            if str(path.resolve()) in built:
                say(f"{rel:<28} {'no statements':>15}")
            else:
                say(f"{rel:<28} {'not built':>15}")
                unbuilt.append(rel)
            continue
        line_hit += fig.line_hit
        line_total += fig.line_total
        branch_hit += fig.branch_hit
        branch_total += fig.branch_total
        lines = f"{fig.line_hit}/{fig.line_total} {percent(fig.line_hit, fig.line_total):5.1f}%"
        branches = (
            f"{fig.branch_hit}/{fig.branch_total} "
            f"{percent(fig.branch_hit, fig.branch_total):5.1f}%"
        )
        say(f"{rel:<28} {lines:>15} {branches:>15} {len(fig.excluded):>9}")
    total_lines = percent(line_hit, line_total)
    total_branches = percent(branch_hit, branch_total)
    lines = f"{line_hit}/{line_total} {total_lines:5.1f}%"
    branches = f"{branch_hit}/{branch_total} {total_branches:5.1f}%"
    say(f"{'total':<28} {lines:>15} {branches:>15}")
    if unbuilt:
        say(f"the total leaves out {len(unbuilt)} files that no source built")

    # Cover points
    say()
    if user:
        missed_user = sorted(label for label, count in user.items() if not count)
        say(f"cover points: {len(user) - len(missed_user)}/{len(user)} reached")
        for label in missed_user:
            say(f"  not reached: {label}")
    else:
        missed_user = []
        say("cover points: none in the compiled sources")

    # Exclusions
    for rule in rules:
        if not rule.used:
            say(f"exclusions line {rule.number}: matches no coverage point")

    # Largest uncovered areas
    say()
    say("largest uncovered line ranges")
    spans = []
    for rel, fig in files.items():
        for first, last in ranges(fig.missed_lines):
            count = sum(1 for n in fig.missed_lines if first <= n <= last)
            spans.append((count, rel, first, last))
    for count, rel, first, last in sorted(spans, key=lambda s: (-s[0], s[1], s[2]))[:25]:
        say(f"  {rel}:{first}-{last}  {count} lines")

    detail = args.build / "missed.txt"
    with detail.open("w") as out:
        for rel in sorted(files):
            fig = files[rel]
            for line, comment in fig.missed_branches:
                out.write(f"{rel}:{line} branch {comment}\n")
            for first, last in ranges(fig.missed_lines):
                out.write(f"{rel}:{first}-{last} lines\n")

    # Verdict
    say()
    failures = []
    if missing:
        failures.append("failed sources: " + " ".join(missing))
    if unbuilt:
        failures.append(f"{len(unbuilt)} RTL files built by no source")
    if total_lines < args.min:
        failures.append(f"lines {total_lines:.1f}% below {args.min:g}%")
    if total_branches < args.min:
        failures.append(f"branches {total_branches:.1f}% below {args.min:g}%")
    if missed_user:
        failures.append(f"{len(missed_user)} cover points not reached")
    say("coverage: " + ("FAIL, " + "; ".join(failures) if failures else "PASS"))
    (args.build / "report.txt").write_text("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError) as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
