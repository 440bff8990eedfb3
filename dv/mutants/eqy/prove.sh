#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the real RTL
#
# Usage: dv/mutants/eqy/prove.sh ID
# Plants the mutant in a copy of rtl/ and runs dv/mutants/eqy/ID.eqy on the
# real copy (gold) and the planted one (gate), under $BUILD/mutants-eqy/ID/.
set -euo pipefail

cd "$(dirname "$0")/../../.."
root=$PWD
id=${1:?usage: prove.sh ID}
BUILD=${BUILD:-build}
[[ $BUILD == /* ]] || BUILD=$root/$BUILD
work=$BUILD/mutants-eqy/$id
config=dv/mutants/eqy/$id.eqy

[[ -f $config ]] || { echo "prove: no $config"; exit 1; }
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv) || { echo "prove: $id is not in the table"; exit 1; }
IFS=$'\t' read -r _ file line _ _ _ old new _ <<<"$row"

# Copy the RTL twice and plant the mutant in the gate copy
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
OLD=$old NEW=$new perl -i -pe '
  BEGIN { $found = 0 }
  if (!$found && /^(\s*)\Q$ENV{OLD}\E\s*$/) { $_ = "$1$ENV{NEW}\n"; $found = 1 }
  END { exit($found ? 0 : 3) }' "$work/gate/$file" \
  || { echo "prove: $file holds the old text of $id no more"; exit 1; }
echo "prove: $id planted in $file"

cp "$config" "$work/$id.eqy"
cd "$work"
if eqy -f "$id.eqy" >eqy.log 2>&1 && grep -q 'Successfully proved designs equivalent' eqy.log; then
  echo "prove: $id is equivalent to the real RTL"
else
  tail -20 eqy.log
  echo "prove: $id FAILED, see $work/eqy.log"
  exit 1
fi
