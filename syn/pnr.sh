#!/usr/bin/env bash
# usage: syn/pnr.sh UNIT [FILELIST]
# lays out one unit with the stock flow, from syn/config.mk and syn/constraints.sdc
set -euo pipefail
top=${1:?unit top}
filelist=${2:-rtl/endpoint.f}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr/$top
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp
mkdir -p "$work"

# the flat source list that synth.sh writes, without running synthesis there
ACG_LIST_ONLY=1 "$root/syn/synth.sh" "$top" "$filelist" "pnr_$top" > /dev/null
cp "$root/build/syn/pnr_$top/sources.f" "$work/sources.f"

make_args=(-C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  ACG_TOP="$top" ACG_FILELIST="$work/sources.f" NUM_CORES="${NUM_CORES:-2}")
if ! make "${make_args[@]}" finish > "$work/make.log" 2>&1; then
  tail -30 "$work/make.log"
  echo "FAIL pnr $top: flow"
  exit 1
fi
"$root/syn/pnr_report.sh" "$work" "$top"
