#!/usr/bin/env bash
# Draw mutant lines into the mutant table
#
# Usage: dv/mutants/draw.sh [TARGET [FILES]]
# Adds rows to dv/mutants/mutants.tsv until it holds TARGET rows (30), half
# control and half data, spread over the RTL folders. FILES, an extended
# regular expression, limits the draw to the RTL files it matches, so that a
# new unit's share can be drawn from that unit alone. Rows already in the table
# or in dropped.tsv are never drawn again, and existing rows are never changed.
set -euo pipefail

cd "$(dirname "$0")/../.."

target=${1:-30}
files_pattern=${2:-.}
seed=20261220
table=dv/mutants/mutants.tsv
dropped=dv/mutants/dropped.tsv
map=dv/mutants/tests.map

# Start the table with its header
if [[ ! -f $table ]]; then
  echo "draw: starting $table"
  {
    echo "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh"
    echo "# plants in a copy of the RTL, never in the RTL itself, to show that the"
    echo "# named test catches it. Rows are only added (dv/mutants/draw.sh)."
    printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n'
  } >"$table"
fi

# List candidates, shuffled once by the fixed seed
mapfile -t files < <(find rtl -name '*.sv' ! -name '*_pkg.sv' | grep -E "$files_pattern" | sort)
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
perl dv/mutants/candidates.pl "${files[@]}" \
  | shuf --random-source=<(yes "$seed") >"$candidates"
echo "draw: $(wc -l <"$candidates") candidate lines in ${#files[@]} files"

# Pick rows by class and unit quotas, then append them
awk -F'\t' -v OFS='\t' -v target="$target" -v map="$map" -v table="$table" -v dropped="$dropped" '
  function test_for(file,    i) {
    for (i = 1; i <= map_count; i++) {
      if (file ~ map_regex[i]) return map_test[i]
    }
    return ""
  }
  function take(row,    f, id) {
    split(row, f, "\t")
    next_id++
    id = sprintf("M%02d", next_id)
    print id, f[1], f[2], f[3], f[4], f[5], f[6], f[7], test_for(f[1]) >> table
    printf "draw: %s %s:%s (%s, %s, %s)\n", id, f[1], f[2], f[3], f[4], f[5]
    seen[f[1] SUBSEP f[6]] = 1
    class_count[f[4]]++
    unit_count[f[3]]++
    rows++
  }
  BEGIN {
    # Read the test map as shell patterns
    while ((getline line < map) > 0) {
      if (line ~ /^#/ || line == "") continue
      split(line, m, "\t")
      pattern = m[1]
      gsub(/\./, "\\.", pattern)
      gsub(/\*/, "[^/]*", pattern)
      map_count++
      map_regex[map_count] = "^" pattern "$"
      map_test[map_count] = m[2]
    }

    # Count existing rows and the lines already used
    while ((getline line < table) > 0) {
      if (line ~ /^#/ || line ~ /^id\t/) continue
      split(line, f, "\t")
      seen[f[2] SUBSEP f[7]] = 1
      class_count[f[5]]++
      unit_count[f[4]]++
      number = substr(f[1], 2) + 0
      if (number > next_id) next_id = number
      rows++
    }
    while ((getline line < dropped) > 0) {
      if (line ~ /^#/ || line ~ /^id\t/) continue
      split(line, f, "\t")
      seen[f[2] SUBSEP f[7]] = 1
      number = substr(f[1], 2) + 0
      if (number > next_id) next_id = number
    }
  }
  { pool[NR] = $0; units[$3] = 1 }
  END {
    unit_total = 0
    for (u in units) unit_total++
    class_limit["control"] = int((target + 1) / 2)
    class_limit["data"] = target - class_limit["control"]
    unit_limit = int((target + unit_total - 1) / unit_total)

    # First pass keeps each folder to its share, the second fills up
    for (pass = 1; pass <= 2 && rows < target; pass++) {
      for (i = 1; i <= NR && rows < target; i++) {
        split(pool[i], f, "\t")
        if ((f[1] SUBSEP f[6]) in seen) continue
        if (class_count[f[4]] >= class_limit[f[4]]) continue
        if (pass == 1 && unit_count[f[3]] >= unit_limit) continue
        take(pool[i])
      }
    }
    printf "draw: %d rows in %s\n", rows, table
  }
' "$candidates"
