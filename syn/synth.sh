#!/usr/bin/env bash
# usage: syn/synth.sh TOP FILELIST [NAME]
set -euo pipefail
top=${1:?top module}
filelist=${2:?file list}
root=$(cd "$(dirname "$0")/.." && pwd)
name=${3:-$top}
work=$root/build/syn/$name
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp

# -f paths are relative to the repository root, -F contents to the list's own folder
flatten() {
  local list=$1 base=$2 option path
  [ -f "$list" ] || { echo "FAIL synth $name: no file list $list" >&2; exit 1; }
  while read -r option path; do
    case "$option" in
      "" | \#* | //* | +*) ;;
      -f) flatten "$base/$path" "$root" ;;
      -F) flatten "$base/$path" "$(dirname "$base/$path")" ;;
      -*) ;;
      /*) echo "$option" ;;
      *) echo "$base/$option" ;;
    esac
  done < "$list"
}

case "$filelist" in /*) ;; *) filelist=$root/$filelist ;; esac
mkdir -p "$work"
flatten "$filelist" "$root" > "$work/sources.f"
[ "${ACG_LIST_ONLY:-0}" = 1 ] && exit 0

# ABC_AREA=1 maps for area, which is faster on the largest units
make_args=(-C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  ACG_TOP="$top" ACG_FILELIST="$work/sources.f" ABC_AREA="${ABC_AREA:-0}")
# the top's own sub-modules stay apart, and ACG_BLACKBOXES lists modules synthesized elsewhere
make_args+=(SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=1000000000
  SYNTH_CANONICALIZE_TCL="$root/syn/keep.tcl" SYNTH_BLACKBOXES="${ACG_BLACKBOXES:-}")
results=$work/results/asap7/$top/base
netlist=$results/1_2_yosys.v

# only the netlist, because the flow's database needs a LEF view of every black box.
# ACG_RETIME=1 times the existing netlist again, for a changed constraint or report
if [ "${ACG_RETIME:-0}" != 1 ]; then
  make "${make_args[@]}" clean_synth > "$work/make.log" 2>&1 || true
  if ! make "${make_args[@]}" "$netlist" >> "$work/make.log" 2>&1; then
    tail -30 "$work/make.log"
    echo "FAIL synth $name: synthesis"
    exit 1
  fi
fi

# ACG_TIME=0 stops at the netlist, for make synth, which times the units linked
yosys_usage() {
  grep -h 'Elapsed time' "$work"/logs/asap7/"$top"/base/1_*_yosys*.log |
    sed 's/.*Elapsed time: \([^.]*\)\..*Peak memory: \([0-9]*\)KB.*/\1 \2 KB/'
}
if [ "${ACG_TIME:-1}" = 0 ]; then
  yosys_usage
  echo "PASS synth $name"
  exit 0
fi

platform=$flow/platforms/asap7
export ACG_NETLIST=$netlist
export ACG_SDC=$root/syn/constraints.sdc
export ACG_TOP=$top
export ACG_LIBS="$(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
$platform/lib/NLDM/fakeram_256x128.lib $platform/lib/NLDM/fakeregfile_128x64.lib"
if ! sta -no_splash -exit "$root/syn/timing.tcl" > "$work/timing.rpt" 2>&1 ||
  grep -q '^Error' "$work/timing.rpt"; then
  grep -m5 '^Error' "$work/timing.rpt" || tail -30 "$work/timing.rpt"
  echo "FAIL synth $name: timing"
  exit 1
fi

# the same report after the repair that the flow starts at the floorplan; ACG_REPAIR=0 leaves it out
repair=${ACG_REPAIR:-1}
if [ "$repair" = 1 ]; then
  export ACG_REPAIRED=1
  export ACG_RC=$platform/setRC.tcl
  export ACG_LEFS="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
$platform/lef/fakeram_256x128.lef $platform/lef/fakeregfile_128x64.lef"
  if ! openroad -no_splash -exit "$root/syn/timing.tcl" > "$work/timing_repaired.rpt" 2>&1 ||
    grep -q '^\[ERROR' "$work/timing_repaired.rpt"; then
    grep -m5 '^\[ERROR' "$work/timing_repaired.rpt" || tail -30 "$work/timing_repaired.rpt"
    echo "FAIL synth $name: repaired timing"
    exit 1
  fi
fi

report=$work/summary.rpt
{
  echo "design $top"
  grep -h -i 'problems' "$work/reports/asap7/$top/base/synth_check.txt" || true
  sed -n '/^== cells$/,$p' "$work/timing.rpt"
  if [ "$repair" = 1 ]; then
    sed -n '/^== worst setup slack$/,/^== worst path detail$/p' "$work/timing_repaired.rpt" |
      sed -e '/^== worst path detail$/d' -e 's/^== /== repaired, /'
  fi
  echo "== yosys run time and peak memory"
  yosys_usage
  echo "== run time"
  echo "$SECONDS s"
} > "$report"

status=0
sections=("== cells" "== area" "== worst setup slack" "== worst paths" "== run time")
[ "$repair" = 1 ] && sections+=("== repaired, worst setup slack" "== repaired, worst paths")
for section in "${sections[@]}"; do
  awk -v s="$section" '$0 == s { found = 1; next }
    found && NF { ok = ($0 !~ /^==/); exit } END { exit !ok }' "$report" || { echo "missing section: $section"; status=1; }
done
# both slacks must be numbers, in every timing section
for label in "worst slack" "reg2reg slack"; do
  want=$((repair + 1))
  have=$(grep -c -E "^$label (max )?-?[0-9]+(\.[0-9]+)?$" "$report" || true)
  [ "$have" -eq "$want" ] || { echo "missing figure: $label ($have of $want)"; status=1; }
done
cat "$report"
if [ $status -ne 0 ]; then
  echo "FAIL synth $name: report incomplete"
  exit 1
fi
echo "PASS synth $name"
