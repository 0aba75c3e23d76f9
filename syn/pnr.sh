#!/usr/bin/env bash
# usage: syn/pnr.sh UNIT[:PARAM=VALUE,...] [FILELIST]
set -euo pipefail
spec=${1:?unit top}
filelist=${2:-rtl/endpoint.f}
top=${spec%%:*}
params=
[ "$spec" != "$top" ] && params=$(tr ',=' '  ' <<< "${spec#*:}")
name=$(tr ':,=' '___' <<< "$spec")
root=$(cd "$(dirname "$0")/.." && pwd)
work=${ACG_PNR_WORK:-$root/build/pnr/$name}
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp
mkdir -p "$work"

# Hold is repaired with 20 ps to spare, because the routed parasitics move hold slack by a few
# picoseconds after the repair (acg_lpm ended 0.4 ps short at BC without it), and with the larger
# margin of syn/pnr_hold_margin.txt where 20 ps was not enough. The repair may add
# as many hold buffers as the unit has instances, instead of the tool's 20%, because a unit's
# ports meet a neighbour's tree that is modelled as 150 ps deep whatever the unit's own depth,
# and a small unit with a short tree pads every output.
export ACG_HOLD_BUFFER_PERCENT=${ACG_HOLD_BUFFER_PERCENT:-100}
util=$(awk -v spec="$spec" '$1 == spec { print $2 }' "$root/syn/pnr_utilization.txt")
export CORE_UTILIZATION=${CORE_UTILIZATION:-${util:-40}}
margin=$(awk -v spec="$spec" '$1 == spec { print $2 }' "$root/syn/pnr_hold_margin.txt")
make_args=(-C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  ACG_TOP="$top" ACG_FILELIST="$work/sources.f" NUM_CORES="${NUM_CORES:-2}"
  VERILOG_TOP_PARAMS="$params" HOLD_SLACK_MARGIN="${ACG_HOLD_MARGIN:-${margin:-20}}")

# ACG_REPORT_ONLY=1 reports an existing run again
if [ "${ACG_REPORT_ONLY:-0}" != 1 ]; then
  # the flat source list that synth.sh writes, without running synthesis there
  ACG_LIST_ONLY=1 "$root/syn/synth.sh" "$top" "$filelist" "pnr_$name" > /dev/null
  cp "$root/build/syn/pnr_$name/sources.f" "$work/sources.f"
  if ! make "${make_args[@]}" finish > "$work/make.log" 2>&1; then
    tail -30 "$work/make.log"
    echo "FAIL pnr $spec: flow"
    exit 1
  fi
fi

if ! make "${make_args[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" \
  RUN_LOG_NAME_STEM=6_corners > "$work/corners.log" 2>&1; then
  tail -30 "$work/corners.log"
  echo "FAIL pnr $spec: corner report"
  exit 1
fi
"$root/syn/pnr_report.sh" "$work" "$top" "$spec"
