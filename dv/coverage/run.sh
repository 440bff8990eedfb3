#!/usr/bin/env bash
# Line, branch and cover-point coverage of every test
#
# Usage: dv/coverage/run.sh [PATTERN...]
#   PATTERN  run only the tests whose name contains one of the patterns; the
#            figures then describe that subset and are not a sign-off
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
THRESHOLD=${COVERAGE_THRESHOLD:-90}
# Coverage counting slows the top-level tests, so they get the time-out of a loaded CI machine
export SIM_TIMEOUT=${SIM_TIMEOUT:-1500}
out=$BUILD/coverage
report=$out/report
start=$SECONDS

# Build every testbench once with coverage and run every test
rm -rf "$out"
mkdir -p "$report"
echo "coverage: building and running the tests in $out"
test_status=0
BUILD=$out COVERAGE=1 dv/run_tests.sh --verilator "$@" || test_status=$?
echo "coverage: tests took $((SECONDS - start)) s"

# Check that every passing test left its data
data=()
missing=0
for result in "$out"/tests-verilator/*.result; do
  [[ -f $result ]] || continue
  safe=$(basename "$result" .result)
  if [[ -f $out/coverage/$safe.dat ]]; then
    data+=("$out/coverage/$safe.dat")
  elif [[ $(cut -f1 "$result") == PASS ]]; then
    echo "coverage: ${safe} passed but wrote no coverage data"
    missing=1
  fi
done
if [[ ${#data[@]} -eq 0 ]]; then
  echo "coverage: no coverage data found"
  exit 1
fi

# Merge the runs and annotate the sources
echo "coverage: merging ${#data[@]} runs"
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
  --covers "$report/covers.txt" | tee "$report/summary.txt" || report_status=$?

echo "coverage: annotated sources in $report/annotated"
echo "coverage: finished in $((SECONDS - start)) s"
if [[ $test_status -ne 0 ]]; then
  echo "coverage: FAILED, a test did not build or pass"
  exit 1
fi
if [[ $missing -ne 0 || $report_status -ne 0 ]]; then
  echo "coverage: FAILED"
  exit 1
fi
if [[ $# -gt 0 ]]; then
  echo "coverage: only a subset of the tests ran"
  exit 1
fi
echo "coverage: passed"
