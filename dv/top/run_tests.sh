#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run a list of top-level tests and tally them
# ============================================================================
# usage: run_tests.sh BINARY LIST KNOWN_FAILURES LOG_DIR JOBS CASES_DIR
set -u
bin=$1
list=$2
known=$3
logs=$4
jobs=${5:-4}
cases=${6:-dv/tests/cases}
mkdir -p "$logs"
rm -rf "$logs"/reedsolo_* "$logs"/*.log.wall "$logs"/*.log.times

[ -x "$bin" ] || { echo "missing testbench binary $bin"; echo "0 passed, 1 failed"; exit 1; }
[ -f "$list" ] || { echo "missing test list $list"; echo "0 passed, 1 failed"; exit 1; }

# Shards of one test and seed are told apart by their first pattern
log_name() {
  local name=$1 seed=$2 shard=""
  shift 2
  for arg in "$@"; do
    case "$arg" in +pattern_first=*) shard="_p${arg#+pattern_first=}" ;; esac
  done
  echo "${name}_${seed}${shard}"
}

# Each run leaves its exit code, and its wall seconds and CPU times
run_one() {
  local name=$1 seed=$2
  local log begin
  log="$LOGS/$(log_name "$@").log"
  shift 2
  begin=$(date +%s)
  timeout 3600 "$BIN" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +cases="$CASES" +dump="$LOGS/reedsolo_$(basename "$log" .log)" "$@" > "$log" 2>&1
  echo $? > "$log.rc"
  echo $(($(date +%s) - begin)) > "$log.wall"
  times > "$log.times"
}
export -f log_name run_one
export BIN=$bin LOGS=$logs CASES=$cases

grep -v '^\s*\(#\|$\)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known_count=0
while read -r name seed rest; do
  case "$name" in ''|\#*) continue ;; esac
  # shellcheck disable=SC2086
  base=$(log_name "$name" "$seed" $rest)
  log="$logs/$base.log"
  shard=""
  [ "$base" = "${name}_${seed}" ] || shard=" pattern_first=${base##*_p}"
  rc=$(cat "$log.rc" 2>/dev/null || echo 1)
  reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ "$rc" = 0 ] && grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
    echo "PASS  $name seed=$seed$shard${reason:+  (listed as a known failure)}"
  elif [ -n "$reason" ]; then
    known_count=$((known_count + 1))
    echo "KNOWN $name seed=$seed$shard  $reason"
  else
    failed=$((failed + 1))
    echo "FAIL  $name seed=$seed$shard  (log $log)"
    grep -m 5 'FAIL' "$log" | sed 's/^/      /'
  fi
done < "$list"

# RS results of the model, dumped by the RS tests, decoded again by reedsolo
for dir in "$logs"/reedsolo_*; do
  [ -d "$dir" ] || continue
  if python3 "$(dirname "$0")/../check/check_reedsolo.py" "$dir" > "$dir/check.log" 2>&1; then
    passed=$((passed + 1))
    echo "PASS  reedsolo ${dir##*/reedsolo_}"
  else
    failed=$((failed + 1))
    echo "FAIL  reedsolo ${dir##*/reedsolo_}  (log $dir/check.log)"
    grep -m 5 'FAIL' "$dir/check.log" | sed 's/^/      /'
  fi
done

# Cost of each run, longest first
for times in "$logs"/*.log.times; do
  [ -f "$times" ] || continue
  base=$(basename "$times" .log.times)
  awk -v base="$base" -v wall="$(cat "${times%.times}.wall" 2> /dev/null)" 'NR == 2 {
    gsub(/,/, ".")
    split($1, user, /[ms]/)
    split($2, kernel, /[ms]/)
    printf "%8.1f %6s %s\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2], wall, base
  }' "$times"
done | sort -rn > "$logs/cost.txt"
awk '{ cpu += $1 } END { printf "CPU time of the runs: %.1f min\n", cpu / 60 }' "$logs/cost.txt"

echo "$known_count known failures, not counted"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
