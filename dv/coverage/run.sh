#!/usr/bin/env bash
# Line, branch and cover-point coverage of every test
#
# Usage: dv/coverage/run.sh [--tests FILE] [--files PREFIX]... [--resume | --report] [PATTERN...]
#   --tests   run and report on the tests listed in FILE only, into a folder of
#             their own, instead of the whole suite
#   --files   also print the files under PREFIX with their own subtotal
#   --resume  keep the benches, results and data of earlier runs and add to them
#   --report  run nothing, and report on the results and data of earlier runs
#   PATTERN   run only the tests whose name contains one of the patterns
# The report always covers the whole suite or the whole list, so it fails while
# any of its tests has no passing result and no data.
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
THRESHOLD=${COVERAGE_THRESHOLD:-90}
# Coverage counting slows the top-level tests, so they get a longer time-out
export SIM_TIMEOUT=${SIM_TIMEOUT:-6000}
resume=0 run=1 list="" files=()
while (($# > 0)); do
  case $1 in
    --tests) list=${2:-}; shift ;;
    --files) files+=(--files "${2:-}"); shift ;;
    --resume) resume=1 ;;
    --report) resume=1 run=0 ;;
    *) break ;;
  esac
  shift
done
out=$BUILD/coverage
[[ -z $list ]] || out=$BUILD/coverage-$(basename "$list" .txt)
report=$out/report
results=$out/results
start=$SECONDS

# Read the test list: a test name, then the reason it is in
names=()
if [[ -n $list ]]; then
  [[ -f $list ]] || { echo "coverage: FAILED, no test list $list"; exit 1; }
  (($# == 0)) || { echo "coverage: a test list takes no name patterns"; exit 2; }
  declare -A seen=()
  number=0
  while read -r name reason || [[ -n $name ]]; do
    number=$((number + 1))
    [[ -z $name || $name == \#* ]] && continue
    [[ -n $reason ]] || { echo "coverage: FAILED, $list:$number gives no reason for $name"; exit 1; }
    [[ -z ${seen[$name]+set} ]] || { echo "coverage: FAILED, $list:$number lists $name twice"; exit 1; }
    seen[$name]=1
    names+=("$name")
  done <"$list"
  ((${#names[@]} > 0)) || { echo "coverage: FAILED, $list names no test"; exit 1; }
  set -- --exact "${names[@]}"
fi

# Start afresh unless asked to resume
((resume)) || rm -rf "$out"
mkdir -p "$report" "$results" "$out/coverage"

if ((run)); then
  # Drop the earlier data of the tests about to run, so none is left stale
  listing=$(dv/run_tests.sh --list "$@") || { echo "$listing"; echo "coverage: FAILED, no test list"; exit 1; }
  mapfile -t selected <<<"$listing"
  for name in "${selected[@]}"; do
    rm -f "$out/coverage/${name//\//_}.dat" "$results/${name//\//_}.result"
  done

  # Build every testbench with coverage and run the selected tests
  echo "coverage: running ${#selected[@]} tests in $out"
  BUILD=$out COVERAGE=1 VERILATOR_REUSE=$resume dv/run_tests.sh --verilator "$@" || true
  cp "$out"/tests-verilator/*.{result,log} "$results"/ 2>/dev/null || true
  echo "coverage: tests took $((SECONDS - start)) s"
fi

# Every test of the suite or of the list must have passed and left its data
data=()
incomplete=0
if [[ -n $list ]]; then
  listing=$(dv/run_tests.sh --list --exact "${names[@]}") \
    || { echo "$listing"; echo "coverage: FAILED, no test list"; exit 1; }
else
  listing=$(dv/run_tests.sh --list) || { echo "$listing"; echo "coverage: FAILED, no test list"; exit 1; }
fi
mapfile -t suite <<<"$listing"
for name in "${suite[@]}"; do
  safe=${name//\//_} verdict="" reason=""
  [[ ! -f $results/$safe.result ]] || IFS=$'\t' read -r verdict _ reason <"$results/$safe.result"
  if [[ -z $verdict ]]; then
    echo "coverage: $name did not run"
    incomplete=1
  elif [[ $verdict != PASS && $verdict != KNOWN-FAIL ]]; then
    echo "coverage: $name $verdict${reason:+: $reason}"
    incomplete=1
  fi
  if [[ -f $out/coverage/$safe.dat ]]; then
    data+=("$out/coverage/$safe.dat")
  elif [[ -n $verdict ]]; then
    echo "coverage: $name wrote no coverage data"
    incomplete=1
  fi
done
if [[ ${#data[@]} -eq 0 ]]; then
  echo "coverage: no coverage data found"
  exit 1
fi

# Name the longest tests, which set the run time
echo "coverage: longest tests"
for name in "${suite[@]}"; do
  safe=${name//\//_}
  [[ ! -f $results/$safe.result ]] || printf '%s %s\n' "$(cut -f2 "$results/$safe.result")" "$name"
done | sort -k1,1nr | head -5 | awk '{ printf "  %6d s  %s\n", $1, $2 }'

# Merge the runs and annotate the sources
echo "coverage: merging ${#data[@]} of ${#suite[@]} runs"
verilator_coverage --write "$report/merged.dat" "${data[@]}" >"$report/merge.log" 2>&1 \
  || { cat "$report/merge.log"; exit 1; }
verilator_coverage --write-info "$report/merged.info" "$report/merged.dat" >>"$report/merge.log" 2>&1 \
  || { cat "$report/merge.log"; exit 1; }
verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/merged.dat" \
  >>"$report/merge.log" 2>&1 || { cat "$report/merge.log"; exit 1; }

# Report the RTL against the threshold
report_status=0
python3 dv/coverage/report.py "$report/merged.dat" \
  --exclusions dv/coverage/exclusions.txt \
  --threshold "$THRESHOLD" \
  --missed "$report/missed.txt" \
  --covers "$report/covers.txt" \
  --config dv/coverage/testbench.vlt \
  "${files[@]}" | tee "$report/summary.txt" || report_status=$?

echo "coverage: annotated sources in $report/annotated"
echo "coverage: finished in $((SECONDS - start)) s"
if ((incomplete)); then
  echo "coverage: FAILED, not every test ran, passed and left its data"
  exit 1
fi
if ((report_status)); then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: passed"
