#!/usr/bin/env python3
# ============================================================================
# sum_shards.py : sum the shards of a pattern measurement
# ============================================================================
import argparse
import re
import sys
from fractions import Fraction
from pathlib import Path

TESTS = {"recovery": "accept_recovery", "cer": "cer"}

PATTERN = re.compile(
    r"^PATTERN (?P<label>\S+) (?P<index>\d+) erased=(?P<erased>\d+) hash=(?P<hash>[0-9a-f]{8}) "
    r"outcome=(?P<outcome>\d+) complete=(?P<complete>[01]) inactivations=(?P<inactivations>\d+) "
    r"cap_erasures=(?P<cap_erasures>[01]) recovered=(?P<recovered>\d+) unrecovered=(?P<unrecovered>\d+)$"
)
SHARD_RECOVERY = re.compile(
    r"^SHARD (?P<label>ira_recovery) first=(?P<first>\d+) patterns=(?P<patterns>\d+) "
    r"recovered=(?P<recovered>\d+) inactivated=(?P<inactivated>\d+) inactivations=(?P<inactivations>\d+)$"
)
SHARD_CER = re.compile(
    r"^SHARD (?P<label>cer_\d\.\d\d) code=(?P<n>\d+),(?P<k>\d+) first=(?P<first>\d+) "
    r"patterns=(?P<patterns>\d+) iterative_failed=(?P<iterative_failed>\d+) ml_failed=(?P<ml_failed>\d+) "
    r"inactivations=(?P<inactivations>\d+) singleton=(?P<singleton>\d\.\d{4}e[+-]\d+)$"
)


class SumError(Exception):
    pass


# ============================================================================
# Test list
# ============================================================================


# Every line of the list that runs the test must be a shard, and the shards
# must cover patterns 0 to total - 1 once each.
def read_shards(list_path, test, total):
    shards = []
    for number, line in enumerate(list_path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#") or fields[0] != test:
            continue
        if len(fields) < 2 or not fields[1].isdigit():
            raise SumError(f"{list_path}:{number}: no seed")
        args = dict(field[1:].split("=", 1) for field in fields[2:] if field.startswith("+") and "=" in field)
        if "pattern_first" not in args or "patterns" not in args:
            raise SumError(f"{list_path}:{number}: {test} without +pattern_first and +patterns")
        if not args["pattern_first"].isdigit() or not args["patterns"].isdigit():
            raise SumError(f"{list_path}:{number}: pattern range is not a pair of decimal numbers")
        shards.append((int(fields[1]), int(args["pattern_first"]), int(args["patterns"])))

    if not shards:
        raise SumError(f"{list_path}: no shard of {test}")
    if len({seed for seed, _, _ in shards}) != 1:
        raise SumError(f"{list_path}: shards of {test} have different seeds")
    expected = 0
    for _, first, patterns in sorted(shards, key=lambda shard: shard[1]):
        if first != expected or patterns == 0:
            raise SumError(f"{list_path}: shards of {test} do not cover patterns 0 to {total - 1} once each")
        expected = first + patterns
    if expected != total:
        raise SumError(f"{list_path}: shards of {test} cover {expected} patterns, not {total}")
    return shards


# ============================================================================
# Shard logs
# ============================================================================


def read_log(logs, test, seed, first, patterns, shard_line):
    base = logs / f"{test}_{seed}_p{first}"
    log, rc_file = base.with_suffix(".log"), base.with_suffix(".log.rc")
    if not log.exists() or not rc_file.exists():
        raise SumError(f"{log}: missing")
    rc = rc_file.read_text().strip()
    if rc != "0":
        raise SumError(f"{log}: exit {rc}")
    lines = log.read_text(errors="replace").splitlines()
    passes = [line for line in lines if re.match(rf"^PASS {test} seed={seed} cycles=\d+ failures=0$", line)]
    if len(passes) != 1:
        raise SumError(f"{log}: no single PASS line")

    totals = {}
    outcomes = {}
    for line in lines:
        if line.startswith("SHARD"):
            match = shard_line.match(line)
            if not match:
                raise SumError(f"{log}: unparsed line: {line}")
            label = match["label"]
            if label in totals:
                raise SumError(f"{log}: second SHARD line for {label}")
            if int(match["first"]) != first or int(match["patterns"]) != patterns:
                raise SumError(f"{log}: {label} ran patterns other than {first} to {first + patterns - 1}")
            totals[label] = match.groupdict()
        elif line.startswith("PATTERN"):
            match = PATTERN.match(line)
            if not match:
                raise SumError(f"{log}: unparsed line: {line}")
            outcomes.setdefault(match["label"], []).append(match.groupdict())

    if not totals:
        raise SumError(f"{log}: no SHARD line")
    for label in totals:
        indices = [int(row["index"]) for row in outcomes.get(label, [])]
        if indices != list(range(first, first + patterns)):
            raise SumError(f"{log}: PATTERN lines of {label} are not patterns {first} to {first + patterns - 1}")
    for label in outcomes:
        if label not in totals:
            raise SumError(f"{log}: PATTERN lines of {label} without a SHARD line")
    return totals, outcomes


def agree(log, label, name, stated, counted):
    if int(stated) != counted:
        raise SumError(f"{log}: {label} states {name}={stated}, its PATTERN lines give {counted}")


# ============================================================================
# Measurements
# ============================================================================


def sum_recovery(shards, logs, total, target):
    recovered = inactivated = inactivations = 0
    for seed, first, patterns in shards:
        totals, outcomes = read_log(logs, "accept_recovery", seed, first, patterns, SHARD_RECOVERY)
        rows = outcomes["ira_recovery"]
        shard = totals["ira_recovery"]
        where = f"accept_recovery_{seed}_p{first}"
        agree(where, "ira_recovery", "recovered", shard["recovered"], sum(int(row["complete"]) for row in rows))
        agree(where, "ira_recovery", "inactivated", shard["inactivated"],
              sum(int(row["inactivations"]) > 0 for row in rows))
        agree(where, "ira_recovery", "inactivations", shard["inactivations"],
              sum(int(row["inactivations"]) for row in rows))
        recovered += int(shard["recovered"])
        inactivated += int(shard["inactivated"])
        inactivations += int(shard["inactivations"])

    met = Fraction(recovered, total) >= Fraction(target)
    print(f"MEASURE {'ira_recovery':<16} recovered={recovered}/{total} rate={recovered / total:.4f} "
          f"inactivated={inactivated} inactivations={inactivations} target={target} "
          f"{'met' if met else 'MISSED'} (make top-cycles, {len(shards)} shards)")
    return met


def sum_cer(shards, logs, total):
    points = None
    sums = {}
    for seed, first, patterns in shards:
        totals, outcomes = read_log(logs, "cer", seed, first, patterns, SHARD_CER)
        where = f"cer_{seed}_p{first}"
        if points is None:
            points = list(totals)
        elif list(totals) != points:
            raise SumError(f"{where}: points differ from the other shards")
        for label, shard in totals.items():
            rows = outcomes[label]
            whole = [row["complete"] == "1" for row in rows]
            peeled = [w and row["inactivations"] == "0" and row["cap_erasures"] == "0" for w, row in zip(whole, rows)]
            agree(where, label, "ml_failed", shard["ml_failed"], whole.count(False))
            agree(where, label, "iterative_failed", shard["iterative_failed"], peeled.count(False))
            agree(where, label, "inactivations", shard["inactivations"],
                  sum(int(row["inactivations"]) for row in rows))
            point = sums.setdefault(label, {"iterative": 0, "ml": 0, "inact": 0, "code": None, "singleton": None})
            for key, value in (("code", (shard["n"], shard["k"])), ("singleton", shard["singleton"])):
                if point[key] is not None and point[key] != value:
                    raise SumError(f"{where}: {label} {key} differs from the other shards")
                point[key] = value
            point["iterative"] += int(shard["iterative_failed"])
            point["ml"] += int(shard["ml_failed"])
            point["inact"] += int(shard["inactivations"])

    n, k = sums[points[0]]["code"]
    seed = shards[0][0]
    print(f"CER    code ({n}, {k}), {total} patterns a point in {len(shards)} shards, 16-byte segments, seed {seed}")
    print(f"CER    {'epsilon':>8}  {'iterative':>10}  {'ML':>10}  {'Singleton':>10}  {'inact (mean)':>12}")
    for label in points:
        point = sums[label]
        print(f"CER    {float(label[4:]):8.2f}  {point['iterative'] / total:10.4f}  {point['ml'] / total:10.4f}  "
              f"{float(point['singleton']):10.2e}  {point['inact'] / total:12.1f}")
    print("CER    measured on the RTL (make top-cer); every record is checked against the model")
    return True


def main():
    parser = argparse.ArgumentParser(description="Sum the shards of a pattern measurement.")
    parser.add_argument("measurement", choices=sorted(TESTS))
    parser.add_argument("list", type=Path)
    parser.add_argument("logs", type=Path)
    parser.add_argument("--total", type=int, required=True, help="patterns that the shards must cover")
    parser.add_argument("--target", default="0.99", help="least recovered fraction (recovery only)")
    args = parser.parse_args()

    try:
        shards = read_shards(args.list, TESTS[args.measurement], args.total)
        if args.measurement == "recovery":
            ok = sum_recovery(shards, args.logs, args.total, args.target)
        else:
            ok = sum_cer(shards, args.logs, args.total)
    except (SumError, OSError, ValueError) as error:
        print(f"FAIL   {args.measurement} shards: {error}")
        return 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
