#!/usr/bin/env bash
# Proves a mutant of the table equal to the original module with eqy.
# Usage: prove_equivalent.sh ID [WORK_DIR]
# The module, its files and the partition settings come from the row of equivalence.tsv.
# Exits 0 only when eqy proves every partition; a failed, unknown or timed-out proof exits 1.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=${1:?usage: prove_equivalent.sh ID [WORK_DIR]}
work=${2:-$root/build/eqy/$id}
limit=${EQY_TIMEOUT:-900}

fail() {
  echo "$id FAIL ($1)"
  exit 1
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || fail "no mutant $id in mutants.tsv"
IFS=$'\t' read -r _ _ file line _ old new test <<<"$row"

settings=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/equivalence.tsv")
[ -n "$settings" ] || fail "no row for $id in equivalence.tsv"
IFS=$'\t' read -r _ top sources boxes uncut joined solver <<<"$settings"
[ "$boxes" = - ] && boxes=
[ "$uncut" = - ] && uncut=
[ "$joined" = - ] && joined=
[ "$solver" = - ] && solver=
case $test in
  eqy:*) [ "${test#eqy:}" = "$top" ] || fail "mutants.tsv names ${test#eqy:}, equivalence.tsv $top" ;;
esac

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
names=()
for source in $sources; do
  cp "$root/$source" "$work/gold/"
  cp "$root/$source" "$work/gate/"
  names+=("$(basename "$source")")
done
[[ " ${names[*]} " == *" $(basename "$file") "* ]] || fail "$file is not among the proof's files"
python3 "$root/dv/mutants/apply_mutant.py" "$work/gate/$(basename "$file")" "$line" "$old" "$new" ||
  fail "line $line of $file not found"
cmp -s "$work/gold/$(basename "$file")" "$work/gate/$(basename "$file")" && fail "mutant changes nothing"

{
  for side in gold gate; do
    echo "[$side]"
    # Black boxes need the hierarchy, and their elaborated names carry the instance
    options=""
    [ -n "$boxes" ] && options=" --keep-hierarchy"
    echo "read_slang -DSYNTHESIS ${names[*]/#/$side/} --top $top$options"
    for module in $boxes; do
      echo "select -assert-min 1 $module $module\$*"
      echo "blackbox $module $module\$*"
    done
    echo "prep -top $top"
    echo "memory_map"
    echo
  done

  # A net that eqy would match on both sides becomes a cut point. The nets listed
  # here stay inside their partitions, so a cone that needs them is compared whole.
  if [ -n "$uncut" ]; then
    echo "[match $top]"
    for net in $uncut; do
      echo "gold-nomatch $net"
      echo "gate-nomatch $net"
    done
    echo
  fi

  # Wide registers are one partition each instead of one per few bits, which keeps
  # the partition step from writing thousands of small problems
  if [ -n "$joined" ]; then
    echo "[collect *]"
    for net in $joined; do echo "join $net"; done
    echo
  fi

  # The solver built into Yosys settles most partitions quickly. Its undef model of
  # the widest registers runs to millions of variables, so those go to sby.
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
  echo "timeout 120"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 2"
  echo "engine smtbmc bitwuzla"
  for net in $solver; do echo "pin $top.$net"; done
} >"$work/$id.eqy"

cd "$work" || fail "no work folder"
timeout "$limit" eqy -j "${EQY_JOBS:-2}" -f "$id.eqy" >eqy.log 2>&1
rc=$?
[ $rc -eq 124 ] && fail "time limit of $limit s, see $work/eqy.log"
[ $rc -eq 0 ] && [ -e "$id/PASS" ] || fail "eqy exit $rc, see $work/eqy.log"
grep -m1 -o 'Successfully proved equivalence of [0-9]* partitions\|summary: Elapsed clock time.*' eqy.log | tail -1
echo "$id PASS"
