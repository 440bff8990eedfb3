#!/usr/bin/env bash
# Unit and top-level test runner
#
# Usage: dv/run_tests.sh [--verilator] [PATTERN...]
#   --verilator  build and run every testbench in Verilator instead of the
#                simulator named by SIM_RUN; COVERAGE=1 adds line and branch
#                coverage, written to $BUILD/coverage/
#   PATTERN      run only the tests whose name contains one of the patterns
#   RANDOM_INIT=0 starts the design of the top-level tests from X in the
#                simulator instead of from random values drawn from the seed
#
# Unit tests are the folders dv/unit/NAME/ that hold a tb.f. Top-level tests
# are the files dv/tests/cases/NAME.test. See dv/tests/README.rst.
set -euo pipefail

cd "$(dirname "$0")/.."

BUILD=${BUILD:-build}
JOBS=${JOBS:-$(nproc)}
COVERAGE=${COVERAGE:-0}
RANDOM_INIT=${RANDOM_INIT:-1}
TOP_TB_LIST=dv/tb/tb.f
KNOWN_FAILURES=dv/tests/known_failures.txt

use_verilator=0
patterns=()
for arg in "$@"; do
  case $arg in
    --verilator) use_verilator=1 ;;
    -*) echo "run_tests: unknown option $arg" >&2; exit 2 ;;
    *) patterns+=("$arg") ;;
  esac
done

if [[ $use_verilator -eq 0 && -z "${SIM_RUN:-}" ]]; then
  echo "run_tests: SIM_RUN is not set; run through make test" >&2
  exit 2
fi

out_dir=$BUILD/tests
if [[ $use_verilator -eq 1 ]]; then
  out_dir=$BUILD/tests-verilator
fi
rm -rf "$out_dir"
mkdir -p "$out_dir"

# Print a file list with ${VARIABLE} references replaced from the environment
expand_list() {
  perl -pe 's/\$\{(\w+)\}/exists $ENV{$1} ? $ENV{$1} : die "run_tests: $1 is not set\n"/ge' "$1"
}

# Return the seeds of a unit test folder, one a line
unit_seeds() {
  if [[ -f "$1/seeds" ]]; then
    grep -vE '^\s*(#|$)' "$1/seeds" | awk '{print $1}'
  else
    echo 1
  fi
}

selected() {
  [[ ${#patterns[@]} -eq 0 ]] && return 0
  local pattern
  for pattern in "${patterns[@]}"; do
    [[ $1 == *"$pattern"* ]] && return 0
  done
  return 1
}

# Collect tests: name, testbench key, seed, extra arguments
names=()
declare -A bench_list bench_c bench_scope test_bench test_seed test_args

for dir in dv/unit/*/; do
  dir=${dir%/}
  [[ -f $dir/tb.f ]] || continue
  unit=$(basename "$dir")
  bench="unit_$unit"
  bench_list[$bench]=$dir/tb.f
  bench_scope[$bench]=""
  bench_c[$bench]=$(find "$dir" -maxdepth 1 -name '*.c' | sort | tr '\n' ' ')
  for seed in $(unit_seeds "$dir"); do
    name="unit/$unit:$seed"
    selected "$name" || continue
    names+=("$name")
    test_bench[$name]=$bench
    test_seed[$name]=$seed
    test_args[$name]=""
  done
done

for case_file in "${CASE_DIR:-dv/tests/cases}"/*.test; do
  [[ -f $case_file ]] || continue
  case_name=$(basename "$case_file" .test)
  name="top/$case_name"
  selected "$name" || continue
  line=$(grep -vE '^\s*(#|$)' "$case_file" | head -1 || true)
  read -r seed rest <<<"$line"
  if [[ ! $seed =~ ^[0-9]+$ ]]; then
    echo "run_tests: $case_file does not start with a seed" >&2
    seed=invalid
  fi
  build_name=default
  args=""
  for word in $rest; do
    case $word in
      build=*) build_name=${word#build=} ;;
      *) args+=" $word" ;;
    esac
  done
  bench="top_$build_name"
  bench_list[$bench]="$TOP_TB_LIST rtl/hsl_$build_name.f"
  # The design starts from random values; the testbench keeps its X checks
  bench_scope[$bench]=$([[ $RANDOM_INIT -eq 1 ]] && echo tb.u_dut || true)
  bench_c[$bench]=""
  names+=("$name")
  test_bench[$name]=$bench
  test_seed[$name]=$seed
  test_args[$name]=$args
done

# Known failures: a name (unit/NAME, unit/NAME:SEED or top/NAME) and a reason
declare -A known
if [[ -f $KNOWN_FAILURES ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done <"$KNOWN_FAILURES"
fi

is_known() {
  [[ -n ${known[$1]+set} || -n ${known[${1%%:*}]+set} ]]
}

# Write the argument file of a testbench: its lists, expanded, then its C models
bench_args() {
  local bench=$1 list args_file=$out_dir/$1.args
  : >"$args_file"
  for list in ${bench_list[$bench]}; do
    if [[ ! -f $list ]]; then
      echo "run_tests: missing file list $list" >&2
      return 1
    fi
    expand_list "$list" >>"$args_file" || return 1
  done
  for file in ${bench_c[$bench]}; do
    echo "$file" >>"$args_file"
  done
}

# Build a testbench in Verilator once; the tests of that bench share it
verilator_build() {
  local bench=$1 obj=$BUILD/verilator/$1 extra=()
  if [[ $COVERAGE -eq 1 ]]; then
    extra=(--coverage-line --coverage-user)
  fi
  rm -rf "$obj"
  mkdir -p "$obj"
  # Testbench code is not held to the RTL lint rules; make lint covers the RTL
  if bench_args "$bench" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique "${extra[@]}" \
      --top-module tb -Mdir "$obj" -j 2 -f "$out_dir/$bench.args" \
      >"$out_dir/$bench.build.log" 2>&1; then
    echo "build: $bench done"
  else
    echo "build: $bench FAILED (see $out_dir/$bench.build.log)"
    tail -20 "$out_dir/$bench.build.log"
  fi
}

# Run one test and record PASS or FAIL with a reason
run_test() {
  local name=$1 bench=${test_bench[$1]} seed=${test_seed[$1]} log status=0
  local safe=${name//\//_}
  log=$out_dir/$safe.log
  local start=$SECONDS verdict reason=""
  local plusargs=()
  read -r -a plusargs <<<"${test_args[$name]}"

  if [[ $seed == invalid ]]; then
    reason="no seed in the case file"
  elif [[ $use_verilator -eq 1 ]]; then
    local binary=$BUILD/verilator/$bench/Vtb
    if [[ ! -x $binary ]]; then
      reason="testbench did not build"
    else
      local cov=()
      if [[ $COVERAGE -eq 1 ]]; then
        mkdir -p "$BUILD/coverage"
        cov=(+verilator+coverage+file+"$BUILD/coverage/$safe.dat")
      fi
      set +e
      timeout "${SIM_TIMEOUT:-600}" "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        "${cov[@]}" "${plusargs[@]}" >"$log" 2>&1
      status=$?
      set -e
    fi
  else
    if [[ ! -f $out_dir/$bench.args ]]; then
      reason="file list missing"
    else
      set +e
      SIM_RANDOM_SCOPE=${bench_scope[$bench]} "$SIM_RUN" tb "$seed" "$log" -- \
        -f "$out_dir/$bench.args" "${plusargs[@]}"
      status=$?
      set -e
    fi
  fi

  if [[ -z $reason ]]; then
    if [[ $status -eq 124 ]]; then
      reason="timed out"
    elif [[ $status -ne 0 ]]; then
      reason="exit status $status"
    elif grep -q 'TEST FAILED' "$log"; then
      reason="reported TEST FAILED"
    elif ! grep -q 'TEST PASSED' "$log"; then
      reason="ended without TEST PASSED"
    fi
  fi

  if [[ -z $reason ]]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  if is_known "$name"; then
    verdict="KNOWN-$verdict"
  fi
  printf '%s\t%s\n' "$verdict" "$reason" >"$out_dir/$safe.result"
  printf '%-12s %s (%d s)%s\n' "$verdict" "$name" $((SECONDS - start)) \
    "${reason:+: $reason, log $log}"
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

if [[ ${#names[@]} -eq 0 ]]; then
  echo "run_tests: no test found"
  echo "0 passed, 0 failed"
  exit 1
fi

benches=$(for name in "${names[@]}"; do echo "${test_bench[$name]}"; done | sort -u)
echo "run_tests: ${#names[@]} tests on $(echo "$benches" | wc -w) testbenches, $JOBS at a time"

if [[ $use_verilator -eq 1 ]]; then
  pool verilator_build $benches
else
  for bench in $benches; do
    bench_args "$bench" || echo "run_tests: cannot prepare $bench"
  done
fi

# Start the long top-level tests first, so that the short unit tests fill the
# gaps at the end instead of leaving one long test running alone
ordered=()
for name in "${names[@]}"; do [[ $name == top/* ]] && ordered+=("$name"); done
for name in "${names[@]}"; do [[ $name == top/* ]] || ordered+=("$name"); done
pool run_test "${ordered[@]}"

# Summarize
passed=0
failed=0
known_failed=()
for name in "${names[@]}"; do
  result_file=$out_dir/${name//\//_}.result
  verdict=$(cut -f1 "$result_file" 2>/dev/null || echo FAIL)
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known_failed+=("$name") ;;
    KNOWN-PASS)
      echo "run_tests: $name passes but is listed in $KNOWN_FAILURES; take it off the list"
      failed=$((failed + 1))
      ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if [[ ${#known_failed[@]} -gt 0 ]]; then
  echo "known failures, not counted below: ${known_failed[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
