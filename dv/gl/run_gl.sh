#!/usr/bin/env bash
# Gate-level runs of a full wme_top netlist, with two RTL runs beside them
# Usage: run_gl.sh NETLIST OUTDIR [FILTER]
set -uo pipefail
netlist=$(realpath -m "$1")
out=$(realpath -m "$2")
filter=${3:-.}
root=$(cd "$(dirname "$0")/../.." && pwd)
gl_sim=${GL_RUN:-$root/tools/gl_sim.sh}
sim=${SIM_RUN:-$root/tools/sim.sh}
limit=${GL_TIMEOUT:-14400}
mkdir -p "$out"

# The last run is the RTL built with the macro models, as synthesis builds it
runs=(
  "rtl_reset_x|$sim dv/gl/reset_x_rtl.f tb_wme_reset_x 1 -"
  "gl_reset_x|$gl_sim $netlist $out/gl_reset_x dv/gl/reset_x.f tb_wme_reset_x 1"
  "gl_one_block_4|$gl_sim $netlist $out/gl_one_block_4 dv/gl/tb.f tb_wme_top 4 +test=one_block"
  "gl_agg_one_area_220|$gl_sim $netlist $out/gl_agg_one_area_220 dv/gl/tb.f tb_wme_top 220 +test=agg_one_area"
  "gl_depth_one_block_300|$gl_sim $netlist $out/gl_depth_one_block_300 dv/gl/tb.f tb_wme_top 300 +test=depth_one_block"
  "gl_refs_b_two_502|$gl_sim $netlist $out/gl_refs_b_two_502 dv/gl/tb.f tb_wme_top 502 +test=refs_b_two"
  "rtl_macros_one_block_4|$sim dv/gl/macros_rtl.f tb_wme_top 4 - +test=one_block"
)

# A run passes on exit 0 with a closing "N passed, 0 failed", N > 0
failed=0
ran=0
for entry in "${runs[@]}"; do
  name=${entry%%|*}
  command=${entry#*|}
  grep -qE "$filter" <<<"$name" || continue
  ran=$((ran + 1))
  log=$out/$name.log
  # shellcheck disable=SC2086
  (cd "$root" && timeout "$limit" /usr/bin/time -f 'gl run: %e s, %M KB peak' $command) >"$log" 2>&1
  rc=$?
  usage=$(grep -h '^gl run:' "$log" | tail -1 | sed 's/^gl run: //')
  if [ $rc -eq 0 ] && grep -qE '(^|: )[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "PASS $name ($usage)"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name (wall-clock limit of $limit s)"
    failed=$((failed + 1))
  else
    echo "FAIL $name (exit $rc, $usage, see $log)"
    failed=$((failed + 1))
  fi
done

[ $ran -gt 0 ] || { echo "no run matched $filter"; exit 1; }
echo "gate-level runs: $((ran - failed)) passed, $failed failed"
[ $failed -eq 0 ]
