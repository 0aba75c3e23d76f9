#!/usr/bin/env bash
# usage: syn/power.sh [TOP SCOPE NETLIST...]
# by default the endpoint linked from the netlists of make synth; for one unit, TOP is the unit,
# SCOPE its instance path below node A's endpoint ("u_core/u_ibc") and NETLIST its netlist
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-acg_link_endpoint}
scope=${2:-}
shift $(($# < 2 ? $# : 2))
name=$top
build=$root/build/power
synth=$root/build/syn
if [ $# -eq 0 ]; then
  set -- "$synth/${top}_glue/results/asap7/$top/base/1_2_yosys.v"
  for unit in acg_rob acg_ibc acg_txp acg_ore acg_dll acg_csr acg_rxu acg_lpm; do
    set -- "$@" "$synth/$unit/results/asap7/$unit/base/1_2_yosys.v"
  done
fi
netlists="$*"
start=${ACG_ACTIVITY_START:-50000}
cycles=${ACG_ACTIVITY_CYCLES:-20000}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
period_ps=$(awk '$1 == "set" && $2 == "clk_period" { print $3 }' "$root/syn/constraints.sdc")
libs="$(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
$platform/lib/NLDM/fakeram_256x128.lib $platform/lib/NLDM/fakeregfile_128x64.lib"
fail() {
  echo "FAIL power $name: $1"
  exit 1
}
for netlist in $netlists; do
  [ -f "$netlist" ] || fail "no netlist $netlist (run make synth first)"
done
mkdir -p "$build"
cd "$root"

# the power test as CI runs it, built with SAIF tracing, for the proxy figures
BUILD_DIR=$build VFLAGS="--trace-saif --trace-max-width 262144 --trace-max-array 4096" \
  TEST_TIMEOUT=${TEST_TIMEOUT:-3600} scripts/run_tests.sh dv/top power > "$build/test.txt" || true
cat "$build/test.txt"
grep -q -E '^(PASS|KNOWN) top/power' "$build/test.txt" || fail "power test"

# the same test again, with node A's activity written over the window
args=$(awk '$1 == "power" { $1 = ""; print }' dv/top/tests.txt)
# shellcheck disable=SC2086
timeout "${TEST_TIMEOUT:-3600}" "$build/top/obj/tb_top" +verilator+seed+1 +verilator+rand+reset+2 \
  +test=power $args +activity_file="$build/node_a.saif" +activity_start="$start" \
  +activity_cycles="$cycles" > "$build/activity.log" 2>&1 || true
grep -q "^activity of node A written" "$build/activity.log" || fail "activity run, see $build/activity.log"

# rtl names to the driver pins of the netlist
dut=tb_top/g_node[0]/u_dut${scope:+/$scope}
# shellcheck disable=SC2086
python3 "$root/syn/saif_map.py" "$build/node_a.saif" "$dut" "$cycles" "$top" "$period_ps" \
  "$build/$name.saif" "$netlists" $libs > "$build/$name.map.txt" ||
  fail "activity mapping: $(cat "$build/$name.map.txt")"

ACG_LIBS=$libs ACG_NETLIST=$netlists ACG_TOP=$top ACG_SDC=$root/syn/constraints.sdc \
  ACG_SAIF=$build/$name.saif sta -no_splash -exit "$root/syn/power.tcl" > "$build/$name.power.rpt" 2>&1 ||
  fail "sta, see $build/$name.power.rpt"
grep -m5 '^Error' "$build/$name.power.rpt" && fail "sta, see $build/$name.power.rpt"

report=$build/$name.summary
awk -v name="$name" -v start="$start" -v cycles="$cycles" '
  FNR == 1 { file++ }
  file == 1 && /^FIGURE (narrow_or_idle_pct|register_enable_max_pct)/ { print }
  file == 2 && $1 == "flop" { flops = $3; flop_total = $5 }
  file == 3 && /^Annotated/ { annotated = $2 }
  file == 3 && $1 == "nets" { nets = $2 }
  file == 3 && NF == 6 && $1 ~ /^(Sequential|Combinational|Macro)$/ {
    groups = groups sprintf("%s power %.3f mW\n", tolower($1), $5 * 1000)
  }
  file == 3 && $1 == "Total" && NF == 6 {
    internal = $2; switching = $3; leakage = $4; total = $5
  }
  END {
    printf "design %s, node A activity over cycles %d to %d of the power test\n", name, start,
      start + cycles
    if (annotated != "" && nets > 0)
      printf "annotated nets %d of %d (%.1f%%)\n", annotated, nets, 100 * annotated / nets
    if (flop_total > 0)
      printf "annotated flop outputs %d of %d (%.1f%%)\n", flops, flop_total, 100 * flops / flop_total
    if (total != "") {
      printf "internal power %.3f mW\n", internal * 1000
      printf "switching power %.3f mW\n", switching * 1000
      printf "leakage power %.3f mW\n", leakage * 1000
      printf "total power %.3f mW\n", total * 1000
      printf "%s", groups
    }
  }
' "$build/top/power.log" "$build/$name.map.txt" "$build/$name.power.rpt" > "$report"
sed -n '/^== power per instance$/,$p' "$build/$name.power.rpt" >> "$report"
cat "$report"
[ -z "$scope" ] && ! grep -q '^== power per instance$' "$report" && fail "no power per instance"
for part in "annotated nets" "annotated flop outputs" "internal power" "switching power" \
  "leakage power" "total power"; do
  grep -q "^$part " "$report" || fail "no $part in the report"
done
echo "PASS power $name"
