#!/usr/bin/env bash
# usage: gls_units.sh OUT_DIR TOP NETLIST...
# Builds each unit netlist (a file that does not define TOP) as a Verilator library and lists
# the units' wrappers and libraries in OUT_DIR/units.f. VFLAGS is added to each run.
set -euo pipefail
out=${1:?output folder}
top=${2:?top module}
shift 2
modules=$out/modules
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
rm -rf "$modules"
mkdir -p "$modules" "$out/units"
: > "$out/units.f.tmp"

# make variables given to Verilator as -MAKEFLAGS in VFLAGS
read -ra words <<< "${VFLAGS:-}"
make_args=()
for i in "${!words[@]}"; do
  [ "${words[i]}" = -MAKEFLAGS ] && make_args+=("${words[i + 1]}")
done

for netlist in "$@"; do
  # Yosys names a kept sub-module after its parent instance (\acg_x$acg_y.u_z). Verilator
  # cannot match such an escaped name to its hierarchical block, so it becomes a plain name.
  # Each module gets its own file, so that a run reads only the modules it uses.
  perl -pe 's/\\(acg_\S*\$\S*)(?=\s)/($name = $1) =~ s|\W|_|g; $name/ge' "$netlist" |
    awk -v dir="$modules" '
      /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v"
        printf "%s", held > file; held = "" }
      file == "" { held = held $0 "\n"; next }
      { print > file }
      /^endmodule/ { close(file); file = "" }'
  grep -q "^module $top *(" "$netlist" && continue

  # a unit is built under a top of its own, so that only its netlist is read
  unit=$(sed -n 's/^module \([A-Za-z0-9_]*\) *(.*/\1/p' "$netlist" | head -1)
  work=$out/units/$unit
  mkdir -p "$work"
  printf 'module acg_gls_top;\n  %s u_unit ();\nendmodule\n' "$unit" > "$work/top.v"
  # The unit is the only block, and its sub-modules are compiled into its library. Built as
  # blocks of their own, they made the packer's netlist differ from its RTL within 20 cycles.
  {
    echo '`verilator_config'
    echo "hier_block -module \"$unit\""
  } > "$work/hier.vlt"
  echo "build $unit"

  # Verilator's hierarchical makefile gives a block's wrapper and makefile as two targets of one
  # rule, so a parallel --build verilated the block twice at once into the same folder, at twice
  # the memory. The block is verilated here without --build, and only the C++ is built in parallel.
  # shellcheck disable=SC2086
  if ! verilator --cc --hierarchical --timing --assert -j "${JOBS:-2}" \
    --output-split 20000 --output-split-cfuncs 20000 --output-groups 0 \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    ${VFLAGS:-} --Mdir "$work/obj" --top-module acg_gls_top \
    "$work/top.v" "$work/hier.vlt" -y "$modules" "$(dirname "$0")/../dv/gls/acg_gls_macros.v" \
    "$cells"/*RVT*.v "$cells/empty.v" > "$work/build.log" 2>&1 ||
    ! make -C "$work/obj" -f Vacg_gls_top_hier.mk -j "${JOBS:-2}" OPT_SLOW=-O0 \
      "${make_args[@]}" hier_build >> "$work/build.log" 2>&1; then
    tail -20 "$work/build.log"
    echo "FAIL gls: build of $unit"
    exit 1
  fi
  echo "$(cd "$work/obj/V$unit" && pwd)/$unit.sv" >> "$out/units.f.tmp"
  ls "$(cd "$work/obj" && pwd)/V$unit/lib$unit.a" >> "$out/units.f.tmp"
done
mv "$out/units.f.tmp" "$out/units.f"
