#!/usr/bin/env bash
# usage: syn/pnr_report.sh WORK UNIT [NAME]
set -euo pipefail
work=${1:?layout work folder}
top=${2:?unit top}
name=${3:-$top}
logs=$work/logs/asap7/$top/base
corners=$work/reports/asap7/$top/base/6_corners.rpt
drc_report=$work/reports/asap7/$top/base/5_route_drc.rpt

fail() {
  echo "FAIL pnr $name: $1"
  exit 1
}

# last word of the line that starts with TEXT, below the heading "== SECTION"
field() {
  awk -v s="== $1" -v t="$2" '$0 == s { found = 1; next }
    /^==/ { found = 0 }
    found && index($0, t) == 1 { print $NF; exit }' "$corners"
}

number='^-?[0-9]+(\.[0-9]+)?$'
[ -f "$corners" ] || fail "no corner report $corners"
[ -f "$drc_report" ] || fail "no router DRC report $drc_report"

unrouted=$(field routing "unrouted nets")
[[ "$unrouted" =~ ^[0-9]+$ ]] || fail "no unrouted net count"
drc=$(grep -c 'violation type' "$drc_report" || true)

status=PASS
[ "$unrouted" -eq 0 ] || status=FAIL
[ "$drc" -eq 0 ] || status=FAIL
line="unrouted $unrouted drc $drc"
for corner in WC BC; do
  for check in setup hold; do
    slack=$(field "$check $corner" "worst slack")
    count=$(field "$check $corner" "failing endpoints")
    [[ "$slack" =~ $number ]] || fail "no $check slack at $corner"
    [[ "$count" =~ ^[0-9]+$ ]] || fail "no $check endpoint count at $corner"
    awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && status=FAIL
    [ "$count" -eq 0 ] || status=FAIL
    line+=" $check.$corner ${slack}ps/$count"
  done
done

# run time and peak memory over the flow's steps
usage=$(grep -h 'Elapsed time:' "$logs"/*.log |
  sed 's/.*Elapsed time: \([0-9:.]*\)\[h:\].*Peak memory: \([0-9]*\)KB.*/\1 \2/' |
  awk '{ n = split($1, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]
    total += s; if ($2 > peak) peak = $2 }
    END { if (NR) printf "%.0f min %.1f GB", total / 60, peak / 1048576 }')
[ -n "$usage" ] || fail "no step times in $logs"

echo "$status pnr $name: $line, $usage"
[ "$status" = PASS ]
