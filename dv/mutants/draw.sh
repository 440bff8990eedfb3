#!/usr/bin/env bash
# Mutant table draw
# Usage: dv/mutants/draw.sh [TARGET [FILES]]
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
if [[ ! -f $table ]]; then
  echo "draw: starting $table"
  printf '%s\n' "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh" \
    "# plants in a copy of the RTL, never in the RTL itself, to show that the" \
    "# named test catches it. Rows are only added (dv/mutants/draw.sh)." >"$table"
  printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n' >>"$table"
fi

# Shuffle every candidate line once with a fixed random source
mapfile -t files < <(find rtl -name '*.sv' ! -name '*_pkg.sv' | grep -E "${2:-.}" | sort)
((${#files[@]} > 0)) || { echo "draw: no RTL file matches ${2:-.}"; exit 1; }
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
perl dv/mutants/candidates.pl "${files[@]}" | shuf --random-source=<(yes 20261220) >"$candidates"
echo "draw: $(wc -l <"$candidates") candidate lines in ${#files[@]} files"

# Take lines in that order up to the target, half control and half data. The
# first pass keeps each RTL folder to an equal share and the second fills up.
# Lines already in the table or dropped from it are never taken again. Nothing
# is written while a drawn file has no test in the map.
awk -F'\t' -v OFS='\t' -v target="${1:-30}" -v table="$table" '
  FILENAME ~ /tests\.map$/ {
    if (/^#/ || /^[ \t]*$/) next
    if (NF != 2 || $2 == "") {
      printf "draw: line %d of %s is not a file pattern and tests split by a tab\n", FNR, FILENAME
      bad = 1
      next
    }
    gsub(/\./, "\\.", $1)
    gsub(/\*/, "[^/]*", $1)
    maps++
    map_regex[maps] = "^" $1 "$"
    map_test[maps] = $2
    next
  }
  FILENAME ~ /(mutants|dropped)\.tsv$/ {
    if ($1 !~ /^M[0-9]+$/) next
    seen[$2, $7] = 1
    if (substr($1, 2) + 0 > last) last = substr($1, 2) + 0
    if (FILENAME == table) { per_class[$5]++; per_unit[$4]++; rows++ }
    next
  }
  { pool[++count] = $0; units[$3] = 1 }
  END {
    if (bad) exit 1
    for (unit in units) unit_count++
    limit["control"] = int((target + 1) / 2)
    limit["data"] = target - limit["control"]
    share = int((target + unit_count - 1) / unit_count)
    for (pass = 1; pass <= 2; pass++) {
      for (i = 1; i <= count && rows < target; i++) {
        split(pool[i], f, "\t")
        if ((f[1], f[6]) in seen || per_class[f[4]] >= limit[f[4]]) continue
        if (pass == 1 && per_unit[f[3]] >= share) continue
        test = ""
        for (m = maps; m >= 1; m--) if (f[1] ~ map_regex[m]) test = map_test[m]
        id = sprintf("M%02d", ++last)
        if (test == "") {
          printf "draw: %s has no test in the map\n", f[1]
          unmapped++
        }
        row[++drawn] = id OFS f[1] OFS f[2] OFS f[3] OFS f[4] OFS f[5] OFS f[6] OFS f[7] OFS test
        printf "draw: %s %s:%s (%s, %s, %s)\n", id, f[1], f[2], f[3], f[4], f[5]
        seen[f[1], f[6]] = 1
        per_class[f[4]]++
        per_unit[f[3]]++
        rows++
      }
    }
    if (unmapped) {
      printf "draw: FAILED, %d drawn rows have no test, and none was written\n", unmapped
      exit 1
    }
    for (i = 1; i <= drawn; i++) print row[i] >> table
    printf "draw: %d rows in %s\n", rows, table
  }
' dv/mutants/tests.map "$table" $(ls dv/mutants/dropped.tsv 2>/dev/null) "$candidates"
