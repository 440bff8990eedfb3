#!/usr/bin/env bash
# Run every mutant of the mutant table against its test
#
# Usage: dv/mutants/run.sh [ID...]
# Each mutant is planted in its own copy of rtl/ and dv/ under
# $BUILD/mutants/ID/, checked to build, and run through dv/run_tests.sh with
# the simulator named by SIM_RUN. See dv/mutants/README.rst.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD

BUILD=${BUILD:-build}
[[ $BUILD == /* ]] || BUILD=$root/$BUILD
JOBS=${JOBS:-$(nproc)}
out=$BUILD/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
pending=dv/mutants/pending.txt
known_failures=dv/tests/known_failures.txt
max_waivers=2

if [[ -z ${SIM_RUN:-} ]]; then
  echo "mutants: SIM_RUN is not set; run through make mutants" >&2
  exit 2
fi
command -v slang >/dev/null || { echo "mutants: slang is not on PATH" >&2; exit 2; }

# Read a list of ids or units with a reason each
read_reasons() {
  local -n into=$1
  local name reason
  [[ -f $2 ]] || return 0
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z $reason ]]; then
      echo "mutants: $2 gives no reason for $name" >&2
      exit 2
    fi
    into[$name]=$reason
  done <"$2"
}
declare -A waived=() pending_units=() known=()
read_reasons waived "$waivers"
read_reasons pending_units "$pending"
read_reasons known "$known_failures"
if ((${#waived[@]} > max_waivers)); then
  echo "mutants: ${#waived[@]} waivers in $waivers, at most $max_waivers allowed" >&2
  exit 2
fi

# Load the table
declare -A row_file=() row_line=() row_unit=() row_class=() row_op=() row_old=() row_new=() row_test=()
ids=()
while IFS=$'\t' read -r id file line unit class op old new test; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  if [[ $# -gt 0 && " $* " != *" $id "* ]]; then
    continue
  fi
  row_file[$id]=$file row_line[$id]=$line row_unit[$id]=$unit row_class[$id]=$class
  row_op[$id]=$op row_old[$id]=$old row_new[$id]=$new row_test[$id]=$test
  ids+=("$id")
done <"$table"

run_ids=()
for id in "${ids[@]}"; do
  if [[ -n ${pending_units[${row_unit[$id]}]+set} ]]; then
    echo "mutants: $id pending, unit ${row_unit[$id]} not yet in CI (${pending_units[${row_unit[$id]}]})"
  else
    run_ids+=("$id")
  fi
done
if [[ ${#run_ids[@]} -eq 0 ]]; then
  echo "mutants: no mutant to run"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

# Copy the design and its tests into a fresh folder
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$1/"
}

# Print the file lists that build the testbenches of a test pattern
bench_lists() {
  local pattern=$1 name
  case $pattern in
    unit/*)
      name=${pattern#unit/}
      echo "dv/unit/${name%%:*}/tb.f"
      ;;
    top/*)
      name=${pattern#top/}
      echo "dv/tb/tb.f"
      if grep -vE '^\s*(#|$)' "dv/tests/cases/$name.test" 2>/dev/null | head -1 | grep -q 'build=reduced'; then
        echo "rtl/hsl_reduced.f"
      else
        echo "rtl/hsl_default.f"
      fi
      ;;
  esac
}

# Compile the testbenches of a test in a copy and list the errors found.
# Testbench code is not held to the RTL lint rules, so only errors that the
# real RTL does not show count against a mutant.
build_errors() {
  local folder=$1 log=$2 list
  shift 2
  : >"$log"
  for pattern in "$@"; do
    for list in $(bench_lists "$pattern"); do
      (
        cd "$folder"
        [[ -f $list ]] || { echo "$list:0:0: error: missing file list"; exit 0; }
        # Expand environment references and leave out the C models
        perl -pe 's/\$\{(\w+)\}/exists $ENV{$1} ? $ENV{$1} : die "$1 is not set\n"/ge' "$list" \
          | grep -v '\.c$' >"$list.slang"
        slang -q -f "$list.slang" --top tb || true
      ) >>"$log" 2>&1
    done
  done
  grep -E '^[^ ]+:[0-9]+:[0-9]+: error:' "$log" | sort -u || true
}

# Run the tests of a pattern list in a copy and print the failing results
run_in_copy() {
  local folder=$1 log=$2 timeout=$3
  shift 3
  (
    cd "$folder"
    BUILD=$folder/build JOBS=1 SIM_TIMEOUT=$timeout dv/run_tests.sh "$@"
  ) >"$log" 2>&1 || true
}

# Check that every named test passes on the real RTL, and time it
echo "mutants: baseline of the named tests"
mapfile -t patterns < <(for id in "${run_ids[@]}"; do echo "${row_test[$id]}" | tr ' ' '\n'; done | sort -u)
make_copy "$out/baseline"
declare -A baseline_ok=() baseline_time=()
build_errors "$out/baseline" "$out/baseline.build.log" "${patterns[@]}" >"$out/baseline.errors"
echo "mutants: $(wc -l <"$out/baseline.errors") compile errors on the real RTL, not counted against mutants"
(
  cd "$out/baseline"
  BUILD=$out/baseline/build JOBS=$JOBS SIM_TIMEOUT=${BASELINE_TIMEOUT:-300} \
    dv/run_tests.sh "${patterns[@]}"
) >"$out/baseline.log" 2>&1 || true
for pattern in "${patterns[@]}"; do
  ok=1 longest=0 found=0
  while read -r verdict name seconds; do
    [[ $name == "$pattern"* ]] || continue
    found=1
    [[ $verdict == PASS ]] || ok=0
    seconds=${seconds#(}
    ((seconds > longest)) && longest=$seconds
  done < <(grep -E '^(PASS|FAIL|KNOWN-PASS|KNOWN-FAIL) ' "$out/baseline.log" | awk '{print $1, $2, $3}')
  ((found)) || ok=0
  baseline_ok[$pattern]=$ok
  baseline_time[$pattern]=$longest
  if ((ok)); then
    echo "mutants: baseline $pattern passes (longest run ${longest} s)"
  else
    echo "mutants: baseline $pattern FAILS, see $out/baseline.log"
  fi
done

# Plant one mutant, build it and run its test
run_mutant() {
  # A mutant that hangs its test must reach the testbench's own cycle watchdog,
  # which can take minutes of wall time on a loaded machine
  local id=$1 folder=$out/$1 start=$SECONDS verdict detail="" timeout=600 pattern
  local file=${row_file[$id]} line=${row_line[$id]}
  read -r -a tests <<<"${row_test[$id]}"

  for pattern in "${tests[@]}"; do
    if [[ ${baseline_ok[$pattern]} -ne 1 ]]; then
      verdict="no baseline" detail="$pattern fails on the real RTL"
    fi
    ((timeout < 5 * ${baseline_time[$pattern]})) && timeout=$((5 * ${baseline_time[$pattern]}))
  done

  if [[ -z ${verdict:-} ]]; then
    make_copy "$folder"
    # Replace the old text, keeping its indentation. Where edits above it have
    # moved the line, the nearest line with exactly the old text is taken.
    local planted
    planted=$(OLD=${row_old[$id]} NEW=${row_new[$id]} LINE=$line perl -e '
        my $path = shift;
        open my $in, "<", $path or exit 3;
        my @lines = <$in>;
        close $in;
        my @matches = grep { $lines[$_] =~ /^\s*\Q$ENV{OLD}\E\s*$/ } 0 .. $#lines;
        exit 3 unless @matches;
        my ($at) = sort { abs($a + 1 - $ENV{LINE}) <=> abs($b + 1 - $ENV{LINE}) } @matches;
        my ($indent) = $lines[$at] =~ /^(\s*)/;
        $lines[$at] = "$indent$ENV{NEW}\n";
        open my $out, ">", $path or exit 3;
        print $out @lines;
        printf "%d\n", $at + 1;' "$folder/$file") || planted=""
    if [[ -n $planted ]]; then
      [[ $planted -eq $line ]] || detail="at line $planted, "
      build_errors "$folder" "$folder.build.log" "${tests[@]}" >"$folder.errors"
      if [[ -n $(comm -13 "$out/baseline.errors" "$folder.errors") ]]; then
        verdict="no build" detail+="see $folder.build.log"
      else
        run_in_copy "$folder" "$folder.log" "$timeout" "${tests[@]}"
        local failed timed_out
        failed=$(grep -E '^(FAIL|KNOWN-FAIL) ' "$folder.log" | grep -v ': timed out' \
          | awk '{print $2}' | head -3 | tr '\n' ' ' || true)
        timed_out=$(grep -E '^(FAIL|KNOWN-FAIL) .*: timed out' "$folder.log" \
          | awk '{print $2}' | head -3 | tr '\n' ' ' || true)
        if [[ -n $failed ]]; then
          verdict=killed detail+="by ${failed% }"
        elif [[ -n $timed_out ]]; then
          verdict=timeout detail+="${timed_out% } ran past $timeout s"
        elif grep -qE '^[0-9]+ passed, 0 failed$' "$folder.log"; then
          verdict=survived detail+="${tests[*]} passed"
        else
          verdict="no run" detail+="see $folder.log"
        fi
      fi
    else
      verdict="line gone" detail="$file holds the table's old text no more"
    fi
  fi

  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" >"$out/$id.verdict"
  printf 'mutant %s %-8s %-10s %s (%d s)\n' "$id" "${row_unit[$id]}" "$verdict" "$detail" \
    $((SECONDS - start))
}

# Run a function over a list of words, at most JOBS at a time
pool() {
  local function=$1 word
  shift
  for word in "$@"; do
    while (($(jobs -rp | wc -l) >= JOBS)); do
      wait -n || true
    done
    "$function" "$word" &
  done
  wait
}

echo "mutants: ${#run_ids[@]} mutants, $JOBS at a time"
pool run_mutant "${run_ids[@]}"

# Summarize
killed=0 survived=0 other=0 failing=()
echo
printf '%-4s %-8s %-8s %-15s %-10s %s\n' id unit class operator verdict detail
for id in "${run_ids[@]}"; do
  verdict="no run" detail="no verdict written"
  [[ -f $out/$id.verdict ]] && IFS=$'\t' read -r _ verdict detail <"$out/$id.verdict"
  note=""
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [[ -n ${waived[$id]+set} ]]; then
        note=" (waived: ${waived[$id]})"
      elif [[ -n ${known[mutants/$id]+set} ]]; then
        note=" (known survivor: ${known[mutants/$id]})"
      else
        failing+=("$id")
      fi
      ;;
    *)
      other=$((other + 1))
      failing+=("$id")
      ;;
  esac
  printf '%-4s %-8s %-8s %-15s %-10s %s%s\n' "$id" "${row_unit[$id]}" "${row_class[$id]}" \
    "${row_op[$id]}" "$verdict" "$detail" "$note"
done
for id in "${!waived[@]}"; do
  if [[ -z ${row_file[$id]+set} ]]; then
    [[ $# -gt 0 ]] || { echo "mutants: waiver $id names no row of the table"; failing+=("$id"); }
  elif [[ $(cut -f2 "$out/$id.verdict" 2>/dev/null) == killed ]]; then
    echo "mutants: $id is killed but waived; take it off $waivers"
    failing+=("$id")
  fi
done

echo "$killed killed, $survived survived, $other not decided, $((${#ids[@]} - ${#run_ids[@]})) pending"
if [[ ${#failing[@]} -gt 0 ]]; then
  echo "mutants: FAILED on ${failing[*]}"
  exit 1
fi
echo "mutants: passed"
