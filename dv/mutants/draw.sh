#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL faults into the mutant table
# ============================================================================
# usage: draw.sh UNIT "FILES" COUNT_CONTROL COUNT_DATA SEED TEST BINARY
# Appends rows to mutants.tsv. Rows already in the table are never redrawn.
# These are deliberate test bugs, applied by run.sh to a copy of the sources.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
files=$2
n_control=$3
n_data=$4
seed=$5
test=$6
binary=$7
table=dv/mutants/mutants.tsv
ops=dv/mutants/operators.txt

# Candidate lines: logic lines of the unit's files, outside its assertions
candidates() {
  for file in $files; do
    [ -f "$file" ] || continue
    awk -v f="$file" '
      /^ *\/\/ *=+ *$/ { next }
      /Assertions/ { stop = 1 }
      stop { next }
      /^ *\/\// { next }
      /^ *(import|localparam|parameter|typedef|module|endmodule|input|output|logic|genvar|`)/ { next }
      { print f ":" NR ":" $0 }
    ' "$file"
  done
}

# A line qualifies when one of the operators of operators.txt applies to it
applicable() {
  while IFS= read -r row; do
    text=${row#*:*:}
    while IFS=$'\t' read -r name from to; do
      [ -z "$name" ] && continue
      if grep -qF -- "$from" <<< "$text"; then
        printf '%s\t%s\n' "$row" "$name"
        break
      fi
    done < "$ops"
  done
}

control_re='(if \(|case|state|_valid|_ready|_busy|_done|_start|_cnt|count|_ptr|head|tail)'
seeded() { yes "$seed" 2> /dev/null; }

pool=$(candidates | applicable)
control=$(grep -E -- "$control_re" <<< "$pool" | shuf -n "$n_control" --random-source=<(seeded) || true)
data=$(grep -vE -- "$control_re" <<< "$pool" | shuf -n "$n_data" --random-source=<(seeded) || true)

next_id=$(($(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 0 }' "$table" 2> /dev/null || echo 0) + 1))
[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\tbinary\n' > "$table"
emit() {
  local class=$1
  while IFS=$'\t' read -r row name; do
    [ -z "$row" ] && continue
    file=${row%%:*}
    rest=${row#*:}
    line=${rest%%:*}
    text=${rest#*:}
    if grep -qP "^\d+\t[^\t]*\t[^\t]*\t${file//./\\.}\t${line}\t" "$table"; then
      continue
    fi
    from=$(awk -F'\t' -v n="$name" '$1 == n { print $2 }' "$ops")
    to=$(awk -F'\t' -v n="$name" '$1 == n { print $3 }' "$ops")
    new=${text/"$from"/"$to"}
    old_trim=$(sed 's/^ *//' <<< "$text")
    new_trim=$(sed 's/^ *//' <<< "$new")
    printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
      "$name" "$old_trim" "$new_trim" "$test" "$binary" >> "$table"
    next_id=$((next_id + 1))
  done
}
emit control <<< "$control"
emit data <<< "$data"
