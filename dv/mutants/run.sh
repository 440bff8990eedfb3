#!/usr/bin/env bash
# Mutant runner
# Usage: dv/mutants/run.sh [ID...]
set -euo pipefail

cd "$(dirname "$0")/../.."
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build
out=$build/mutants
table=dv/mutants/mutants.tsv
[[ -n ${SIM_RUN:-} ]] || { echo "mutants: SIM_RUN is not set; run through make mutants" >&2; exit 2; }
command -v slang >/dev/null || { echo "mutants: slang is not on PATH" >&2; exit 2; }

# Read proofs, waivers, pending units and known survivors, each with a reason
declare -A proved=() waived=() pending=() known=() file line unit class operator old new tests seconds
read_list() {
  local -n into=$1
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -n $reason ]] || { echo "mutants: $2 gives no reason for $name" >&2; exit 2; }
    into[$name]=$reason
  done <"$2"
}
read_list proved dv/mutants/proved.txt
read_list waived dv/mutants/waivers.txt
read_list pending dv/mutants/pending.txt
read_list known dv/tests/known_failures.txt
((${#waived[@]} <= 2)) || { echo "mutants: ${#waived[@]} waivers, at most 2 allowed" >&2; exit 2; }
for id in "${!proved[@]}"; do
  [[ -f dv/mutants/eqy/$id.eqy || -f dv/mutants/eqy/$id.sby ]] || { echo "mutants: $id is listed as proved but has no dv/mutants/eqy/$id.eqy or .sby" >&2; exit 2; }
  [[ -z ${waived[$id]+set} ]] || { echo "mutants: $id is both proved and waived" >&2; exit 2; }
done

# Load the rows to run
ids=() skipped=0
declare -A listed
while IFS=$'\t' read -r id f l u c o before after t; do
  [[ $id =~ ^M[0-9]+$ ]] && listed[$id]=1
  [[ $id =~ ^M[0-9]+$ ]] && { (($# == 0)) || [[ " $* " == *" $id "* ]]; } || continue
  if [[ -n ${pending[$u]+set} ]]; then
    echo "mutants: $id pending, unit $u not yet in CI (${pending[$u]})"
    skipped=$((skipped + 1))
    continue
  fi
  ids+=("$id")
  file[$id]=$f line[$id]=$l unit[$id]=$u class[$id]=$c operator[$id]=$o old[$id]=$before new[$id]=$after tests[$id]=$t
done <"$table"
for id in "$@"; do
  [[ -n ${listed[$id]+set} ]] || { echo "mutants: $id is not in $table"; exit 1; }
done
((${#ids[@]} > 0)) || { echo "mutants: no mutant to run"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Every named test must pass on the unchanged design, or fail there as its row of
# the known failures lists. The test step leaves its results in MUTANT_BASELINE;
# without them the named tests are run here.
mapfile -t patterns < <(printf '%s\n' ${tests[@]} | grep . | sort -u)
baseline=${MUTANT_BASELINE:-$out/baseline/tests}
if [[ -z ${MUTANT_BASELINE:-} && ${#patterns[@]} -gt 0 ]]; then
  echo "mutants: baseline of ${#patterns[@]} named tests"
  BUILD=$out/baseline dv/run_tests.sh "${patterns[@]}" >"$out/baseline.log" 2>&1 || true
fi
for pattern in "${patterns[@]}"; do
  seconds[$pattern]=-1 sum=0
  for result in "$baseline"/*"${pattern//\//_}"*.result; do
    [[ -f $result ]] || continue
    IFS=$'\t' read -r verdict spent _ <"$result"
    [[ $verdict == PASS || $verdict == KNOWN-FAIL ]] || { sum=-1; break; }
    sum=$((sum + spent))
    seconds[$pattern]=$sum
  done
  ((sum >= 0)) || seconds[$pattern]=-1
  ((seconds[$pattern] >= 0)) || echo "mutants: $pattern neither passes nor fails as listed on the unchanged design (see $baseline)"
done

# Print the compile errors of the testbenches that a copy's tests used, built
# from one tree. The unchanged tree has some, because slang holds testbench
# code to rules that the simulator does not.
compile_errors() {
  local args
  for args in "$1"/build/tests/*.args; do
    grep -v '\.c$' "$args" >"$args.slang"
    (cd "$2" && slang -q --error-limit=0 --timescale 1ns/1ps -f "$args.slang" --top tb 2>&1 || true)
  done | grep -E '^[^ ]+:[0-9]+:[0-9]+: error:' | sort -u || true
}

# List the failed tests of a copy's log of one kind: failed (a failure that
# the test reported or an error exit of the simulator), timed_out, or broken (the
# test could not start, or the simulator was killed or not found). A known
# failure that failed as listed did not fail, and one that passed did.
failures() {
  awk -v kind="$2" '
    /^(FAIL|KNOWN-PASS) / {
      found = "broken"
      if (/^KNOWN-PASS /) {
        found = "failed"
      } else if (/: timed out, /) {
        found = "timed_out"
      } else if (/: (reported TEST FAILED|ended without TEST PASSED), /) {
        found = "failed"
      } else if (match($0, /: exit status [0-9]+, /) && substr($0, RSTART + 14, RLENGTH - 16) + 0 < 126) {
        found = "failed"
      }
      if (found == kind) printf "%s ", $2
    }' "$1"
}

# Plant a mutant in a copy and run its tests there
run_mutant() {
  local id=$1 copy=$out/$1 start=$SECONDS verdict="" detail="" limit=600 total=0 pattern at failed timed_out broken status
  [[ -n ${tests[$id]// /} ]] || verdict="no test" detail="the table names no test for $id"
  for pattern in ${tests[$id]}; do
    ((seconds[$pattern] >= 0)) || verdict="no baseline" detail="$pattern fails unchanged"
    total=$((total + seconds[$pattern]))
  done
  # A hang must reach the testbench cycle watchdog, which a loaded machine slows
  ((limit >= 5 * total)) || limit=$((5 * total))

  # Replace the nearest line that reads exactly as the old text, keeping its indent
  if [[ -z $verdict ]]; then
    mkdir -p "$copy"
    cp -r rtl dv "$copy/"
    if at=$(OLD=${old[$id]} NEW=${new[$id]} LINE=${line[$id]} perl -e '
        open my $in, "<", $ARGV[0] or exit 3;
        my @lines = <$in>;
        my @hits = grep { $lines[$_] =~ /^\s*\Q$ENV{OLD}\E\s*$/ } 0 .. $#lines or exit 3;
        my ($at) = sort { abs($a + 1 - $ENV{LINE}) <=> abs($b + 1 - $ENV{LINE}) } @hits;
        $lines[$at] =~ s/^(\s*).*/$1$ENV{NEW}\n/s;
        open my $out, ">", $ARGV[0] or exit 3;
        print $out @lines;
        print $at + 1;' "$copy/${file[$id]}"); then
      [[ $at == "${line[$id]}" ]] || detail="at line $at, "
    else
      verdict="line gone" detail="${file[$id]} no longer holds the old text"
    fi
  fi

  # A failure kills the mutant only if its testbenches still compile. Only errors
  # in the mutated file count, so that a compile of the unchanged tree that fails
  # for another reason (a loaded machine) cannot turn a kill into "no build".
  if [[ -z $verdict ]]; then
    status=0
    (cd "$copy" && BUILD=$copy/build JOBS=1 SIM_TIMEOUT=$limit STOP_AFTER_FAILURE=1 dv/run_tests.sh ${tests[$id]}) >"$copy.log" 2>&1 || status=$?
    failed=$(failures "$copy.log" failed)
    timed_out=$(failures "$copy.log" timed_out)
    broken=$(failures "$copy.log" broken)
    if [[ -n $failed && -n $(comm -13 <(compile_errors "$copy" . | grep -F "${file[$id]}:" || true) \
                                       <(compile_errors "$copy" "$copy" | grep -F "${file[$id]}:" || true)) ]]; then
      verdict="no build" detail+="see $copy.log"
    elif [[ -n $failed ]]; then
      verdict=killed detail+="by ${failed% }"
    elif [[ -n $broken ]]; then
      verdict="no run" detail+="${broken% } could not run, see $copy.log"
    elif [[ -n $timed_out ]]; then
      verdict=timeout detail+="${timed_out% } ran past $limit s"
    elif ((status == 0)) && grep -qE '^[0-9]+ passed, 0 failed$' "$copy.log"; then
      verdict=survived detail+="${tests[$id]} passed or failed as listed"
    else
      verdict="no run" detail+="see $copy.log"
    fi
  fi
  printf '%s\t%s\n' "$verdict" "$detail" >"$copy.verdict"
  printf 'mutant %s %-8s %-10s %s (%d s)\n' "$id" "${unit[$id]}" "$verdict" "$detail" $((SECONDS - start))
}

# Start the mutants whose tests run longest first
echo "mutants: ${#ids[@]} mutants, ${JOBS:-$(nproc)} at a time"
for id in $(for id in "${ids[@]}"; do
  total=0
  for pattern in ${tests[$id]}; do total=$((total + seconds[$pattern])); done
  echo "$total $id"
done | sort -k1,1nr -k2 | cut -d' ' -f2); do
  while (($(jobs -rp | wc -l) >= ${JOBS:-$(nproc)})); do
    wait -n || true
  done
  run_mutant "$id" &
done
wait

# Only killed, proved, waived and known survivors pass
killed=0 survived=0 other=0 failing=() proved_count=0 waived_count=0 known_count=0
printf '\n%-4s %-8s %-8s %-15s %-10s %s\n' id unit class operator verdict detail
for id in "${ids[@]}"; do
  verdict="no run" detail="no verdict written" note=""
  IFS=$'\t' read -r verdict detail <"$out/$id.verdict" || true
  case $verdict in
    killed)
      killed=$((killed + 1))
      [[ -z ${waived[$id]+set} ]] || note=" (waived, but killed)" failing+=("$id")
      [[ -z ${proved[$id]+set} ]] || note=" (proved equivalent, but killed)" failing+=("$id")
      ;;
    survived)
      survived=$((survived + 1))
      if [[ -n ${proved[$id]+set} ]]; then
        note=" (proved: ${proved[$id]})" proved_count=$((proved_count + 1))
      elif [[ -n ${waived[$id]+set} ]]; then
        note=" (waived: ${waived[$id]})" waived_count=$((waived_count + 1))
      elif [[ -n ${known[mutants/$id]+set} ]]; then
        note=" (known survivor: ${known[mutants/$id]})" known_count=$((known_count + 1))
      else
        failing+=("$id")
      fi
      ;;
    *) other=$((other + 1)) failing+=("$id") ;;
  esac
  printf '%-4s %-8s %-8s %-15s %-10s %s%s\n' "$id" "${unit[$id]}" "${class[$id]}" "${operator[$id]}" \
    "$verdict" "$detail" "$note"
done
for id in "${!waived[@]}" "${!proved[@]}"; do
  grep -q "^$id"$'\t' "$table" || { echo "mutants: waiver or proof $id names no row"; failing+=("$id"); }
done
echo "$killed killed, $survived survived, $other not decided, $skipped pending"
echo "of the survivors: $proved_count proved equivalent, $waived_count waived, $known_count known"
((${#failing[@]} == 0)) || { echo "mutants: FAILED on ${failing[*]}"; exit 1; }
echo "mutants: passed"
