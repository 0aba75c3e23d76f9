#!/usr/bin/env bash
# usage: syn/synth_linked.sh
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/syn
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
jobs=${ACG_SYNTH_JOBS:-2}
area_units=${ACG_AREA_UNITS:-acg_rob acg_ibc}
units="acg_rob acg_ibc acg_txp acg_ore acg_dll acg_csr acg_rxu acg_lpm"
tops="acg_link_endpoint acg_link_completer"
export TMPDIR=/tmp
mkdir -p "$build"

unit_list() {
  case "$1" in
    acg_link_endpoint) echo "$units" ;;
    acg_link_completer) echo "acg_ibc acg_txp acg_dll acg_csr acg_rxu acg_lpm" ;;
  esac
}

file_list() {
  echo "rtl/${1#acg_link_}.f"
}

# the glue above the units comes first, because its synthesis also checks that every unit
# instance is elaborated with the unit's own defaults
for top in $tops; do
  if ! ACG_TIME=0 ACG_BLACKBOXES="$(unit_list "$top")" "$root/syn/synth.sh" "$top" \
    "$(file_list "$top")" "${top}_glue" > "$build/${top}_glue.log" 2>&1; then
    tail -5 "$build/${top}_glue.log"
    echo "FAIL synth: glue of $top"
    exit 1
  fi
done

# the units of both tops are the same netlists, largest first so that the long runs overlap
# shellcheck disable=SC2016
printf '%s\n' $units | xargs -P "$jobs" -I{} sh -c '
  case " $3 " in *" $2 "*) area=1 ;; *) area=0 ;; esac
  ABC_AREA=$area ACG_TIME=0 "$1/syn/synth.sh" "$2" rtl/endpoint.f > "$1/build/syn/$2.log" 2>&1
' sh "$root" {} "$area_units"
status=0
for unit in $units; do
  grep -q "^PASS synth $unit\$" "$build/$unit.log" ||
    { tail -5 "$build/$unit.log"; echo "FAIL synth: $unit"; status=1; }
done
[ $status -eq 0 ] || exit 1

netlist() {
  echo "$build/$1/results/asap7/$2/base/1_2_yosys.v"
}

# link each top and time it, both at once when SYNTH_JOBS allows (about 4 GB each)
libs="$(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
$platform/lib/NLDM/fakeram_256x128.lib $platform/lib/NLDM/fakeregfile_128x64.lib"
time_top() {
  local top=$1 work=$build/$1 netlists unit
  netlists=$(netlist "${top}_glue" "$top")
  for unit in $(unit_list "$top"); do
    netlists="$netlists $(netlist "$unit" "$unit")"
  done
  ACG_LIBS=$libs ACG_NETLIST=$netlists ACG_TOP=$top ACG_SDC=$root/syn/constraints.sdc \
    ACG_UNITS="$(unit_list "$top")" ACG_DEPTH=3 /usr/bin/time -o "$work/sta.usage" -f "%e %M" \
    sta -no_splash -exit "$root/syn/timing.tcl" > "$work/timing.rpt" 2>&1
  echo $? > "$work/sta.status"
}
for top in $tops; do
  mkdir -p "$build/$top"
  rm -f "$build/$top/sta.status" "$build/$top/summary.rpt"
  time_top "$top" &
  [ "$jobs" -ge 2 ] || wait
done
wait

for top in $tops; do
  work=$build/$top
  if [ "$(cat "$work/sta.status" 2>/dev/null)" != 0 ] ||
    grep -q -e '^Error' -e 'Creating black box' "$work/timing.rpt"; then
    grep -m5 'Creating black box' "$work/timing.rpt"
    grep -m5 '^Error' "$work/timing.rpt" || tail -30 "$work/timing.rpt"
    echo "FAIL synth $top: timing"
    status=1
    continue
  fi

  report=$work/summary.rpt
  {
    echo "design $top, linked from the netlists of its units and of the glue above them"
    sed -n '/^== cells$/,/^== failing group detail$/p' "$work/timing.rpt" | sed '$d'
    sed -n '/^== worst path inside each unit$/,$p' "$work/timing.rpt"
    echo "== run time and peak memory"
    printf '%-26s %-8s %9s %12s\n' netlist step seconds "peak KB"
    for name in "${top}_glue" $(unit_list "$top"); do
      design=$name
      [ "$name" = "${top}_glue" ] && design=$top
      for step in 1_1_yosys_canonicalize 1_2_yosys; do
        sed -n 's/.*Elapsed time: \([0-9:.]*\).*Peak memory: \([0-9]*\)KB.*/\1 \2/p' \
          "$build/$name/logs/asap7/$design/base/$step.log" |
          awk -v name="$name" -v step="${step#1_?_}" '{
            n = split($1, part, ":"); seconds = 0
            for (i = 1; i <= n; i++) seconds = seconds * 60 + part[i]
            printf "%-26s %-8s %9d %12d\n", name, step, seconds, $2 }'
      done
    done
    awk -v top="$top" '{ printf "%-26s %-8s %9d %12d\n", top, "sta", $1, $2 }' "$work/sta.usage"
    printf '%-26s %-8s %9d\n' "make synth so far" all "$SECONDS"
  } > "$report"

  for section in "== cells" "== area" "== cells per instance" "== worst setup slack" \
    "== worst paths" "== worst path inside each unit" "== worst path between units" \
    "== unit outputs below 200 ps" "== run time and peak memory"; do
    awk -v s="$section" '$0 == s { found = 1; next }
      found && NF { ok = ($0 !~ /^==/); exit } END { exit !ok }' "$report" ||
      { echo "missing section in $top: $section"; status=1; }
  done
  for label in "worst slack" "reg2reg slack" "unregistered unit outputs below 200 ps"; do
    grep -q -E "^$label (max )?-?[0-9]+(\.[0-9]+)?$" "$report" ||
      { echo "missing figure in $top: $label"; status=1; }
  done
  # a slack for every unit, and for the overall worst between units
  count=$(unit_list "$top" | wc -w)
  for section in "inside each unit $count" "between units $((count + 1))"; do
    awk -v s="== worst path ${section% *}" -v want="${section##* }" '
      /^== / { inside = ($0 == s); next }
      inside && $2 ~ /^-?[0-9]+(\.[0-9]+)?$/ { have++ }
      END { exit have < want }' "$report" ||
      { echo "missing figure in $top: worst path ${section% *}"; status=1; }
  done
  cat "$report"
done
[ $status -eq 0 ] || { echo "FAIL synth"; exit 1; }
echo "PASS synth"
