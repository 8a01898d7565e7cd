#!/usr/bin/env bash
# ============================================================================
# threshold.sh : line and branch figures of an lcov summary
# ============================================================================
# usage: threshold.sh SUMMARY MINIMUM
set -u
summary=$1
minimum=$2

[ -s "$summary" ] || { echo "coverage: no summary in $summary"; exit 1; }

status=0
for kind in lines branches; do
  figure=$(awk -v kind="$kind" '$1 ~ "^" kind "[.]*:$" { sub(/%$/, "", $2); print $2 }' "$summary")
  if ! [[ "$figure" =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
    echo "coverage: $kind figure missing or unreadable in $summary"
    status=1
  elif awk -v f="$figure" -v m="$minimum" 'BEGIN { exit !(f < m) }'; then
    echo "coverage: $kind $figure % is below $minimum %"
    status=1
  else
    echo "coverage: $kind $figure % (at least $minimum %)"
  fi
done
exit $status
