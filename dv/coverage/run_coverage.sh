#!/usr/bin/env bash
# Line and branch coverage of rtl/ in Verilator over the tests of a list, and the hits
# of the test plan's cover points printed by the top-level tests.
# Usage: run_coverage.sh [OUTDIR [FILTER [LIST]]]  (OUTDIR defaults to build/coverage,
# FILTER is an extended regex on test names, LIST to dv/tests_landing.list, or to
# dv/tests.list with COVERAGE_ALL=1)
# Builds and runs go through one make file, so a run starts as soon as its build is done,
# the longest tests first as in dv/run_tests.sh, and under make -j the jobs take their
# slots from the calling make.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-900}
out=${1:-$root/build/coverage}
filter=${2:-.}
list=${3:-dv/tests_landing.list}
[ -z "${COVERAGE_ALL:-}" ] || list=dv/tests.list
cd "$root" || exit 1
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/dat" "$out/log" "$out/annotated" "$out/verdicts"
mkdir -p "$out/obj" "$out/dat" "$out/log" "$out/verdicts"
start=$(date +%s)

# Left out: the long measurement tests and the top-level runs at 32 read bursts,
# which need a build of their own. They repeat the traffic of other tests, and with
# and without them the run measured the same lines, branches and cover points.
# make test and make regress still run them.
skip=${COVERAGE_SKIP-'^(top_perf_|top_fill_[a-z]+_32_)'}

# Test lines up to the simulator-only part of the per-landing list, then seed 1 of
# every unit testbench that dv/tests.list leaves out
[ -s "$list" ] || { echo "no test list $list"; exit 1; }
{
  sed '/^# Simulator only/q' "$list" | grep -vE '^\s*(#|$)'
  for files in dv/unit/*/files.f; do
    unit=$(basename "$(dirname "$files")")
    grep -qE "^\S+\s+$files\s" dv/tests.list ||
      echo "unit_${unit}_s1 $files tb_wme_$unit 1 -"
  done
} | grep -E "^\S*($filter)" | grep -vE "${skip:-^$}" | sed 's/[[:space:]]*$//' >"$out/tests.txt"
echo "left out of coverage (COVERAGE_SKIP): $skip"

echo "tests of $list: $(wc -l <"$out/tests.txt")"

# Parameter overrides (-G) select a build, plusargs go to the run
build_name() {
  local name=$2 arg
  shift 2
  for arg; do
    [[ $arg == -G* ]] && name+="_${arg#-G}"
  done
  echo "${name//[^A-Za-z0-9_]/_}"
}

# Verilator writes the C++ and its make file, and the C++ is compiled JOBS files at a
# time outside the calling make's slots. Inside them, on 2 cores, tb_wme_top's build
# got one slot beside the tests and reached its 15-minute limit; its C++ alone takes
# about 690 CPU seconds.
# In tb_wme_top the code that runs every cycle is compiled at -O1 and the rest
# unoptimized: that took 486 CPU seconds against 621 with Verilator's defaults (-Os),
# and top_review_agg_rate_253 ran in 133 s against 137.
build() {
  local name=$1 files=$2 top=$3
  shift 3
  local log=$out/log/build_$name.log began=$SECONDS opt_fast=-O1
  # The other testbenches run tests of seconds, so their builds are unoptimized.
  # Unoptimized, tb_wme_fme took 241 CPU seconds and unit_fme_s1 ran in 20 s. The ctl
  # testbench's directed cases inline into one coroutine of about 800,000 lines,
  # which gcc at -O1 had not compiled after 32 CPU minutes.
  [ "$top" = tb_wme_top ] || opt_fast=-O0
  rm -f "$out/obj/$name/sim"
  # One limit for both steps, so that a build past it fails
  if timeout "$build_limit" bash -c 'verilator --cc --exe --main --timing --assert --coverage-line \
    -Wno-fatal -Wno-lint -Wno-style -f "$1" --top-module "$2" "${@:5}" -Mdir "$3" -o sim &&
    MAKEFLAGS= make -s -j"$JOBS" -C "$3" -f "V$2.mk" OPT_FAST="$4" OPT_SLOW=-O0 OPT_GLOBAL=-O0' \
    build "$files" "$top" "$out/obj/$name" "$opt_fast" "$@" >"$log" 2>&1 &&
    [ -x "$out/obj/$name/sim" ]; then
    # Only the binary is run: the C++ and objects, up to 470 MB a testbench, go
    find "$out/obj/$name" -mindepth 1 ! -name sim -delete
    echo "built $name in $((SECONDS - began)) s" >"$out/verdicts/build_$name"
  else
    echo "FAIL build $name (after $((SECONDS - began)) s, see $log)" >"$out/verdicts/build_$name"
  fi
  echo "$name $(date +%s)" >>"$out/built.txt"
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
  local verdict=$out/verdicts/$name
  [ -x "$binary" ] || { echo "FAIL $name (not built)" >"$verdict"; return; }
  local TIMEFORMAT='%U %S' rc
  { time timeout "$limit" "$binary" "${plusargs[@]}" >"$log" 2>&1; } 2>"$out/log/$name.cpu"
  rc=$?
  echo "$name $(awk '{printf "%d", $1 + $2 + 0.5}' "$out/log/$name.cpu")" >>"$out/seconds.new"
  if [ $rc -eq 0 ] && grep -qE '(^|: )[1-9][0-9]* passed, 0 failed' "$log" && [ -s "$out/dat/$name.dat" ]; then
    echo "PASS $name" >"$verdict"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name (wall-clock limit)" >"$verdict"
  else
    echo "FAIL $name (exit $rc, see $log)" >"$verdict"
  fi
}
export -f build_name build run
export out limit build_limit JOBS=$jobs

# Longest tests first, by the CPU seconds of the last run in OUTDIR or else
# dv/test_seconds.txt, which holds the simulator's; a test in neither starts first
touch "$out/seconds.txt"
rm -f "$out/seconds.new" "$out/built.txt"
history=$out/seconds.txt
[ -s "$history" ] || history=dv/test_seconds.txt
[ -f "$history" ] || history=/dev/null
awk 'FILENAME == ARGV[1] {seconds[$1] = $2; next}
     {print ($1 in seconds ? seconds[$1] : 1000000) " " $0}' "$history" "$out/tests.txt" |
  sort -s -rn -k1,1 | cut -d' ' -f2- >"$out/order.txt"

# One rule per build and per run. The builds come first, the one whose runs take
# longest first, because tb_wme_top's build and runs are the longest chain of CI.
declare -A build_seconds=()
while read -r name files top seed init args; do
  # shellcheck disable=SC2086
  build=$(build_name "$files" "$top" $args)
  build_seconds[$build]=$((${build_seconds[$build]:-0} + $(awk -v name="$name" \
    '$1 == name {print ($2 > 100000 ? 100000 : $2); found = 1} END {if (!found) print 0}' "$history")))
done <"$out/order.txt"
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  printf 'all:'
  for build in "${!build_seconds[@]}"; do
    echo "${build_seconds[$build]} $build"
  done | sort -rn | sed 's/^[0-9]* / build_/' | tr -d '\n'
  cut -d' ' -f1 "$out/order.txt" | sed 's/^/ run_/' | tr -d '\n'
  echo
  declare -A built=()
  while read -r name files top seed init args; do
    # shellcheck disable=SC2086
    build=$(build_name "$files" "$top" $args)
    if [ -z "${built[$build]:-}" ]; then
      built[$build]=1
      # shellcheck disable=SC2086
      printf '.PHONY: build_%s\nbuild_%s:\n\t@build %s %s %s %s\n' "$build" "$build" "$build" \
        "$files" "$top" "$(printf '%s\n' $args | grep '^-G' | tr '\n' ' ')"
    fi
    printf '.PHONY: run_%s\nrun_%s: build_%s\n\t@run %s %s %s %s %s %s\n' "$name" "$name" "$build" \
      "$name" "$files" "$top" "$seed" "$init" "$args"
  done < <(sed 's/\$/$$/g' "$out/order.txt")
} >"$out/coverage.mk"

if [[ " ${MAKEFLAGS:-} " == *jobserver-auth* ]]; then
  make -s -k --no-print-directory -f "$out/coverage.mk"
else
  make -s -k --no-print-directory -j "$jobs" -f "$out/coverage.mk"
fi
cat "$out/seconds.txt" "$out/seconds.new" 2>/dev/null |
  awk '{seconds[$1] = $2} END {for (name in seconds) print name, seconds[name]}' | sort \
  >"$out/seconds.tmp" && mv "$out/seconds.tmp" "$out/seconds.txt"
built=$(sort -n -k2,2 "$out/built.txt" 2>/dev/null | tail -1 | cut -d' ' -f2)
ran=$(date +%s)

# A build or test without a verdict did not run
cat "$out"/verdicts/build_* >"$out/builds.txt" 2>/dev/null
grep -q . "$out/builds.txt" || echo "FAIL build (no build ran)" >>"$out/builds.txt"
while read -r name _; do
  [ -s "$out/verdicts/$name" ] || echo "FAIL $name (no result)" >"$out/verdicts/$name"
done <"$out/tests.txt"
cut -d' ' -f1 "$out/tests.txt" | sed "s|^|$out/verdicts/|" | xargs -r cat | sort -k2 \
  >"$out/results.txt"
cat "$out/builds.txt" "$out/results.txt"
# Tests in the failing-tests section of the known issues are reported, not counted
known=$(sed -n '/^Failing tests$/{n;:a;n;/^-\{3,\}$/q;p;ba}' doc/known_issues.rst |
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
echo "last build done after $((${built:-$start} - start)) s, tests done after $((ran - start)) s, total $(($(date +%s) - start)) s" |
  tee -a "$out/summary.txt"
[ "$failed" -eq 0 ] && [ $goal -eq 0 ]
