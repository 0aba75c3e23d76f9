#!/usr/bin/env bash
# usage: run_models.sh [RUN_NAME]
# Builds and runs every Murphi model run below with rumur. A run fails on any error or
# after five minutes.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}/model
only=${1:-}
mkdir -p "$build"
command -v rumur > /dev/null || { echo "FAIL model: rumur not installed"; exit 1; }

# name, model, rumur options, constant overrides
runs=(
  "msg_handshake|acg_link_msg|--bound 0|TRAFFIC=0"
  "msg_replay|acg_link_msg|--bound 14|WIDTH_CHANGES=0 RESETS=1"
  "pipe|acg_link_pipe|--bound 0|"
)

fail=0
count=0
for run in "${runs[@]}"; do
  IFS='|' read -r name model options overrides <<< "$run"
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  count=$((count + 1))
  src="$build/$name.m"
  cp "$root/dv/model/$model.m" "$src"
  for pair in $overrides; do
    sed -i "s/^  ${pair%%=*}: .*;/  ${pair%%=*}: ${pair#*=};/" "$src"
  done
  # a bounded run cannot judge liveness, so it checks invariants and deadlock only
  if [ "${options#--bound 0}" = "$options" ]; then
    sed -i '/^liveness/,$d' "$src"
  fi
  # shellcheck disable=SC2086
  if ! rumur --pack-state off $options "$src" -o "$build/$name.c" > "$build/$name.gen.log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL model/$name: build"
    fail=1
    continue
  fi
  start=$(date +%s)
  timeout 300 "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$build/$name.log")
  if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "PASS model/$name ($states, ${seconds}s)"
  else
    [ $rc -eq 124 ] && echo "model/$name: over five minutes"
    grep -A2 "error trace for" "$build/$name.log"
    echo "FAIL model/$name (exit $rc, log $build/$name.log)"
    fail=1
  fi
done
if [ $count -eq 0 ]; then
  echo "FAIL model: no model ran"
  exit 1
fi
exit $fail
