#!/usr/bin/env bash
# Compile and run one simulation.
# Usage: sim.sh FILELIST TOP SEED INIT_MODULE|- [PLUSARGS...]
# With INIT_MODULE every register of that module starts from a random value.
set -euo pipefail
files=$1
top=$2
seed=$3
init=$4
shift 4
args=(sim -f "$files" --top "$top" --seed "$seed")
if [ "$init" != "-" ]; then
  args+=("--two-state=random:$seed" --two-state-module "$init")
fi
exec poppy "${args[@]}" "$@"
