#!/usr/bin/env bash
# ============================================================================
# run_top.sh : top-level tests with one coverage file each
# ============================================================================
# usage: run_top.sh BINARY LIST KNOWN_FAILURES RUN_DIR DATA_DIR JOBS TIMEOUT CASES_DIR
set -u
bin=$1
list=$2
known=$3
run=$4
data=$5
jobs=$6
limit=$7
cases=$8

[ -x "$bin" ] || { echo "missing testbench binary $bin"; exit 1; }
[ -f "$list" ] || { echo "missing test list $list"; exit 1; }
rm -rf "$run"
mkdir -p "$run" "$data"

# Each run leaves its exit code, and its wall seconds and CPU times
run_one() {
  local name=$1 seed=$2
  shift 2
  local base="$RUN/${name}_${seed}"
  local begin
  begin=$(date +%s)
  timeout "$LIMIT" "$BIN" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +cases="$CASES" +verilator+coverage+file+"$base.dat" "$@" \
    > "$base.log" 2>&1
  echo $? > "$base.rc"
  echo $(($(date +%s) - begin)) > "$base.wall"
  times > "$base.times"
}
export -f run_one
export BIN=$bin RUN=$run CASES=$cases LIMIT=$limit

grep -v '^\s*\(#\|$\)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Only a passing test hands over its data. A listed known failure is
# reported and not counted, as in the test target.
passed=0
failed=0
known_count=0
while read -r name seed rest; do
  case "$name" in '' | \#*) continue ;; esac
  base="$run/${name}_${seed}"
  rc=$(cat "$base.rc" 2> /dev/null || echo 1)
  if [ "$rc" = 0 ] && grep -q "^PASS $name " "$base.log"; then
    if [ -s "$base.dat" ]; then
      cp "$base.dat" "$data/top_${name}_${seed}.dat"
      passed=$((passed + 1))
      echo "PASS  $name seed=$seed"
    else
      failed=$((failed + 1))
      echo "NODATA $name seed=$seed  (passed, but wrote no coverage file)"
    fi
  else
    [ "$rc" = 124 ] && why="timed out after $limit s" || why="exit $rc"
    reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2> /dev/null)
    if [ -n "$reason" ]; then
      known_count=$((known_count + 1))
      echo "KNOWN $name seed=$seed  ($why, no data)  $reason"
    else
      failed=$((failed + 1))
      echo "FAIL  $name seed=$seed  ($why, no data, log $base.log)"
    fi
  fi
done < "$list"

# Cost of each run, longest first
for times in "$run"/*.times; do
  [ -f "$times" ] || continue
  base=$(basename "$times" .times)
  awk -v base="$base" -v wall="$(cat "${times%.times}.wall" 2> /dev/null)" 'NR == 2 {
    gsub(/,/, ".")
    split($1, user, /[ms]/)
    split($2, kernel, /[ms]/)
    printf "%8.1f %6s %s\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2], wall, base
  }' "$times"
done | sort -rn > "$run/cost.txt"
awk '{ cpu += $1 } END { printf "CPU time of the runs: %.1f min\n", cpu / 60 }' "$run/cost.txt"

echo "$known_count known failures, no data"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
