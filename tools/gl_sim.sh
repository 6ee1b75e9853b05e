#!/usr/bin/env bash
# Gate-level simulation of a wme_top netlist from x, without timing
# Usage: gl_sim.sh NETLIST OUTDIR FILELIST TOP SEED [PLUSARGS...]
set -euo pipefail
netlist=$1
out=$2
files=$3
top=$4
seed=$5
shift 5
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

[ -s "$netlist" ] || { echo "gl_sim.sh: no netlist at $netlist" >&2; exit 1; }
grep -q '^module wme_top *(' "$netlist" || { echo "gl_sim.sh: no module wme_top in $netlist" >&2; exit 1; }
# A renamed copy, so that dv/gl/wme_top.sv can take the parameters of the RTL
sed 's/^module wme_top *(/module wme_top_netlist(/' "$netlist" > "$out/wme_top_netlist.v"

models=()
for model in "$cells"/*RVT*.v "$cells/empty.v"; do
  models+=(-v "$model")
done
exec poppy sim -f "$files" "$out/wme_top_netlist.v" "${models[@]}" -nospecify \
  --top "$top" --seed "$seed" "$@"
