#!/usr/bin/env bash
# Equivalence of one unit's netlist with its RTL, using the team's checker.
# Usage: eq_unit.sh UNIT OUT_DIR [-GNAME=VALUE]...
# Environment: EQ_FILELIST, EQ_DEFINES, EQ_LIBS (mapping corner, cells first),
# EQ_LEFS, EQ_DONT_USE, EQ_PERIOD_PS, EQ_CLOCK, EQ_THREADS, EQ_WALL_S.
# The unit is synthesized alone with its inner stages written, and only an
# exit status of 0 from the checker counts as a proof. With EQ_NETLIST and
# EQ_STAGES set, that netlist (a routed one, say) is checked instead, with the
# stages of the synthesis that made it.
set -euo pipefail
start=$SECONDS

unit=$1
out_dir=$(mkdir -p "$2" && cd "$2" && pwd)
shift 2
params=("$@")
in_dir=$out_dir/in
rm -rf "$in_dir"
mkdir -p "$in_dir"

read_args=(-f "$EQ_FILELIST")
for name in ${EQ_DEFINES:-}; do
  read_args+=("-D$name")
done
for param in "${params[@]}"; do
  read_args+=("$param")
done
lib_args=()
for lib in $EQ_LIBS; do
  lib_args+=(--lib "$lib")
done
lef_args=()
for lef in ${EQ_LEFS:-}; do
  lef_args+=(--lef "$lef")
done
dont_use_args=()
for cell in ${EQ_DONT_USE:-}; do
  dont_use_args+=(--dont-use "$cell")
done

# Synthesize the unit alone, writing the stages that guide the check
if [[ -n ${EQ_NETLIST:-} ]]; then
  echo "eq: $unit: netlist $EQ_NETLIST"
  cp "$EQ_NETLIST" "$in_dir/net.v"
  cp -r "$EQ_STAGES" "$in_dir/stages"
else
  echo "eq: $unit: synthesis"
  if ! gatesyn --top "$unit" "${lib_args[@]}" "${lef_args[@]}" "${dont_use_args[@]}" \
      --period "${EQ_PERIOD_PS:-10417}" --same-polarity --threads "${EQ_THREADS:-2}" \
      --stages "$in_dir/stages" -o "$in_dir/net.v" "${read_args[@]}" >"$out_dir/synth.log" 2>&1; then
    tail -20 "$out_dir/synth.log"
    echo "eq: $unit: FAILED, synthesis did not finish"
    exit 1
  fi
fi

# Write the reference from the same sources
echo "eq: $unit: reference"
if ! gatesyn ref --top "$unit" "${lib_args[@]}" --findings "$out_dir/findings.txt" \
    -o "$in_dir/ref.v" "${read_args[@]}" >"$out_dir/ref.log" 2>&1; then
  tail -20 "$out_dir/ref.log"
  echo "eq: $unit: FAILED, no reference"
  exit 1
fi

# Job file; an x of the RTL must be matched whatever it holds
job=$out_dir/job.yaml
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  printf "'%s', " $EQ_LIBS | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['${EQ_CLOCK:-clk_i}']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQ_WALL_S:-1800}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$job"

# The checker refuses inputs in its working folder, so it runs one folder above them
echo "eq: $unit: check"
set +e
(cd "$out_dir" && eqcheck --config job.yaml >"$out_dir/check.out" 2>&1)
status=$?
set -e
tail -5 "$out_dir/check.out"
seconds=$((SECONDS - start))
case $status in
  0) echo "eq: $unit: proved equivalent ($seconds s)" ;;
  1) echo "eq: $unit: FAILED, not equivalent ($seconds s)" ;;
  2) echo "eq: $unit: FAILED, no answer ($seconds s)" ;;
  *) echo "eq: $unit: FAILED, the checker could not run (status $status, $seconds s)" ;;
esac
exit $status
