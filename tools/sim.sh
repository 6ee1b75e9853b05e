#!/usr/bin/env bash
# Compile and run one simulation.
# Usage: sim.sh FILELIST TOP SEED INIT_MODULE|- [PLUSARGS...]
# With INIT_MODULE every register of that module starts from a random value.
# With SIM_CACHE set, the compile is taken from that folder when sim_build.sh or an
# earlier run left one there. Seeds and plusargs are not part of the compile.
set -euo pipefail
files=$1
top=$2
seed=$3
init=$4
shift 4
# One thread to simulate and one to build and write output, because the suite runs
# a test on every core and further threads there mostly add CPU time. The build
# thread stays even on two cores, because without it (--build-threads 0) long runs
# are several times slower: two measurement tests had not finished after 650 CPU
# seconds that took 158 and 189 with it. Both options are part of the cache key,
# so sim_build.sh compiles through this script.
# A run ends at its 20th error: a failing run (a mutant's, say) then leaves a short
# log, where it would otherwise print every later assertion and check, once up to
# 200 MB, and spend the rest of its time on that.
args=(sim -f "$files" --top "$top" --seed "$seed" --threads 1 --build-threads 1 --stop-after-errors 20)
if [ "$init" != "-" ]; then
  # Random initial state compiles on its own and never uses the cache
  args+=("--two-state=random:$seed" --two-state-module "$init")
elif [ -n "${SIM_CACHE:-}" ]; then
  args+=(--cache "$SIM_CACHE")
fi
exec poppy "${args[@]}" "$@"
