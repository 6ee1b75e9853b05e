#!/usr/bin/env bash
# Runs the default tasks of every dv/formal/*/*.sby in SymbiYosys, one line per task.
# Usage: run_formal.sh [OUTDIR]  (build/formal by default)
# Under make -j the tasks take their slots from the calling make, alone JOBS run at once.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-3600}
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/verdicts"
mkdir -p "$out/verdicts"

# [files] paths are taken from the directory sby starts in. A job whose paths do
# not resolve from its own folder is started from the repository root.
start_dir() {
  local config=$1 dir path
  dir=$(dirname "$config")
  for path in $(sby --dumpfiles "$config" 2>/dev/null); do
    [ -e "$dir/$path" ] || { echo "$root"; return; }
  done
  echo "$dir"
}

run_task() {
  local config=$1 task=$2 unit job name work cfg mode depth engine verdict
  unit=$(basename "$(dirname "$config")")
  job=$(basename "$config" .sby)
  name=$unit/$job
  [ "$task" = - ] && task= || name+=":$task"
  work=$out/$unit/$job${task:+_$task}
  cfg=$(sby --dumpcfg "$config" $task)
  mode=$(awk '$1 == "mode" {print $2}' <<<"$cfg")
  depth=$(awk '$1 == "depth" {print $2}' <<<"$cfg")
  engine=$(sed -n '/^\[engines\]/{n;p}' <<<"$cfg")
  mkdir -p "$out/$unit"
  (cd "$(start_dir "$config")" && timeout "$limit" sby -f -d "$work" "$config" $task) \
    >"$work.log" 2>&1
  local rc=$? detail=
  verdict=$(awk '{print $1}' "$work/status" 2>/dev/null)
  [ $rc -eq 124 ] && verdict=TIMEOUT
  # A proof holds without a bound, by PDR or by k-induction of the given depth.
  # Bounded checks and covers stop at the depth (20 by default).
  local bound="depth ${depth:-20}"
  if [[ $engine == "abc pdr"* ]]; then
    bound="unbounded"
  elif [ "$mode" = prove ]; then
    bound="unbounded, k-induction of depth ${depth:-20}"
  fi
  if [ $rc -ne 0 ] || [ "$verdict" != PASS ]; then
    detail=" (${verdict:-no status}, exit $rc, see $work.log)"
    verdict=FAIL
  fi
  echo "$verdict $name mode $mode, $bound, engine $engine$detail" >"$out/verdicts/${name//[\/:]/_}"
}
export -f start_dir run_task
export root out limit

# One make rule per task
for config in "$root"/dv/formal/*/*.sby; do
  tasks=$(sby --dumpdefaults "$config")
  for task in ${tasks:--}; do
    echo "$config $task"
  done
done >"$out/tasks.txt"
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  printf 'all:'
  seq 1 "$(wc -l <"$out/tasks.txt")" | sed 's/^/ task_/' | tr -d '\n'
  echo
  number=0
  while read -r config task; do
    number=$((number + 1))
    printf 'task_%s:\n\t@run_task %s %s\n' "$number" "$config" "$task"
  done <"$out/tasks.txt"
} >"$out/formal.mk"
if [[ " ${MAKEFLAGS:-} " == *jobserver-auth* ]]; then
  make -s -k --no-print-directory -f "$out/formal.mk"
else
  make -s -k --no-print-directory -j "$jobs" -f "$out/formal.mk"
fi
cat "$out"/verdicts/* 2>/dev/null | sort -k2 | tee "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
total=$(wc -l <"$out/results.txt")
# A task without a verdict did not run
[ "$total" -eq "$(wc -l <"$out/tasks.txt")" ] || echo "FAIL: $(wc -l <"$out/tasks.txt") tasks, $total verdicts"
total=$(wc -l <"$out/tasks.txt")
echo "formal: $passed passed, $((total - passed)) failed"
[ "$total" -gt 0 ] && [ "$passed" -eq "$total" ]
