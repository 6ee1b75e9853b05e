#!/usr/bin/env bash
# Equivalence of a synthesized or routed unit netlist with the unit's RTL
# Usage: eqcheck.sh UNIT NETLIST OUTDIR [RTL_COMMIT|-] [SYNTH_NETLIST]
# RTL_COMMIT "-" takes the working tree. EQ_BUDGET_S, EQ_RSS_GB, EQ_MAX_SIZE
# and EQ_THREADS set the checker's wall time, memory, design size and threads.
# Units in EQ_VIA_SYNTH are proved in two steps, the routed netlist against
# SYNTH_NETLIST and that against the RTL.
# A unit named MODULE_top with EQ_BOXES set is the layout of MODULE with those
# submodules cut out (syn/layout/box_ports.py): the boxes are put back around it
# from SYNTH_NETLIST's folder, and it is proved against MODULE with them as boxes.
# Exit 0 is a proof, 1 a difference, 2 no answer, anything else no run.
set -euo pipefail
unit=$1
netlist=$2
out=$3
commit=${4:--}
synth_netlist=${5:-}
root=$(cd "$(dirname "$0")/.." && pwd -P)
source "$root/tools/asap7_common.sh"
sdc=${EQ_SDC:-$root/syn/layout/wme_unit.sdc}
budget=${EQ_BUDGET_S:-3600}

# The flat reference of wme_fme is past the checker's default size and takes it
# about 15 GB, so its routed netlist is first compared with the synthesized one
# gate by gate, and the synthesized one with the RTL under a larger limit.
two_step=false
case " ${EQ_VIA_SYNTH-wme_fme} " in
  *" $unit "*) two_step=true ;;
esac
if $two_step; then
  if [ ! -s "$synth_netlist" ]; then
    echo "eqcheck.sh: $unit goes through its synthesized netlist, and none was given" >&2
    exit 5
  fi
  memory=${EQ_RSS_GB:-18}
  max_size=${EQ_MAX_SIZE:-268435456}
  threads=${EQ_THREADS:-4}
else
  memory=${EQ_RSS_GB:-10}
  max_size=${EQ_MAX_SIZE:-134217728}
  threads=${EQ_THREADS:-2}
fi

[ -s "$netlist" ] || { echo "eqcheck.sh: no netlist at $netlist" >&2; exit 5; }
grep -q "^module $unit *(" "$netlist" || { echo "eqcheck.sh: no module $unit in $netlist" >&2; exit 5; }

# The top of a unit laid out by its submodules
piece=$unit
boxes=()
box_flags=()
if [ "$unit" != "${unit%_top}" ] && [ -n "${EQ_BOXES:-}" ]; then
  unit=${piece%_top}
  read -r -a boxes <<< "$EQ_BOXES"
  for module in "${boxes[@]}"; do
    box_flags+=(--blackbox "$module")
  done
  box_map=$(dirname "$synth_netlist")/boxes.json
  [ -s "$box_map" ] || { echo "eqcheck.sh: no box map at $box_map" >&2; exit 5; }
fi

# The checker refuses links and inputs beside its job, so it runs in the real
# folder with every input copied one folder below.
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
rm -rf "$out/in" "$out/src" "$out/synth"
mkdir -p "$out/in" "$out/src" "$out/synth"
if [ ${#boxes[@]} -gt 0 ]; then
  python3 "$root/syn/layout/box_ports.py" wrap "$netlist" "$box_map" "$out/in/net.v"
else
  cp -L "$netlist" "$out/in/net.v"
fi
rtl_candidate=in/net.v
if $two_step; then
  cp -L "$synth_netlist" "$out/in/synth.v"
  rtl_candidate=in/synth.v
fi

# RTL of the commit, or of the working tree as it stands
head=$(git -C "$root" rev-parse HEAD)
if [ "$commit" = "-" ]; then
  cp -r "$root/rtl" "$out/src/rtl"
  described="working tree on $head"
  if ! git -C "$root" diff --quiet HEAD -- rtl; then
    git -C "$root" diff "$head" -- rtl > "$out/rtl.diff"
    described="$described with uncommitted RTL (rtl.diff, sha1 $(sha1sum < "$out/rtl.diff" | cut -c1-12))"
  fi
else
  git -C "$root" archive "$commit" rtl | tar -x -C "$out/src"
  described="commit $(git -C "$root" rev-parse "$commit")"
fi

# Synthesis again through synth.sh, for the inner stages that guide the checker.
# The netlist that layout started from (SYNTH_NETLIST) should come out byte for
# byte the same, which shows it was built from this RTL.
(cd "$out/src" && WME_UNIT=$piece SYNTH_THREADS=$threads SYNTH_STAGES=$out/in/st \
  "$root/tools/synth.sh" "$unit" rtl/wme.f "$sdc" "$out/synth" "${boxes[@]}") > /dev/null 2>&1 || {
  echo "eqcheck.sh: synthesis of $unit for the stages failed, see $out/synth/synth.log" >&2
  exit 5
}
rebuilt="not compared"
if [ -n "$synth_netlist" ]; then
  if cmp -s "$synth_netlist" "$out/synth/$unit.v"; then
    rebuilt="rebuilt byte for byte from this RTL"
  else
    rebuilt="differs from the netlist rebuilt from this RTL"
  fi
fi

# Reference with the macros as boxes
write_reference eqcheck.sh "$out/src" "$out" "$unit" rtl/wme.f "${box_flags[@]}"

# Uncommitted edits elsewhere in rtl/ leave a unit as committed when its
# reference comes out the same from HEAD.
if [ "$commit" = "-" ] && [ -e "$out/rtl.diff" ]; then
  rm -rf "$out/head"
  mkdir -p "$out/head"
  git -C "$root" archive "$head" rtl | tar -x -C "$out/head"
  (cd "$out/head" && gatesyn ref --top "$unit" "${macro_libs[@]}" "${box_flags[@]}" -D WME_ASAP7_MACROS \
    -o "$out/head/ref.v" -f rtl/wme.f) > "$out/head/ref.log" 2>&1 || true
  if cmp -s "$out/in/ref.v" "$out/head/ref.v"; then
    described="$described, the unit itself as in that commit"
  else
    described="$described, the unit itself changed"
  fi
fi

{
  echo "unit: $unit"
  if [ ${#boxes[@]} -gt 0 ]; then
    echo "piece: $piece, with ${boxes[*]} as boxes"
  fi
  echo "netlist: $(realpath "$netlist") ($(date -u -r "$netlist" '+%F %T') UTC, sha1 $(sha1sum < "$out/in/net.v" | cut -c1-12))"
  echo "rtl: $described"
  echo "synthesized netlist of layout: ${synth_netlist:--} ($rebuilt)"
  if $two_step; then
    echo "steps: routed netlist against the synthesized netlist, then the synthesized netlist against the RTL"
  fi
} > "$out/source.txt"

golden_x=$(golden_x_of "$out/in/ref.findings")

# Runs one job in the output folder and sets rc and seconds
run_job() {
  local job=$1 log=$2 start
  start=$(date +%s)
  set +e
  (cd "$out" && eqcheck --config "$job") > "$out/$log" 2>&1
  rc=$?
  set -e
  seconds=$(($(date +%s) - start))
  grep -h 'Verdict' "$out/$log" | tail -1 || true
}

# Routed against synthesized netlist, register by register
steps=""
if $two_step; then
  {
    # The boxes of a piece are declared beside both netlists
    box_file=
    [ ${#boxes[@]} -eq 0 ] || box_file=", 'in/ref.v.boxes'"
    echo "input_paths:"
    echo "  - ['in/synth.v'$box_file]"
    echo "  - ['in/net.v'$box_file]"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: $(liberty_list)"
    echo "mode: strict"
    echo "clock: ['clk_i']"
    echo "budget_wall_s: $budget"
    echo "budget_rss_gb: $memory"
    echo "threads: $threads"
    echo "report_json: 'report_gates.json'"
    echo "log_file: 'eqcheck_gates.log'"
  } > "$out/job_gates.yaml"
  run_job job_gates.yaml run_gates.log
  steps="routed netlist against the synthesized one $(verdict_of $rc) in $seconds s, register by register"
  if [ $rc -ne 0 ]; then
    echo "$piece: $(verdict_of $rc) ($steps; synthesized netlist against the RTL not run; $described)" |
      tee "$out/verdict.txt"
    exit $rc
  fi
  steps="$steps; synthesized netlist against the RTL: "
fi

rtl_job "$out" "$unit" "$rtl_candidate" "$golden_x" "$budget" "$memory" "$max_size" "$threads" > "$out/job.yaml"

run_job job.yaml run.log
echo "$piece: $steps$(verdict_of $rc) in $seconds s, golden_x $golden_x ($described; layout netlist $rebuilt)" |
  tee "$out/verdict.txt"
exit $rc
