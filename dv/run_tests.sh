#!/usr/bin/env bash
# Runs the tests of a list in parallel and prints one closing line.
# Usage: run_tests.sh LIST OUTDIR [FILTER]
# A list line is: NAME FILELIST TOP SEED INIT_MODULE|- [PLUSARGS...]
# A test passes when the simulator exits 0 and its log ends a run with
# "N passed, 0 failed" for N > 0. Tests named in the failing-tests section of
# doc/known_issues.rst are reported but do not fail the run.
#
# Each testbench (file list, top and compile options such as -G) is compiled once into
# OUTDIR/builds. Lines of the same testbench and +test form a group, which runs its
# tests one after another from its own copy of that compile. A line with INIT_MODULE
# compiles on its own, because random initial state is part of the compile. Groups
# and such lines start longest first, by the seconds of the last run in OUTDIR or else
# dv/test_seconds.txt; a test in neither starts ahead of both. Under make -j they take
# their slots from the calling make, so other targets share the cores; alone, JOBS run
# at once.
# CPU seconds of each test and compile go to OUTDIR/seconds.txt and
# OUTDIR/builds/seconds.txt, and their sums to the closing lines.
set -uo pipefail
list=$1
out=$2
filter=${3:-.}
root=$(cd "$(dirname "$0")/.." && pwd)
sim=${SIM_RUN:-$root/tools/sim.sh}
sim_build=${SIM_BUILD:-$root/tools/sim_build.sh}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-900}
build_limit=${BUILD_TIMEOUT:-900}
typical=$root/dv/test_seconds.txt
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/builds" "$out/groups" "$out/verdicts"
rm -f "$out/seconds.new"
mkdir -p "$out/builds" "$out/groups" "$out/verdicts"

known=$(sed -n '/^Failing tests$/{n;:a;n;/^-\{3,\}$/q;p;ba}' "$root/doc/known_issues.rst" |
  grep -oP '^- ``\K[^`]+' || true)

# Compile options and plusargs are told apart by their first character
build_name() {
  local files=$1 top=$2 arg name
  shift 2
  name="${top}_${files%/files.f}"
  for arg; do
    [[ $arg == +* ]] || name+="_${arg#-}"
  done
  echo "${name//[^A-Za-z0-9_]/_}"
}

build_one() {
  local name=$1
  shift
  local TIMEFORMAT='%U %S' rc
  { time (cd "$root" && timeout "$build_limit" "$sim_build" "$out/builds/$name" "$@" \
    >"$out/builds/$name.log" 2>&1); } 2>"$out/builds/$name.cpu"
  rc=$?
  echo "$name $(awk '{printf "%d", $1 + $2 + 0.5}' "$out/builds/$name.cpu")" >>"$out/builds/seconds.txt"
  echo $rc >"$out/builds/$name.rc"
}

run_one() {
  local name=$1 build=$2 group=$3 files=$4 top=$5 seed=$6 init=$7
  shift 7
  local log=$out/$name.log verdict=$out/verdicts/$name cache= waited=0
  if [ "$build" != - ]; then
    while [ ! -s "$out/builds/$build.rc" ] && [ $waited -lt $((build_limit * 5 + 300)) ]; do
      sleep 0.2
      waited=$((waited + 1))
    done
    if [ "$(cat "$out/builds/$build.rc" 2>/dev/null)" != 0 ]; then
      echo "FAIL $name (not built, see $out/builds/$build.log)" >"$verdict"
      return
    fi
    cache=$out/groups/$group
    [ -d "$cache" ] || { mkdir -p "$cache" && cp "$out/builds/$build"/*.image "$cache/"; }
  fi
  # CPU seconds order the next run, because wall-clock time on a shared machine varies
  local TIMEFORMAT='%U %S' rc
  { time (cd "$root" && SIM_CACHE=$cache timeout "$limit" "$sim" "$files" "$top" "$seed" "$init" \
    "$@" >"$log" 2>&1); } 2>"$out/verdicts/$name.cpu"
  rc=$?
  echo "$name $(awk '{printf "%d", $1 + $2 + 0.5}' "$out/verdicts/$name.cpu")" >>"$out/seconds.new"
  if [ $rc -eq 0 ] && grep -qE '(^|: )[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "PASS $name" >"$verdict"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name (wall-clock limit)" >"$verdict"
  else
    echo "FAIL $name (exit $rc, see $log)" >"$verdict"
  fi
}
drop_group() {
  rm -rf "${out:?}/groups/$1"
}
export -f build_one run_one drop_group
export out root sim sim_build limit build_limit

# Test lines, longest first (in CPU seconds)
grep -vE '^\s*(#|$)' "$list" | grep -E "^\S*($filter)" | sed 's/[[:space:]]*$//' >"$out/tests.txt"
touch "$out/seconds.txt"
history=$out/seconds.txt
[ -s "$history" ] || history=$typical
[ -f "$history" ] || history=/dev/null
awk 'FILENAME == ARGV[1] {seconds[$1] = $2; next}
     {print ($1 in seconds ? seconds[$1] : 1000000) " " $0}' "$history" "$out/tests.txt" |
  sort -s -rn -k1,1 >"$out/order.txt"

# Groups. Beside the image in its cache folder the simulator keeps the code that the
# runs there compiled. A later run of the same test, with another seed or other
# plusargs besides +test, then needs a third to a half of the CPU time, where code
# that another test left there does not help and can cost more than a fresh start.
# So the lines of one testbench and +test (or with the same plusargs, where there is
# no +test) form a group, which runs one test after another from its own copy of the
# image.
declare -A build_of=() group_of=() weight=() number=()
while read -r seconds name files top seed init args; do
  build_of[$name]=-
  group_of[$name]=-
  [ "$init" = - ] || continue
  # shellcheck disable=SC2086
  build_of[$name]=$(build_name "$files" "$top" $args)
  key="${build_of[$name]} $args"
  [[ " $args " != *" +test="* ]] || key="${build_of[$name]} $(grep -o ' +test=[^ ]*' <<<" $args")"
  [ -n "${number[$key]:-}" ] || number[$key]=${#number[@]}
  group_of[$name]=${number[$key]}
  weight[${number[$key]}]=$((${weight[${number[$key]}]:-0} + seconds))
done <"$out/order.txt"

# One make rule per compile, per group and per test of its own compile, so that a
# calling make -j shares its slots. The compiles come first, then the rest by their
# CPU seconds. A test waits for its compile itself rather than through a make
# prerequisite, because make would put off a test whose prerequisite is still running
# behind every later test and so break the longest-first order.
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  printf 'all:'
  while read -r seconds name _; do
    [ "${build_of[$name]}" = - ] || echo " build_${build_of[$name]}"
  done <"$out/order.txt" | awk '!seen[$0]++' | tr -d '\n'
  while read -r seconds name _; do
    group=${group_of[$name]}
    if [ "$group" = - ]; then
      echo "$seconds test_$name"
    else
      echo "${weight[$group]} group_$group"
    fi
  done <"$out/order.txt" | awk '!seen[$2]++' | sort -s -rn -k1,1 | cut -d' ' -f2 |
    sed 's/^/ /' | tr -d '\n'
  echo
  declare -A built=() recipe=()
  while read -r seconds name files top seed init args; do
    build=${build_of[$name]}
    group=${group_of[$name]}
    if [ "$group" = - ]; then
      printf '.PHONY: test_%s\ntest_%s:\n\t@run_one %s - - %s %s %s %s %s\n' "$name" "$name" \
        "$name" "$files" "$top" "$seed" "$init" "$args"
      continue
    fi
    if [ -z "${built[$build]:-}" ]; then
      built[$build]=1
      # shellcheck disable=SC2086
      printf '.PHONY: build_%s\nbuild_%s:\n\t@build_one %s %s %s %s\n' "$build" "$build" \
        "$build" "$files" "$top" "$(printf '%s\n' $args | grep -v '^+' | tr '\n' ' ')"
    fi
    recipe[$group]+=$(printf '\t@run_one %s %s %s %s %s %s %s %s' "$name" "$build" "$group" \
      "$files" "$top" "$seed" "$init" "$args")$'\n'
  done < <(sed 's/\$/$$/g' "$out/order.txt")
  # A group's tests, longest first, then its copy goes
  for group in "${!recipe[@]}"; do
    printf '.PHONY: group_%s\ngroup_%s:\n%s\t@drop_group %s\n' "$group" "$group" \
      "${recipe[$group]}" "$group"
  done
} >"$out/tests.mk"

if [[ " ${MAKEFLAGS:-} " == *jobserver-auth* ]]; then
  make -s -k --no-print-directory -f "$out/tests.mk"
else
  make -s -k --no-print-directory -j "$jobs" -f "$out/tests.mk"
fi

# Durations for the next run's order
cat "$out/seconds.txt" "$out/seconds.new" 2>/dev/null |
  awk '{seconds[$1] = $2} END {for (name in seconds) print name, seconds[name]}' | sort \
  >"$out/seconds.tmp" && mv "$out/seconds.tmp" "$out/seconds.txt"

# The compiles (up to 614 MB a testbench) are not kept; their logs are
find "$out/builds" -mindepth 1 -maxdepth 1 -type d -exec rm -rf {} +
rm -rf "$out/groups"

# A test without a verdict did not run
while read -r name _; do
  [ -s "$out/verdicts/$name" ] || echo "FAIL $name (no result)" >"$out/verdicts/$name"
done <"$out/tests.txt"
cut -d' ' -f1 "$out/tests.txt" | sed "s|^|$out/verdicts/|" | xargs -r cat >"$out/results.txt"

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

# CPU time of the tests and compiles that ran
test_total=$(cat "$out/seconds.new" 2>/dev/null | awk '{total += $2} END {print total + 0}')
read -r build_total build_count < <(cat "$out/builds/seconds.txt" 2>/dev/null |
  awk '{total += $2} END {print total + 0, NR}')
echo "CPU seconds: $test_total in tests, $build_total in $build_count compiles"
echo "known failures (listed in doc/known_issues.rst): $expected"
echo "tests: $passed passed, $failed failed"
[ $((passed + failed + expected)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $failed -eq 0 ]
