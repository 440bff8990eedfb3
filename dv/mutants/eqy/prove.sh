#!/usr/bin/env bash
# Prove surviving mutants equivalent to the real RTL
#
# Usage: dv/mutants/eqy/prove.sh [ID...]
# Without an id, proves every mutant of dv/mutants/proved.txt. For each, plants
# the mutant in a copy of rtl/ and runs dv/mutants/eqy/ID.eqy on the real copy
# (gold) and the planted one (gate), under $BUILD/mutants-eqy/ID/. A mutant
# with dv/mutants/eqy/ID.sby instead is proved by SymbiYosys, with the planted
# module renamed NAME_gate so that a harness can hold both.
set -euo pipefail

cd "$(dirname "$0")/../../.."
root=$PWD
BUILD=${BUILD:-build}
[[ $BUILD == /* ]] || BUILD=$root/$BUILD
jobs=${JOBS:-$(nproc)}

ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk '/^M[0-9]+[ \t]/ { print $1 }' dv/mutants/proved.txt)
fi
((${#ids[@]} > 0)) || { echo "prove: no mutant to prove"; exit 1; }

prove() {
  local id=$1 work=$BUILD/mutants-eqy/$1 config=dv/mutants/eqy/$1.eqy row file old new start=$SECONDS
  [[ -f $config ]] || config=dv/mutants/eqy/$1.sby
  [[ -f $config ]] || { echo "prove: no dv/mutants/eqy/$1.eqy or .sby"; return 1; }
  row=$(grep -P "^$id\t" dv/mutants/mutants.tsv) || { echo "prove: $id is not in the table"; return 1; }
  IFS=$'\t' read -r _ file _ _ _ _ old new _ <<<"$row"

  # Copy the RTL twice and plant the mutant in the gate copy
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold/"
  cp -r rtl "$work/gate/"
  OLD=$old NEW=$new perl -i -pe '
    BEGIN { $found = 0 }
    if (!$found && /^(\s*)\Q$ENV{OLD}\E\s*$/) { $_ = "$1$ENV{NEW}\n"; $found = 1 }
    END { exit($found ? 0 : 3) }' "$work/gate/$file" \
    || { echo "prove: $file holds the old text of $id no more"; return 1; }
  echo "prove: $id planted in $file"

  if [[ $config == *.sby ]]; then
    prove_sby "$id" "$work" "$config" "$file" "$start"
    return
  fi

  # A black box takes the port widths of one of its instances, so a wider
  # connection to another instance would drop bits from the comparison
  cp "$config" "$work/$id.eqy"
  if (cd "$work" && eqy -j "$jobs" -f "$id.eqy" >eqy.log 2>&1) &&
     grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
    if ! perl -ne '$narrow = 1 if /Resizing cell port .* from (\d+) bits to (\d+) bits/ && $1 > $2;
        END { exit($narrow ? 1 : 0) }' "$work/eqy.log"; then
      echo "prove: $id FAILED, a black box port is narrower than its connection, see $work/eqy.log"
      return 1
    fi
    echo "prove: $id is equivalent to the real RTL ($((SECONDS - start)) s)"
  else
    tail -20 "$work/eqy.log"
    echo "prove: $id FAILED, see $work/eqy.log"
    return 1
  fi
}

# Run a SymbiYosys proof on the pair, with the harness and checkers read from dv/
prove_sby() {
  local id=$1 work=$2 config=$3 file=$4 start=$5 module
  module=$(basename "$file" .sv)
  perl -i -pe "s/^module \Q$module\E\b/module ${module}_gate/" "$work/gate/$file"
  grep -q "^module ${module}_gate\b" "$work/gate/$file" \
    || { echo "prove: no module $module in $file"; return 1; }
  ln -s "$root/dv" "$work/dv"
  cp "$config" "$work/$id.sby"
  echo "prove: $id runs $(basename "$config")"
  if (cd "$work" && sby -f "$id.sby" >sby.log 2>&1) && grep -q '^PASS' "$work/$id/status"; then
    echo "prove: $id is equivalent to the real RTL ($((SECONDS - start)) s)"
  else
    grep -E 'summary|ERROR' "$work/sby.log" | tail -20
    echo "prove: $id FAILED, see $work/sby.log"
    return 1
  fi
}

failed=()
for id in "${ids[@]}"; do
  prove "$id" || failed+=("$id")
done
((${#failed[@]} == 0)) || { echo "prove: FAILED on ${failed[*]}"; exit 1; }
echo "prove: ${#ids[@]} proved"
