#!/usr/bin/env bash
# Proves a surviving mutant equal to the original module with eqy.
# Usage: prove_equivalent.sh ID TOP RTL_FILE...   (files in dependency order, mutated file among them)
# Modules named in BLACKBOX stay black boxes on both sides (the RAM wrappers, which no mutant touches).
# Nets named in NOMATCH are kept inside partitions, so a cone that the mutant changes is compared whole.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
top=$2
shift 2
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no mutant $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
work=$root/build/eqy/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
names=()
for source in "$@"; do
  cp "$root/$source" "$work/gold/"
  cp "$root/$source" "$work/gate/"
  names+=("$(basename "$source")")
done
python3 "$root/dv/mutants/apply_mutant.py" "$work/gate/$(basename "$file")" "$line" "$old" "$new"
{
  for side in gold gate; do
    echo "[$side]"
    boxes=""
    for module in ${BLACKBOX:-}; do boxes+=" --blackboxed-module $module"; done
    echo "read_slang -DSYNTHESIS ${names[*]/#/$side/} --top $top$boxes"
    echo "prep -top $top"
    echo "memory_map"
    echo
  done
  if [ -n "${NOMATCH:-}" ]; then
    echo "[match $top]"
    for net in $NOMATCH; do
      echo "gold-nomatch $net"
      echo "gate-nomatch $net"
    done
    echo
  fi
  # The solver built into Yosys settles most partitions quickly; sby takes the rest
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 2"
  echo "engine smtbmc bitwuzla"
} >"$work/$id.eqy"
cd "$work"
eqy -j "${EQY_JOBS:-2}" -f "$id.eqy" >eqy.log 2>&1 && status=PASS || status=FAIL
tail -1 eqy.log
echo "$id $status"
[ "$status" = PASS ]
