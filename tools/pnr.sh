#!/usr/bin/env bash
# Synthesis and layout of one unit of wme_top at full size, then its results row.
# Usage: pnr.sh UNIT OUTDIR
# A unit named MODULE_top with WME_BOXES set is MODULE with those submodules as
# boxes, laid out with their pins as ports (syn/layout/box_ports.py).
set -euo pipefail
export SYNTH_THREADS=${NUM_CORES:-4}
unit=$1
out=$(realpath -m "$2")
root=$(pwd)
layout=$root/syn/layout
flow=$out/flow
results=$flow/results/asap7/$unit/base

# Synthesis of the unit alone, with a note of the RTL it was given
rm -rf "$out"
mkdir -p "$out"
folder=${unit#wme_}
sources=(rtl/${folder%%_*} rtl/common rtl/wme_pkg.sv)
{
  echo "last RTL commit $(git log -1 --format=%h -- "${sources[@]}")"
  git status --porcelain -- "${sources[@]}" | sed 's/^/uncommitted /'
} > "$out/rtl_state.txt"
if [ "$unit" != "${unit%_top}" ] && [ -n "${WME_BOXES:-}" ]; then
  module=${unit%_top}
  read -r -a boxes <<< "$WME_BOXES"
  WME_UNIT=$unit "$root/tools/synth.sh" "$module" rtl/wme.f "$layout/wme_unit.sdc" "$out/synth" "${boxes[@]}"
  python3 "$layout/box_ports.py" cut "$out/synth/$module.v" "$unit" "$out/synth/boxes.json" "${boxes[@]}"
else
  WME_UNIT=$unit "$root/tools/synth.sh" "$unit" rtl/wme.f "$layout/wme_unit.sdc" "$out/synth"
fi
if ! grep -q "^module $unit" "$out/synth/$unit.v"; then
  echo "pnr.sh: no netlist of $unit" >&2
  exit 1
fi

# The flow takes the netlist as it stands; -o keeps make from rebuilding it
mkdir -p "$results"
cp "$out/synth/$unit.v" "$results/1_2_yosys.v"
cp "$layout/wme_unit.sdc" "$results/1_2_yosys.sdc"
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$layout/config.mk" \
  WORK_HOME="$flow" \
  WME_UNIT="$unit" \
  WME_NETLIST="$out/synth/$unit.v" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="${NUM_CORES:-4}" \
  POST_FINAL_REPORT_TCL="$root/tools/pnr_final.tcl" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish 2>&1 | tee "$out/flow.log"

# Results where the equivalence and gate-level runs look for them, as a copy
# because the equivalence checker refuses a path through a link
cp "$results/6_final.v" "$out/final.v"
python3 "$layout/report.py" "$out"
