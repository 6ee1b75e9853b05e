#!/usr/bin/env bash
# Runs the tests of a list in parallel and prints one closing line.
# Usage: run_tests.sh LIST OUTDIR [FILTER]
# A list line is: NAME FILELIST TOP SEED INIT_MODULE|- [PLUSARGS...]
# A test passes when the simulator exits 0 and its log ends a run with
# "N passed, 0 failed" for N > 0. Tests named in the failing-tests section of
# doc/known_issues.rst are reported but do not fail the run.
set -uo pipefail
list=$1
out=$2
filter=${3:-.}
root=$(cd "$(dirname "$0")/.." && pwd)
sim=${SIM_RUN:-$root/tools/sim.sh}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-900}
mkdir -p "$out"

known=$(sed -n '/^Failing tests/,/^[A-Z][a-z].*$/p' "$root/doc/known_issues.rst" |
  grep -oP '^- ``\K[^`]+' || true)

run_one() {
  local name=$1 files=$2 top=$3 seed=$4 init=$5
  shift 5
  local log=$out/$name.log
  (cd "$root" && timeout "$limit" "$sim" "$files" "$top" "$seed" "$init" "$@") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -qE '(^|: )[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "PASS $name"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name (wall-clock limit)"
  else
    echo "FAIL $name (exit $rc, see $log)"
  fi
}
export -f run_one
export out root sim limit

grep -vE '^\s*(#|$)' "$list" | grep -E "^\S*($filter)" |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ >"$out/results.txt"

passed=0
failed=0
expected=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif grep -qxF "$name" <<<"$known"; then
    expected=$((expected + 1))
    echo "KNOWN $name $rest"
  else
    failed=$((failed + 1))
    echo "FAIL $name $rest"
  fi
done < <(sort -k2 "$out/results.txt")

echo "known failures (listed in doc/known_issues.rst): $expected"
echo "tests: $passed passed, $failed failed"
[ $((passed + failed + expected)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $failed -eq 0 ]
