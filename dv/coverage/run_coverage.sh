#!/usr/bin/env bash
# Line and branch coverage of rtl/ in Verilator over every test of dv/tests.list,
# and the hits of the test plan's cover points printed by the top-level tests.
# Usage: run_coverage.sh [FILTER]  (FILTER is an extended regex on test names)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/coverage
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-3600}
filter=${1:-.}
cd "$root" || exit 1
rm -rf "$out/dat" "$out/log" "$out/annotated"
mkdir -p "$out/obj" "$out/dat" "$out/log"
start=$(date +%s)

# Test lines, then seed 1 of every unit testbench the list leaves out
{
  grep -vE '^\s*(#|$)' dv/tests.list
  for files in dv/unit/*/files.f; do
    unit=$(basename "$(dirname "$files")")
    grep -qE "^\S+\s+$files\s" dv/tests.list ||
      echo "unit_${unit}_s1 $files tb_wme_$unit 1 -"
  done
} | grep -E "^\S*($filter)" | sed 's/[[:space:]]*$//' >"$out/tests.txt"

# Parameter overrides (-G) select a build, plusargs go to the run
build_name() {
  local name=$2 arg
  shift 2
  for arg; do
    [[ $arg == -G* ]] && name+="_${arg#-G}"
  done
  echo "${name//[^A-Za-z0-9_]/_}"
}

build() {
  local name=$1 files=$2 top=$3
  shift 3
  rm -f "$out/obj/$name/sim"
  timeout "$build_limit" verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
    -j 2 -f "$files" --top-module "$top" "$@" -Mdir "$out/obj/$name" -o sim \
    >"$out/log/build_$name.log" 2>&1 || echo "FAIL build $name (see $out/log/build_$name.log)"
}

run() {
  local name=$1 files=$2 top=$3 seed=$4 init=$5 arg
  shift 5
  local binary=$out/obj/$(build_name "$files" "$top" "$@")/sim log=$out/log/$name.log
  local plusargs=(+verilator+seed+"$seed" +verilator+coverage+file+"$out/dat/$name.dat")
  for arg; do
    [[ $arg == +* ]] && plusargs+=("$arg")
  done
  # Verilator cannot pick one module, so the whole testbench starts random
  [ "$init" = - ] || plusargs+=(+verilator+rand+reset+2)
  [ -x "$binary" ] || { echo "FAIL $name (not built)"; return; }
  local began=$SECONDS
  timeout "$limit" "$binary" "${plusargs[@]}" >"$log" 2>&1
  local rc=$?
  echo "$name $((SECONDS - began))" >>"$out/seconds.new"
  if [ $rc -eq 0 ] && grep -qE '(^|: )[1-9][0-9]* passed, 0 failed' "$log" && [ -s "$out/dat/$name.dat" ]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $log)"
  fi
}
export -f build_name build run
export out limit build_limit

# Build, the testbench with the most tests first
while read -r name files top seed init args; do
  # shellcheck disable=SC2086
  echo "$(build_name "$files" "$top" $args) $files $top $(printf '%s\n' $args | grep '^-G' | tr '\n' ' ')"
done <"$out/tests.txt" | sed 's/[[:space:]]*$//' | sort | uniq -c | sort -rn | cut -c9- |
  xargs -r -P "$jobs" -L 1 bash -c 'build "$@"' _ >"$out/builds.txt"
built=$(date +%s)

# Run, the longest tests of the previous run first
touch "$out/seconds.txt"
rm -f "$out/seconds.new"
# The first file may be empty on a fresh checkout, so files are told apart by name
awk 'FILENAME == ARGV[1] {seconds[$1] = $2; next} {print (seconds[$1] + 0) " " $0}' \
  "$out/seconds.txt" "$out/tests.txt" | sort -rn -k1,1 | cut -d' ' -f2- |
  xargs -r -P "$jobs" -L 1 bash -c 'run "$@"' _ | sort -k2 >"$out/results.txt"
cat "$out/seconds.txt" "$out/seconds.new" | awk '{seconds[$1] = $2} END {for (name in seconds) print name, seconds[name]}' \
  >"$out/seconds.tmp" && mv "$out/seconds.tmp" "$out/seconds.txt"
ran=$(date +%s)
cat "$out/builds.txt" "$out/results.txt"
# Tests in the failing-tests section of the known issues are reported, not counted
known=$(sed -n '/^Failing tests/,/^[A-Z][a-z].*$/p' doc/known_issues.rst |
  grep -oP '^- ``\K[^`]+' || true)
failed=$(grep -c '^FAIL' "$out/builds.txt")
expected=0
while read -r verdict name _; do
  [ "$verdict" = FAIL ] || continue
  if grep -qxF "$name" <<<"$known"; then
    expected=$((expected + 1))
  else
    failed=$((failed + 1))
  fi
done <"$out/results.txt"
echo "known failures (listed in doc/known_issues.rst): $expected"
echo "tests: $(grep -c '^PASS' "$out/results.txt") passed, $failed failed"

# Merge, apply exclusions, add up the cover points of the passing tests, annotate
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || exit 1
python3 dv/coverage/summarize.py "$out/merged.dat" dv/coverage/exclusions.txt \
  "$out/rtl.dat" "$out/summary.txt" \
  --logs "$out/log" --results "$out/results.txt" --plan doc/test_plan.rst
goal=$?
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 "$out/rtl.dat" >/dev/null
echo "build $((built - start)) s, run $((ran - built)) s, total $(($(date +%s) - start)) s" |
  tee -a "$out/summary.txt"
[ "$failed" -eq 0 ] && [ $goal -eq 0 ]
