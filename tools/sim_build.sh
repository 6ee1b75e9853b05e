#!/usr/bin/env bash
# Compile a testbench into a cache folder for sim.sh and stop.
# Usage: sim_build.sh CACHE_DIR FILELIST TOP [OPTIONS...]
# OPTIONS are the compile options of the tests (-G and the like); plusargs are dropped.
# The simulator has no compile-only mode, so we start a run and end it as soon as
# the compiled image is in the cache. A run that ends first is fine if it left one.
set -uo pipefail
cache=$1
files=$2
top=$3
shift 3
options=()
for arg; do
  [[ $arg == +* ]] || options+=("$arg")
done
rm -rf "$cache"
mkdir -p "$cache"

SIM_CACHE=$cache setsid "$(dirname "$0")/sim.sh" "$files" "$top" 1 - "${options[@]}" &
pid=$!
while kill -0 "$pid" 2>/dev/null; do
  if compgen -G "$cache/*.image" >/dev/null; then
    kill -- -"$pid" 2>/dev/null
    wait "$pid" 2>/dev/null
    echo "compiled into $cache"
    exit 0
  fi
  sleep 0.2
done
wait "$pid"
rc=$?
if compgen -G "$cache/*.image" >/dev/null; then
  echo "compiled into $cache"
  exit 0
fi
echo "no compile in $cache (exit $rc)"
exit 1
