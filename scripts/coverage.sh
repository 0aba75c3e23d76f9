#!/usr/bin/env bash
# usage: coverage.sh [TESTBENCH_DIR...]   or   coverage.sh --report (merge the last runs only)
# Runs the tests of every testbench (or of those given) built with Verilator line coverage on
# the design, fails as make test would, then merges the per-test data and fails on a line or
# branch figure under 90% or a top-level cover point that no test reached.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${BUILD_DIR:-$root/build}/coverage
exclusions=dv/coverage_exclusions.txt
[ $# -gt 0 ] || set -- dv/unit/* dv/top dv/top_completer
[ "$1" = --report ] && shift $#
mkdir -p "$out"

fail=0
for tb in "$@"; do
  rm -f "$out/$(basename "$tb")"/*.dat
  start=$(date +%s)
  BUILD_DIR=$out VFLAGS="--coverage-line dv/coverage.vlt ${VFLAGS:-}" scripts/run_tests.sh "$tb" ||
    fail=1
  echo "time $(basename "$tb") $(($(date +%s) - start)) s"
done

# merge and read the database
shopt -s nullglob
data=("$out"/*/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" &&
  verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
python3 - "$out/merged.info" "$exclusions" "$out/uncovered.txt" "$out"/top*/*.log <<'PY' || fail=1
import collections, re, sys

info, exclusions, uncovered_path, logs = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
TARGET = 90.0
ok = True

# exclusions: "file:line[-last] | text the first line holds | reason"
excluded = set()
for number, entry in enumerate(open(exclusions), 1):
    if not entry.strip() or entry.startswith('#'):
        continue
    fields = [field.strip() for field in entry.split(' | ', 2)]
    where = re.fullmatch(r'(\S+):(\d+)(?:-(\d+))?', fields[0])
    if len(fields) != 3 or not where or not fields[2]:
        sys.exit(f'{exclusions}:{number}: expected "file:line | text | reason"')
    path, first = where[1], int(where[2])
    last = int(where[3] or first)
    source = open(path).read().split('\n')
    if first > len(source) or fields[1] not in source[first - 1]:
        print(f'FAIL stale exclusion {exclusions}:{number}: {path}:{first} no longer holds '
              f'"{fields[1]}"')
        ok = False
    excluded.update((path, line) for line in range(first, last + 1))

# lines (DA) and branches (BRDA) of the design only
lines = collections.defaultdict(lambda: [0, 0])
branches = collections.defaultdict(lambda: [0, 0])
missed = []
path = None
for record in open(info):
    kind, _, value = record.strip().partition(':')
    if kind == 'SF':
        path = value
    if kind not in ('DA', 'BRDA') or not path.startswith('rtl/'):
        continue
    fields = value.split(',')
    line, count = int(fields[0]), fields[-1]
    if (path, line) in excluded:
        continue
    unit = path.split('/')[1]
    hit = count not in ('0', '-')
    figure = lines if kind == 'DA' else branches
    for key in (unit, 'total'):
        figure[key][0] += hit
        figure[key][1] += 1
    if not hit:
        missed.append(f'{path}:{line} {"line" if kind == "DA" else "branch " + fields[2]}')
open(uncovered_path, 'w').write(''.join(entry + '\n' for entry in missed))

print(f'{"unit":10} {"lines":>16} {"branches":>16}')
for unit in sorted(lines, key=lambda unit: (unit == 'total', unit)):
    row = f'{unit:10}'
    for figure in (lines, branches):
        hit, total = figure[unit]
        percent = 100.0 * hit / total if total else 100.0
        row += f' {hit:6}/{total:<6} {percent:5.1f}%'
        if percent < TARGET:
            ok = False
    print(row)
print(f'{len(missed)} points not reached, listed in {uncovered_path}')

# cover points of the top-level testbench, summed over every test
covers = collections.Counter()
for log in logs:
    for record in open(log, errors='replace'):
        match = re.match(r'COVER (\S+) (\d+)$', record.strip())
        if match:
            covers[match[1]] += int(match[2])
if not covers:
    print('FAIL no cover point reported')
    ok = False
for name in sorted(covers):
    print(f'COVER {name} {covers[name]}' + ('' if covers[name] else ' NOT HIT'))
    ok = ok and covers[name] > 0
sys.exit(0 if ok else 1)
PY
[ $fail -eq 0 ] && echo "PASS coverage" || echo "FAIL coverage"
exit $fail
