#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# usage: run.sh [ID...]   (default: every row with a test that is not waived)
# These are deliberate test bugs. Each is applied to a copy of the sources
# under build/mutants, never to the design itself.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=$PWD/build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}

# The copies differ from each other in one RTL file. With the compiler cache
# rooted at the repository, which holds the copies, each build compiles only
# what its mutant changed, and the unmutated build finds what the test stage
# of the same run compiled when both share CCACHE_DIR.
export CCACHE_BASEDIR=$PWD
export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}

# An equivalence proof runs beside other rows, with two partitions at a time
export EQUIV_JOBS=${EQUIV_JOBS:-2}

# Unit testbenches stop at their first failing test. The verdict is that of a
# full run, because every test before the failure runs as it would there.
export UNIT_ARGS=+first_failure

# CPU seconds of the finished children of a shell, from its times builtin
# written to a file
children_cpu() {
  awk 'NR == 2 {
    gsub(/,/, ".")
    split($1, user, /[ms]/)
    split($2, kernel, /[ms]/)
    printf "%.1f\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2]
  }' "$1"
}

# Build and run of a row, in CPU and wall seconds, into build/mutants/cost
record_cost() {
  local id=$1 build_begin=$2 run_begin=$3 end=$4 times=$5
  local build_cpu run_cpu
  build_cpu=$(awk -v a="$(children_cpu "$times.0")" -v b="$(children_cpu "$times.1")" 'BEGIN { print b - a }')
  run_cpu=$(awk -v a="$(children_cpu "$times.1")" -v b="$(children_cpu "$times.2")" 'BEGIN { print b - a }')
  mkdir -p "$work/cost"
  echo "$id $build_cpu $run_cpu $((run_begin - build_begin)) $((end - run_begin))" > "$work/cost/$id"
}

# One mutant
if [ "${1:-}" = "--one" ]; then
  id=$2
  IFS=$'\t' read -r _ unit class file line op old new test binary < <(awk -F'\t' -v i="$id" '$1 == i' "$table")
  if [ "$test" = "equivalent" ]; then
    mkdir -p "$work/equiv"
    begin=$(date +%s)
    times > "$work/equiv/$id.times.0"
    cp "$work/equiv/$id.times.0" "$work/equiv/$id.times.1"
    if EQUIV_WORK=$work/equiv dv/mutants/equiv/run.sh "$id" > /dev/null 2>&1; then
      echo "mutant $id ($unit $class, equivalence proof): proved"
    else
      echo "mutant $id ($unit $class, equivalence proof): SURVIVED"
    fi
    times > "$work/equiv/$id.times.2"
    record_cost "$id" "$begin" "$begin" "$(date +%s)" "$work/equiv/$id.times"
    exit 0
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  python3 dv/mutants/apply.py "$copy/$file" "$file" "$line" "$old" "$new"
  case $? in
    0) ;;
    1)
      echo "mutant $id ($unit $class): line gone"
      exit 0
      ;;
    *)
      echo "mutant $id ($unit $class): row not committed, line not followed"
      exit 0
      ;;
  esac

  # The binary is built first, so that build and run are timed apart. A
  # build that fails leaves no binary, and the row's test then reports it.
  case $test in
    top-*) build=top-build ;;
    *) build=$binary ;;
  esac
  build_begin=$(date +%s)
  times > "$copy/times.0"
  make -C "$copy" --no-print-directory "$build" > "$copy/build.log" 2>&1
  times > "$copy/times.1"
  run_begin=$(date +%s)
  if make -C "$copy" --no-print-directory $test > "$copy/run.log" 2>&1; then
    echo "mutant $id ($unit $class, $test): SURVIVED"
  elif [ ! -x "$copy/$binary" ]; then
    echo "mutant $id ($unit $class, $test): not built"
  else
    echo "mutant $id ($unit $class, $test): killed"
  fi
  times > "$copy/times.2"
  record_cost "$id" "$build_begin" "$run_begin" "$(date +%s)" "$copy/times"
  exit 0
fi

mkdir -p "$work"
rm -rf "$work/cost"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^[0-9]+$/ && $9 != "-" && $9 !~ /^waived/ { print $1 }' "$table")
fi

# With top-level rows to run, an unmutated copy builds the top level once
# first, which fills the cache and shows that the design itself builds
top_rows=$(for id in "${ids[@]}"; do awk -F'\t' -v i="$id" '$1 == i && $9 ~ /^top-/' "$table"; done)
warm=$work/unmutated
if [ -n "$top_rows" ]; then
  rm -rf "$warm"
  mkdir -p "$warm"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$warm" -xf -
  begin=$(date +%s)
  times > "$warm/times.0"
  if ! make -C "$warm" --no-print-directory top-build > "$warm/build.log" 2>&1; then
    tail -20 "$warm/build.log"
    echo "mutants: the unmutated design does not build"
    exit 1
  fi
  times > "$warm/times.1"
  echo "unmutated top-level build: CPU $(awk -v a="$(children_cpu "$warm/times.0")" \
    -v b="$(children_cpu "$warm/times.1")" 'BEGIN { print b - a }') s, wall $(($(date +%s) - begin)) s"
fi

# Rows that run to a cycle watchdog and the equivalence proofs take longest,
# so they start first
order=$(for id in "${ids[@]}"; do
  test=$(awk -F'\t' -v i="$id" '$1 == i { print $9 }' "$table")
  case "$test" in
    *watchdog*) rank=0 ;;
    equivalent) rank=1 ;;
    top-*) rank=2 ;;
    *) rank=3 ;;
  esac
  echo "$rank $id"
done | sort -n -k1,1 -k2,2 | cut -d ' ' -f 2)

printf '%s\n' $order | xargs -P "$jobs" -I{} "$0" --one {} | sort -n -k2 | tee "$work/summary.txt"
killed=$(grep -c ': killed$\|: proved$' "$work/summary.txt")
survived=$(grep -c ': SURVIVED$\|: line not followed$' "$work/summary.txt")
other=$(grep -vc ': killed$\|: proved$\|: SURVIVED$\|: line not followed$' "$work/summary.txt")

# Cost of each row, longest first
echo "row  build CPU s  run CPU s  build wall s  run wall s"
cat "$work"/cost/* 2> /dev/null | sort -rn -k3 | awk '{ printf "%3d  %11.1f  %9.1f  %12d  %10d\n", $1, $2, $3, $4, $5 }'
cat "$work"/cost/* 2> /dev/null | awk '{ build += $2; run += $3 }
  END { printf "CPU time of the rows: build %.1f min, run %.1f min\n", build / 60, run / 60 }'

echo "mutants: $killed killed or proved equivalent, $survived survived or not followed, $other not built or line gone"
echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]
