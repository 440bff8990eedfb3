#!/usr/bin/env bash
# Unit and top-level test runner
# Usage: dv/run_tests.sh [--list] [--verilator] [--exact] [PATTERN...]
#   --exact  take each pattern as a whole test name, or as a unit test name
#            without its seed for every seed
set -euo pipefail

cd "$(dirname "$0")/.."
build=${BUILD:-build}
verilator=0 list_only=0 exact=0
while (($# > 0)); do
  case $1 in
    --list) list_only=1 ;;
    --verilator) verilator=1 ;;
    --exact) exact=1 ;;
    *) break ;;
  esac
  shift
done
out=$build/tests
((verilator)) && out=$build/tests-verilator
((verilator || list_only)) || [[ -n ${SIM_RUN:-} ]] || { echo "run_tests: SIM_RUN is not set; run through make test" >&2; exit 2; }

# Collect the tests: name, testbench, seed and plusargs
declare -A lists test_bench test_seed test_args known used
for pattern in "$@"; do
  [[ -n $pattern ]] || { echo "run_tests: empty test pattern" >&2; exit 2; }
done
add_test() {
  local pattern matched=$(($# == 4))
  for pattern in "${@:5}"; do
    if ((exact)); then
      [[ $1 == "$pattern" || ${1%%:*} == "$pattern" ]] && matched=1 used[$pattern]=1
    else
      [[ $1 == *"$pattern"* ]] && matched=1 used[$pattern]=1
    fi
  done
  ((matched)) || return 0
  names+=("$1")
  test_bench[$1]=$2 test_seed[$1]=$3 test_args[$1]=$4
}
names=()
for list in dv/unit/*/tb.f; do
  [[ -f $list ]] || continue
  dir=${list%/tb.f}
  lists[unit_${dir##*/}]="$list $(ls "$dir"/*.c 2>/dev/null | tr '\n' ' ' || true)"
  for seed in $(grep -vsE '^\s*(#|$)' "$dir/seeds" | awk '{print $1}' || echo 1); do
    add_test "unit/${dir##*/}:$seed" "unit_${dir##*/}" "$seed" "" "$@"
  done
done
for case_file in "${CASE_DIR:-dv/tests/cases}"/*.test; do
  [[ -f $case_file ]] || continue
  seed="" rest="" variant=default
  read -r seed rest < <(grep -vE '^\s*(#|$)' "$case_file" | head -1) || true
  [[ $seed =~ ^[0-9]+$ ]] || seed=invalid
  [[ " $rest " =~ \ build=([a-z]+)\  ]] && variant=${BASH_REMATCH[1]}
  lists[top_$variant]="dv/tb/tb.f rtl/hsl_$variant.f"
  add_test "top/$(basename "$case_file" .test)" "top_$variant" "$seed" "${rest/build=$variant/}" "$@"
done
((${#names[@]} > 0)) || { echo "run_tests: no test found"; echo "0 passed, 0 failed"; exit 1; }

# Refuse a pattern that names no test, so that a misspelt or stale name is not skipped
unmatched=0
for pattern in "$@"; do
  [[ -n ${used[$pattern]+set} ]] || { echo "run_tests: no test matches $pattern"; unmatched=1; }
done
((unmatched == 0)) || exit 1

# List the selected tests only, when asked
((list_only)) && { printf '%s\n' "${names[@]}"; exit 0; }
rm -rf "$out"
mkdir -p "$out"

# Write each testbench's arguments, with environment references expanded
write_args() {
  local file
  for file in ${lists[$1]}; do
    if [[ $file != *.f ]]; then
      echo "$file"
    elif [[ -f $file ]]; then
      perl -pe 's{\$\{(\w+)\}}{$ENV{$1} // die "run_tests: $1 is not set\n"}ge' "$file" || return 1
    else
      echo "run_tests: $file is missing" >&2
      return 1
    fi
  done
}
benches=$(printf '%s\n' "${test_bench[@]}" | sort -u)
for bench in $benches; do
  write_args "$bench" >"$out/$bench.part" && mv "$out/$bench.part" "$out/$bench.args" \
    || echo "run_tests: cannot write the arguments of $bench"
done

# The design starts from random two-state values and the testbench from X, so
# that its X checks still work. Unit benches share no instance name, so every
# RTL module is named instead.
modules=$(find rtl -name 'hsl_*.sv' ! -name '*_pkg.sv' -printf '%f\n' | sed 's/\.sv$//' | tr '\n' ' ')
[[ ${RANDOM_INIT:-1} == 1 ]] || modules=""

# Take one of SIM_SLOTS lock files named from SIM_SLOT_LOCK before a test runs,
# so that several runs on a shared machine keep to that many simulations in all.
# The lock is held until the test's own subshell ends.
take_slot() {
  local index
  [[ -n ${SIM_SLOT_LOCK:-} ]] || return 0
  while :; do
    for ((index = 0; index < ${SIM_SLOTS:-2}; index++)); do
      exec {slot}>"$SIM_SLOT_LOCK.$index"
      flock -n "$slot" && return 0
      exec {slot}>&-
    done
    sleep 5
  done
}

# Print the failure lines of a run: the runner's reason unless it is the testbench's own failure exit, a
# line for a missing verdict, every error that the simulator, an assertion, the testbench or the model
# printed, without the simulator's prefix, and every TEST FAILED line. The simulator's own errors are
# kept, because a fault in foreign code can end a run with the testbench's exit status after its verdict.
failure_lines() {
  [[ $2 == "exit status 1" || $2 == "reported TEST FAILED" ]] || echo "$2"
  [[ -f $1 ]] || return 0
  grep -qE '^TEST (PASSED|FAILED)' "$1" || echo "no verdict line"
  perl -ne 'print if s/^(?:\[\d+\] )?%(?:Error|Fatal)[^:]*: (?:\S+:\d+: )?(?:Assertion failed in \S+: )?//
    || s/^(?:ERROR|FATAL): (?:\S+:\d+: )?//
    || /^(?:TEST FAILED|model: ERROR )/
    || /^\S+:\d+:(?:\d+:)? (?:error|fatal)\b/i
    || /^[\w.-]+: (?:error|fatal): /' "$1"
}

run_test() {
  local name=$1 bench=${test_bench[$1]} seed=${test_seed[$1]} start=$SECONDS status=0 reason="" verdict=PASS
  local log=$out/${1//\//_}.log binary=$build/verilator/${test_bench[$1]}/Vtb extra=()
  read -r -a plusargs <<<"${test_args[$name]}"
  # Give the seed to the testbench too, which seeds its own random streams from it
  plusargs=("+seed=$seed" "${plusargs[@]}")
  if [[ $seed == invalid ]]; then
    reason="no seed in the case file"
  elif ((verilator)); then
    [[ ${COVERAGE:-0} == 1 ]] && mkdir -p "$build/coverage" && extra=(+verilator+coverage+file+"$build/coverage/${name//\//_}.dat")
    [[ -x $binary ]] || reason="testbench did not build"
    if [[ -z $reason ]]; then
      take_slot
      start=$SECONDS
      # Let a failing check count and go on, as in the project simulator, so that the test reaches its
      # verdict and a known failure still leaves coverage data
      timeout "${SIM_TIMEOUT:-600}" "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
        "${extra[@]}" "${plusargs[@]}" >"$log" 2>&1 || status=$?
    fi
  elif [[ -f $out/$bench.args ]]; then
    local scope="" unit_modules=$modules
    [[ $bench == top_* && -n $modules ]] && scope=tb.u_dut unit_modules=""
    take_slot
    start=$SECONDS
    SIM_RANDOM_SCOPE=$scope SIM_RANDOM_MODULES=$unit_modules \
      "$SIM_RUN" tb "$seed" "$log" -- -f "$out/$bench.args" "${plusargs[@]}" || status=$?
  else
    reason="file list missing"
  fi

  if [[ -n $reason ]]; then
    :
  elif ((status == 124)); then
    reason="timed out"
  elif ((status != 0)); then
    reason="exit status $status"
  elif grep -q 'TEST FAILED' "$log"; then
    reason="reported TEST FAILED"
  elif ! grep -q 'TEST PASSED' "$log"; then
    reason="ended without TEST PASSED"
  fi
  [[ -z $reason ]] || verdict=FAIL
  [[ -z ${known[$name]+set}${known[${name%%:*}]+set} ]] || verdict=KNOWN-$verdict

  # Hold a listed test to its listed failure: every failure line must match the pattern whole. The
  # pattern is grouped before it is matched, so that a top-level alternative cannot leave an end open.
  if [[ $verdict == KNOWN-FAIL ]]; then
    local pattern=${known[$name]-${known[${name%%:*}]-}} line unlisted=() lines=0
    while IFS= read -r line; do
      lines=$((lines + 1))
      [[ $line =~ ^($pattern)$ ]] || unlisted+=("$line")
    done < <(failure_lines "$log" "$reason")
    if ((lines == 0)); then
      verdict=FAIL reason+=", no failure line found"
    elif ((${#unlisted[@]} > 0)); then
      verdict=FAIL reason+=", ${#unlisted[@]} of $lines failure lines not listed, the first: ${unlisted[0]}"
    else
      reason+=", as listed"
    fi
  fi
  printf '%s\t%d\t%s\n' "$verdict" $((SECONDS - start)) "$reason" >"$out/${name//\//_}.result"
  printf '%-12s %s (%d s)%s\n' "$verdict" "$name" $((SECONDS - start)) "${reason:+: $reason, log $log}"
}

# Verilate one testbench. Verilator keeps its memory while its own --build
# compiles, so make runs after it instead. An optional lock file keeps the top
# verilations of other runs on the same machine from meeting this one.
verilate() {
  local extra=()
  [[ ${COVERAGE:-0} == 1 ]] && extra=(--coverage-line --coverage-user dv/coverage/testbench.vlt)
  # Keep a bench that an earlier run built or verilated, when asked to. Verilator
  # writes its list of output files last, and make finishes an interrupted compile.
  [[ ${VERILATOR_REUSE:-0} == 1 && -x $build/verilator/$1/Vtb ]] && return 0
  [[ ${VERILATOR_REUSE:-0} == 1 && -f $build/verilator/$1/Vtb__verFiles.dat ]] && return 0
  rm -rf "$build/verilator/$1"
  mkdir -p "$build/verilator/$1"
  # Testbench code is not held to the RTL lint rules, which make lint checks
  [[ -f $out/$1.args ]] && (
    [[ $1 != top_* || -z ${VERILATOR_TOP_LOCK:-} ]] || { exec {lock}>"$VERILATOR_TOP_LOCK" && flock "$lock"; } \
      || exit 1
    verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique \
      --x-initial unique "${extra[@]}" --top-module tb -Mdir "$build/verilator/$1" -j 2 --output-groups 0 \
      --unroll-count 100 --unroll-stmts 1000000 -f "$out/$1.args"
  ) >"$out/$1.build.log" 2>&1
}

# Compile a verilated testbench with the given number of jobs
compile() {
  local start=$3
  if make -C "$build/verilator/$1" -f Vtb.mk -f "$PWD/dv/verilator_build.mk" -j "$2" >>"$out/$1.build.log" 2>&1
  then
    echo "build: $1 done in $((SECONDS - start)) s"
  else
    echo "build: $1 FAILED (see $out/$1.build.log)"
  fi
}

verilator_build() {
  local start=$SECONDS
  if verilate "$1"; then
    compile "$1" 2 "$start"
  else
    echo "build: $1 FAILED (see $out/$1.build.log)"
  fi
  touch "$out/$1.built"
}

# A top-level testbench takes about 8 GB while it verilates, so the top
# verilations run one after the other beside the unit builds, and each top
# bench compiles with all the cores while the next one verilates
top_builds() {
  local bench start
  for bench in "$@"; do
    start=$SECONDS
    if verilate "$bench"; then
      { compile "$bench" "${JOBS:-$(nproc)}" "$start"; touch "$out/$bench.built"; } &
    else
      echo "build: $bench FAILED (see $out/$bench.build.log)"
      touch "$out/$bench.built"
    fi
  done
  touch "$out/top.verilated"
  wait
}

# A mutant needs one failing test only, so its run can stop at the first
# failure that is not a time-out
stop_requested() {
  [[ ${STOP_AFTER_FAILURE:-0} == 1 ]] && grep -qsP '^(FAIL|KNOWN-PASS)\t\d+\t(?!timed out)' "$out"/*.result
}

# Run a function over words, at most JOBS at a time
pool() {
  local word
  for word in "${@:2}"; do
    while (($(jobs -rp | wc -l) >= ${JOBS:-$(nproc)})); do
      wait -n || true
    done
    # Builds always finish, because the tests wait for them
    [[ $1 == run_test ]] && stop_requested && break
    "$1" "$word" &
  done
  wait
}

# Run the Verilator tests, at most JOBS at a time and in the given order, each
# as soon as its testbench is built. The builds run in the background meanwhile
# and take no test slot, so the top-level tests start while the reduced bench
# and the unit benches still build.
ready_pool() {
  local pending=("$@") waiting name running pid
  while ((${#pending[@]} > 0)); do
    waiting=()
    running=$(jobs -rp | wc -l)
    for pid in $builds; do
      ! kill -0 "$pid" 2>/dev/null || running=$((running - 1))
    done
    for name in "${pending[@]}"; do
      if ((running >= ${JOBS:-$(nproc)})) || [[ ! -f $out/${test_bench[$name]}.built ]]; then
        waiting+=("$name")
      elif stop_requested; then
        :
      else
        run_test "$name" &
        running=$((running + 1))
      fi
    done
    pending=("${waiting[@]}")
    ((${#pending[@]} == 0)) || sleep 2
  done
  wait
}

# Known failures: a test, or a unit test for every seed, then the pattern of its failure lines and the
# reason. The rows of mutants belong to the mutant runner.
known_list=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
[[ -f $known_list ]] || { echo "run_tests: no known-failure list $known_list"; exit 2; }
while read -r name rest; do
  [[ -z $name || $name == \#* || $name == mutants/* ]] && continue
  [[ $rest =~ ^/(\^.*\$)/[[:space:]]+[^[:space:]] ]] \
    || { echo "run_tests: known failure $name needs a pattern /^...$/ and a reason"; exit 2; }
  known[$name]=${BASH_REMATCH[1]}
  status=0
  [[ "" =~ ${known[$name]} ]] || status=$?
  ((status < 2)) || { echo "run_tests: the pattern of known failure $name is not a regular expression"; exit 2; }
done <"$known_list"

echo "run_tests: ${#names[@]} tests on $(wc -w <<<"$benches") testbenches, ${JOBS:-$(nproc)} at a time"
builds=""
if ((verilator)); then
  top_builds $(grep '^top_' <<<"$benches" || true) &
  builds="$builds $!"
  # BUILD_JOBS bounds the unit benches verilated at once, and UNITS_AFTER_TOP=1 holds them until the
  # top-level verilations have ended, so that their memory does not add to that of a top-level verilation
  {
    while [[ ${UNITS_AFTER_TOP:-0} == 1 && ! -f $out/top.verilated ]]; do
      sleep 5
    done
    JOBS=${BUILD_JOBS:-${JOBS:-$(nproc)}} pool verilator_build $(grep -v '^top_' <<<"$benches" || true)
  } &
  builds="$builds $!"
fi

# Start the longest tests first, from the measured times, so that none of them
# starts late and runs alone at the end
mapfile -t names < <(for name in "${names[@]}"; do
  seconds=$(awk -v name="$name" '$1 == name { print $2 }' dv/tests/run_times.txt 2>/dev/null || true)
  echo "${seconds:-$([[ $name == top/* ]] && echo 100 || echo 5)} $name"
done | sort -k1,1nr -k2 | cut -d' ' -f2)
if ((verilator)); then
  ready_pool "${names[@]}"
else
  pool run_test "${names[@]}"
fi

# Summarize, and keep the times for the next ordering
passed=0 failed=0 known_failed=()
for name in "${names[@]}"; do
  verdict=FAIL seconds=0
  [[ ! -f $out/${name//\//_}.result ]] || IFS=$'\t' read -r verdict seconds _ <"$out/${name//\//_}.result"
  echo "$name $seconds" >>"$out/run_times.txt"
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known_failed+=("$name") ;;
    KNOWN-PASS) echo "run_tests: $name passes but is listed as a known failure; take it off the list" ;&
    *) failed=$((failed + 1)) ;;
  esac
done
((${#known_failed[@]} == 0)) || echo "known failures, not counted below: ${known_failed[*]}"
echo "$passed passed, $failed failed"
((failed == 0 && passed + ${#known_failed[@]} > 0))
