#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the RTL and runs its test, or the
# equivalence proof of a proved row.
# Prints one line per mutant, the count of each verdict and the closing count.
# Under make -j the mutants take their slots from the calling make, alone JOBS run at once.
# MUTANTS limits the run to the ids it lists, MUTANT_ROWS to the rows with a test
# (tests) or to the proved rows (proofs).
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-600}
proof_limit=${PROOF_TIMEOUT:-900}
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/verdicts"
mkdir -p "$out/verdicts"

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  ln -s "$root/tools" "$work/tools"
  if ! python3 "$root/dv/mutants/apply_mutant.py" "$work/$file" "$line" "$old" "$new"; then
    echo "GONE $id"
    return
  fi
  # Rows that no test can kill are proved equal to the original instead. Only a
  # finished proof counts; a failed, unknown or timed-out one is a survivor.
  case $test in
    eqy:*)
      if "$root/dv/mutants/prove_equivalent.sh" "$id" "$work/eqy" >"$work/run.log" 2>&1; then
        echo "EQUIVALENT $id (${test#eqy:})"
      else
        echo "UNPROVED $id (${test#eqy:}, see $work/run.log)"
      fi
      return
      ;;
    equiv:*)
      if prove_synthesized "$id" "${test#equiv:}" "$work" >"$work/run.log" 2>&1; then
        echo "EQUIVALENT $id (${test#equiv:})"
      else
        echo "UNPROVED $id (${test#equiv:}, see $work/run.log)"
      fi
      return
      ;;
  esac
  local spec
  spec=$(grep -E "^$test " "$root/dv/tests.list") || { echo "NOTEST $id $test"; return; }
  read -r _ files top seed init plusargs <<<"$spec"
  (cd "$work" && timeout "$limit" tools/sim.sh "$files" "$top" "$seed" "$init" $plusargs) \
    >"$work/run.log" 2>&1
  local rc=$?
  if grep -qE '^[^ ]+:[0-9]+: error:' "$work/run.log"; then
    echo "NOBUILD $id"
  elif [ $rc -eq 124 ]; then
    echo "SURVIVED $id (wall-clock limit)"
  elif [ $rc -ne 0 ]; then
    echo "KILLED $id"
  else
    echo "SURVIVED $id"
  fi
}

# The mutant's module synthesized and proved equal to the original RTL by the
# equivalence checker, with the module and boxes of its row in equivalence.tsv
prove_synthesized() {
  local id=$1 module=$2 work=$3 settings top sources boxes list
  settings=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/equivalence.tsv")
  [ -n "$settings" ] || { echo "no row for $id in equivalence.tsv"; return 1; }
  IFS=$'\t' read -r _ top sources boxes _ <<<"$settings"
  [ "$top" = "$module" ] || { echo "mutants.tsv names $module, equivalence.tsv $top"; return 1; }
  [ "$boxes" = - ] && boxes=
  list=rtl/wme.f
  if [ "$sources" != - ]; then
    list=$work/files.f
    tr ' ' '\n' <<<"$sources" >"$list"
  fi
  # shellcheck disable=SC2086
  timeout "$proof_limit" "$root/tools/mutant_equiv.sh" "$top" "$root" "$work" "$work/equiv" "$list" $boxes
}

# The row of the table with this id. Its fields are split at a byte that no field holds,
# because an empty field between two tabs would vanish.
run_row() {
  local id=$1 file line old new test
  IFS=$'\x1f' read -r _ file line old new test < <(awk -F'\t' -v id="$id" \
    'NR > 1 && $1 == id {printf "%s\x1f%s\x1f%s\x1f%s\x1f%s\x1f%s\n", $1, $3, $4, $6, $7, $8}' \
    "$root/dv/mutants/mutants.tsv")
  run_mutant "$id" "$file" "$line" "$old" "$new" "$test" >"$out/verdicts/$id"
}
export -f run_mutant run_row prove_synthesized
export root out limit proof_limit

# One make rule per mutant. The proofs take longest (m77's several minutes on two
# threads), so they start first rather than end the run.
ids=$(tail -n +2 "$root/dv/mutants/mutants.tsv" | awk -F'\t' '{print ($8 ~ /^equiv:/ ? 0 : $8 ~ /^eqy:/ ? 1 : 2), $1}' |
  sort -s -n -k1,1 | cut -d' ' -f2)
case ${MUTANT_ROWS:-all} in
  tests) ids=$(awk -F'\t' 'NR > 1 && $8 !~ /^(eqy|equiv):/ {print $1}' "$root/dv/mutants/mutants.tsv") ;;
  proofs) ids=$(grep -xF -f <(awk -F'\t' 'NR > 1 && $8 ~ /^(eqy|equiv):/ {print $1}' \
    "$root/dv/mutants/mutants.tsv") <<<"$ids") ;;
  all) ;;
  *) echo "MUTANT_ROWS is all, tests or proofs, not $MUTANT_ROWS"; exit 1 ;;
esac
if [ -n "${MUTANTS:-}" ]; then
  ids=$(grep -xF -f <(tr ' ' '\n' <<<"$MUTANTS") <<<"$ids") || { echo "no mutant $MUTANTS in the table"; exit 1; }
fi
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  echo "all: $(sed 's/^/mutant_/' <<<"$ids" | tr '\n' ' ')"
  for id in $ids; do
    printf 'mutant_%s:\n\t@run_row %s\n' "$id" "$id"
  done
} >"$out/mutants.mk"
if [[ " ${MAKEFLAGS:-} " == *jobserver-auth* ]]; then
  make -s -k --no-print-directory -f "$out/mutants.mk"
else
  make -s -k --no-print-directory -j "$jobs" -f "$out/mutants.mk"
fi
# A mutant without a verdict did not run, and counts as a survivor
for id in $ids; do
  [ -s "$out/verdicts/$id" ] || echo "SURVIVED $id (no result)" >"$out/verdicts/$id"
done
for id in $ids; do
  cat "$out/verdicts/$id"
done | sort -k2 >"$out/results.txt"
cat "$out/results.txt"

# Killed and proved rows pass. Survivors that are waived, or listed in the
# failing-tests section of the known issues as mutant_ID, are reported and skipped.
# Every other verdict fails, a row that no longer builds or whose line is gone too,
# because such a row has to leave the table.
waived=$(tail -n +2 "$root/dv/mutants/waivers.tsv" | cut -f1)
known=$(sed -n '/^Failing tests$/{n;:a;n;/^-\{3,\}$/q;p;ba}' "$root/doc/known_issues.rst" |
  grep -oP '^- ``mutant_\K[^`]+' || true)
declare -A count=()
passed=0
failed=0
skipped=0
while read -r verdict id _; do
  case $verdict in
    KILLED | EQUIVALENT)
      passed=$((passed + 1))
      count[$verdict]=$((${count[$verdict]:-0} + 1))
      continue
      ;;
  esac
  if grep -qx "$id" <<<"$waived"; then
    echo "waived: $id"
    skipped=$((skipped + 1))
    count[WAIVED]=$((${count[WAIVED]:-0} + 1))
  elif grep -qx "$id" <<<"$known"; then
    echo "known issue: $id"
    skipped=$((skipped + 1))
    count[KNOWN]=$((${count[KNOWN]:-0} + 1))
  else
    failed=$((failed + 1))
    count[$verdict]=$((${count[$verdict]:-0} + 1))
  fi
done <"$out/results.txt"
rows=$(wc -l <"$out/results.txt")
summary=
others=$(printf '%s\n' "${!count[@]}" | grep -vxE 'KILLED|EQUIVALENT|WAIVED|KNOWN' | sort)
for verdict in KILLED EQUIVALENT WAIVED KNOWN $others; do
  [ -z "${count[$verdict]:-}" ] || summary+=", ${count[$verdict]} ${verdict,,}"
done
echo "verdicts of $rows rows: ${summary#, }"
echo "mutants: $passed passed, $failed failed, $skipped skipped"
[ "$rows" -gt 0 ] && [ $((passed + failed + skipped)) -eq "$rows" ] && [ "$failed" -eq 0 ]
