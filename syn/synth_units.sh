#!/usr/bin/env bash
# usage: syn/synth_units.sh [UNIT...]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${ACG_SYNTH_JOBS:-3}
if [ $# -eq 0 ]; then
  # largest first, so the long runs start together
  set -- acg_rob acg_ibc acg_txp acg_ore acg_dll acg_rxu acg_csr acg_lpm
fi
mkdir -p "$root/build/syn"

printf '%s\n' "$@" | xargs -P "$jobs" -I{} \
  sh -c '"$1/syn/synth.sh" "$2" rtl/endpoint.f "$2" > "$1/build/syn/$2.log" 2>&1' sh "$root" {}

# one line per unit from its own summary; a unit without a full summary fails
status=0
printf '%-10s %9s %12s %9s %9s %9s %9s %9s  %s\n' unit cells "area um2" slack reg2reg repaired \
  "rep r2r" minutes "worst path"
for unit in "$@"; do
  log=$root/build/syn/$unit.log
  report=$root/build/syn/$unit/summary.rpt
  if ! grep -q "^PASS synth $unit\$" "$log" 2>/dev/null; then
    printf '%-10s FAIL, see %s\n' "$unit" "$log"
    status=1
    continue
  fi
  awk -v unit="$unit" '
    /^== / { section = substr($0, 4); next }
    section == "cells" && NF { cells = $1 }
    section == "area" && NF { area = $1 }
    section == "worst setup slack" && $1 == "worst" { slack = $NF }
    section == "worst setup slack" && $1 == "reg2reg" { reg2reg = $NF }
    section == "repaired, worst setup slack" && $1 == "worst" { repaired = $NF }
    section == "repaired, worst setup slack" && $1 == "reg2reg" { repaired_reg2reg = $NF }
    section == "run time" && NF { minutes = $1 / 60 }
    section == "worst paths" && $1 ~ /^-?[0-9.]+$/ && path == "" { path = $3 " -> " $4 " (" $2 " levels)" }
    END {
      printf "%-10s %9s %12s %9s %9s %9s %9s %9.1f  %s\n", unit, cells, area, slack, reg2reg,
        repaired, repaired_reg2reg, minutes, path
    }
  ' "$report"
done
exit $status
