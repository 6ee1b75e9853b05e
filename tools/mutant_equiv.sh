#!/usr/bin/env bash
# Equivalence of a mutant module with the original RTL
# Usage: mutant_equiv.sh TOP ORIGINAL MUTANT OUTDIR FILELIST [MODULE...]
# ORIGINAL and MUTANT are folders that hold an rtl/ tree, and FILELIST is read
# from each of them. Each MODULE stays a box on both sides.
# MUTANT_EQ_BUDGET_S, MUTANT_EQ_RSS_GB and MUTANT_EQ_THREADS set the checker's
# wall time, memory and threads.
# Exit 0 is a proof, 1 a difference, 2 no answer, anything else no run.
set -euo pipefail
top=$1
original=$(cd "$2" && pwd -P)
mutant=$(cd "$3" && pwd -P)
out=$4
filelist=$5
boxes=("${@:6}")
here=$(cd "$(dirname "$0")" && pwd -P)
source "$here/asap7_common.sh"
sdc=${EQ_SDC:-$here/../syn/layout/wme_unit.sdc}
budget=${MUTANT_EQ_BUDGET_S:-1800}
memory=${MUTANT_EQ_RSS_GB:-8}
threads=${MUTANT_EQ_THREADS:-2}
max_size=${EQ_MAX_SIZE:-268435456}

box_flags=()
for module in "${boxes[@]}"; do
  box_flags+=(--blackbox "$module")
done

# A module with boxes is timed as its layout piece
unit=$top
[ ${#boxes[@]} -eq 0 ] || unit=${top}_top

# The checker refuses links and inputs beside its job
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
rm -rf "$out/in" "$out/synth"
mkdir -p "$out/in" "$out/synth"

# The mutant synthesized, with the stages that guide the checker
start=$(date +%s)
(cd "$mutant" && WME_UNIT=$unit SYNTH_THREADS=$threads SYNTH_STAGES=$out/in/st \
  "$here/synth.sh" "$top" "$filelist" "$sdc" "$out/synth" "${boxes[@]}") > /dev/null 2>&1 || {
  echo "mutant_equiv.sh: synthesis of the mutant's $top failed, see $out/synth/synth.log" >&2
  exit 5
}
cp "$out/synth/$top.v" "$out/in/net.v"
echo "synthesis of the mutant: $(($(date +%s) - start)) s"

# Reference of the original RTL
write_reference mutant_equiv.sh "$original" "$out" "$top" "$filelist" "${box_flags[@]}"

golden_x=$(golden_x_of "$out/in/ref.findings")
rtl_job "$out" "$top" in/net.v "$golden_x" "$budget" "$memory" "$max_size" "$threads" > "$out/job.yaml"

# The checker's own budget ends the job. The outer limit only catches a hang.
start=$(date +%s)
set +e
(cd "$out" && timeout $((budget + 300)) eqcheck --config job.yaml) > "$out/run.log" 2>&1
rc=$?
set -e
grep -h 'Verdict' "$out/run.log" | tail -1 || true
echo "$top: mutant against the original RTL $(verdict_of $rc) in $(($(date +%s) - start)) s, golden_x $golden_x" |
  tee "$out/verdict.txt"
exit $rc
