#!/usr/bin/env bash
# Runs the default tasks of every dv/formal/*/*.sby in SymbiYosys, one line per task.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/formal
jobs=${JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-3600}
mkdir -p "$out"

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
  echo "$verdict $name mode $mode, $bound, engine $engine$detail"
}
export -f start_dir run_task
export root out limit

for config in "$root"/dv/formal/*/*.sby; do
  tasks=$(sby --dumpdefaults "$config")
  for task in ${tasks:--}; do
    echo "$config $task"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _ | sort -k2 | tee "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
total=$(wc -l <"$out/results.txt")
echo "formal: $passed passed, $((total - passed)) failed"
[ "$total" -gt 0 ] && [ "$passed" -eq "$total" ]
