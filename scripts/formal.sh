#!/usr/bin/env bash
# usage: formal.sh [PROOF_NAME ...]
# Runs the SymbiYosys proofs listed in dv/formal/proofs.txt, JOBS at a time. A proof passes
# only when sby reports PASS; a failure, an undecided result or a time-out fails the run.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/formal
mkdir -p "$out"
cd "$root/dv/formal"
export TMPDIR=/tmp

run_one() {
  local name=$1 file=$2 task=${3:-} start status cpu
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout -k 10 "${FORMAL_TIMEOUT:-600}" sby -f -d "$out/$name" "$file" $task > "$out/$name.log" 2>&1
  status=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null || echo ERROR)
  [ "$status" = PASS ] || status="FAIL ($status)"
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$out/$name/logfile.txt" 2>/dev/null)
  echo "$status $name $(($(date +%s) - start)) s wall, ${cpu:-?} s process"
}

results=$out/results.txt
: > "$results"
while read -r name file task; do
  case "$name" in ""|\#*) continue ;; esac
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then continue; fi
  run_one "$name" "$file" "$task" >> "$results" &
  while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-2}" ]; do wait -n; done
done < proofs.txt
wait
cat "$results"
[ -s "$results" ] || { echo "FAIL formal: no proof ran"; exit 1; }
! grep -qv "^PASS" "$results"
