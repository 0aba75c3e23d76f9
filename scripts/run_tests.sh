#!/usr/bin/env bash
# usage: run_tests.sh TESTBENCH_DIR [TEST_NAME]
# Builds TESTBENCH_DIR/sources.f with Verilator and runs each line of TESTBENCH_DIR/tests.txt
# ("name +plusargs ..."). A test passes on exit code 0 with a "TEST PASSED" line.
# VFLAGS is added to the Verilator command, RUN_ARGS to every test's command line, and
# BUILD_DIR replaces the build folder. With TEST_NAME "-" the testbench is only built.
set -u
dir=${1:?testbench dir}
only=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
name=$(basename "$dir")
build=${BUILD_DIR:-$root/build}/$name
top=tb_$name
known=$root/dv/known_failures.txt
mkdir -p "$build"
cd "$root"
start=$(date +%s)
# small C++ files and functions, so that the compiler runs them in parallel; the files are not
# grouped, so that ccache (OBJCACHE=ccache) reuses every file that a one-line change leaves alone.
# Initialization code runs once and is compiled at -O0, because the coverage tables make it large.
verilator --binary --timing --assert -j "${JOBS:-2}" \
  --output-split 20000 --output-split-cfuncs 20000 --output-groups 0 \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -LDFLAGS "-lz" \
  --Mdir "$build/obj" --top-module "$top" -o "$top" \
  -f "$dir/sources.f" ${VFLAGS:-} > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "FAIL $name: build"
  exit 1
}
echo "BUILD $name $(($(date +%s) - start)) s"
[ "$only" = - ] && exit 0
run_one() {
  local test=$1 args=$2 log="$build/$1.log"
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-900}" "$build/obj/$top" +verilator+seed+1 +verilator+rand+reset+2 \
    +test=$test $args +verilator+coverage+file+"$build/$test.dat" ${RUN_ARGS:-} > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "PASS $name/$test"
  elif grep -q "^$name/$test " "$known"; then
    # listed in the known issues: reported, not counted as a CI failure
    echo "KNOWN $name/$test (exit $rc, log $log): $(grep "^$name/$test " "$known" | cut -d' ' -f2-)"
  else
    echo "FAIL $name/$test (exit $rc, log $log)"
    tail -20 "$log"
  fi
}

count=0
results=$build/results.txt
: > "$results"
while read -r test args; do
  case "$test" in ""|\#*) continue ;; esac
  [ -n "$only" ] && [ "$test" != "$only" ] && continue
  count=$((count + 1))
  run_one "$test" "$args" >> "$results" &
  while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-2}" ]; do wait -n; done
done < "$dir/tests.txt"
wait
cat "$results"
if [ $count -eq 0 ]; then
  echo "FAIL $name: no test ran"
  exit 1
fi
! grep -q "^FAIL" "$results"
