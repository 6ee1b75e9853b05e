#!/usr/bin/env bash
# Structural check of the whole design: no latch, loop, undriven or multiply driven net.
# Usage: elab.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1
files=$2
out=$3
mkdir -p "$out"
gatesyn lint --top "$top" --rules chip --no-latches --check-all \
  --lists "$out/" -f "$files" 2>&1 | tee "$out/elab.log"
