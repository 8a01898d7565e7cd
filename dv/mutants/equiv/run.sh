#!/usr/bin/env bash
# ============================================================================
# run.sh : equivalence proofs of surviving mutants
# ============================================================================
# usage: run.sh ID...   (default: every mutant_ID.eqy here)
# The gate is a copy of rtl/ with the mutant applied, so the design itself is
# never changed. Anything but a full proof counts as a failure.
set -uo pipefail
cd "$(dirname "$0")/../../.."

table=dv/mutants/mutants.tsv
work=${EQUIV_WORK:-$PWD/build/mutants/equiv}
EQY=${EQY:-eqy}
jobs=${EQUIV_JOBS:-$(nproc)}

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(ls dv/mutants/equiv/mutant_*.eqy | sed 's/.*mutant_\([0-9]*\)\.eqy/\1/' | sort -n)
fi

passed=0
failed=0
for id in "${ids[@]}"; do
  config=$PWD/dv/mutants/equiv/mutant_$id.eqy
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  for side in gold gate; do
    cp rtl/*.sv rtl/pen_top.f dv/models/*.sv dv/models/models.f dv/mutants/equiv/*.sv "$dir/$side/"
  done

  # A proof at a reduced size edits the package constants of both sides alike
  size=dv/mutants/equiv/mutant_$id.size
  if [ -f "$size" ]; then
    for side in gold gate; do
      sed -i -f "$size" "$dir/$side/pen_pkg.sv"
    done
    if cmp -s rtl/pen_pkg.sv "$dir/gold/pen_pkg.sv"; then
      echo "mutant $id: size edit did not apply"
      failed=$((failed + 1))
      continue
    fi
  fi

  IFS=$'\t' read -r _ _ _ file line _ old new _ _ < <(awk -F'\t' -v i="$id" '$1 == i' "$table")
  result="not proved"
  if [ ! -f "$config" ]; then
    result="no proof file"
  elif [ -z "${file:-}" ]; then
    result="no table row"
  elif ! python3 dv/mutants/apply.py "$dir/gate/${file#rtl/}" "$file" "$line" "$old" "$new"; then
    result="line gone"
  elif cmp -s "$dir/gold/${file#rtl/}" "$dir/gate/${file#rtl/}"; then
    result="mutant not applied"
  elif (cd "$dir" && TMPDIR=/tmp "$EQY" -f -j "$jobs" -d eqy "$config" > eqy.log 2>&1) \
    && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    result="equivalent"
  fi

  echo "mutant $id: $result"
  if [ "$result" = equivalent ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
