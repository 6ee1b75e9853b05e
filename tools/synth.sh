#!/usr/bin/env bash
# Synthesis at the slow ASAP7 corner with the register-file and RAM macros.
# Usage: synth.sh TOP FILELIST SDC OUTDIR [MODULE...]
# Each MODULE named after OUTDIR stays a black box.
set -euo pipefail
top=$1
files=$2
sdc=$3
out=$4
boxes=()
for module in "${@:5}"; do
  boxes+=(--blackbox "$module")
done
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"
libs=()
for name in SIMPLE AO OA INVBUF; do
  libs+=(--lib "$(ls $lib/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib.gz)")
done
libs+=(--lib "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for macro in fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x32; do
  libs+=(--lib "$lib/$macro.lib")
done
gatesyn --top "$top" "${libs[@]}" --sdc "$sdc" --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --threads "${SYNTH_THREADS:-$(nproc)}" "${boxes[@]}" -D WME_ASAP7_MACROS -o "$out/$top.v" -f "$files" 2>&1 | tee "$out/synth.log"
