#!/usr/bin/env bash
# Synthesis at the slow ASAP7 corner with the register-file and RAM macros.
# Usage: synth.sh TOP FILELIST SDC OUTDIR [MODULE...]
# Each MODULE named after OUTDIR stays a black box. SYNTH_STAGES names a folder
# for the inner stages that guide the equivalence checker.
set -euo pipefail
top=$1
files=$2
sdc=$3
out=$4
source "$(dirname "$0")/asap7_common.sh"
extra=()
for module in "${@:5}"; do
  extra+=(--blackbox "$module")
done
if [ -n "${SYNTH_STAGES:-}" ]; then
  extra+=(--stages "$SYNTH_STAGES")
fi
mkdir -p "$out"
gatesyn --top "$top" "${libs[@]}" --sdc "$sdc" "${cell_rules[@]}" \
  --threads "${SYNTH_THREADS:-$(nproc)}" "${extra[@]}" -D WME_ASAP7_MACROS -o "$out/$top.v" -f "$files" 2>&1 | tee "$out/synth.log"
