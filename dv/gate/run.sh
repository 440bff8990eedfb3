#!/usr/bin/env bash
# Gate-level runs of the synthesized netlist
# Usage: dv/gate/run.sh tmr|seu|reset
#   tmr    checks that every copy bit of the triplicated registers has a flop
#   seu    replays a recorded top-level case with upsets in triplicated flops
#   reset  starts from unknown state and checks the outputs after reset
# Environment: BUILD, SIM_RUN, PDK_ROOT; NETLIST (default BUILD/synth/hsl_top.v),
# GATE_UPSETS (200), GATE_SEED (1), GATE_SIMULATOR (simulator, the project
# simulator through SIM_RUN, or icarus for a netlist small enough for it).
# GATE_UNIT_NETLISTS lists UNIT[:NAME=VALUE]@NETLIST entries. When it is set,
# the routed netlist of each unit replaces the RTL of its one instance, the
# rest of the design stays RTL, and the upsets go into the units' flops.
set -euo pipefail

cd "$(dirname "$0")/../.."

mode=${1:-}
BUILD=${BUILD:-build}
netlist=${NETLIST:-$BUILD/synth/hsl_top.v}
upsets=${GATE_UPSETS:-200}
gate_seed=${GATE_SEED:-1}
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
read -r -a unit_entries <<<"${GATE_UNIT_NETLISTS:-}"
unit_modules=()
unit_params=()
unit_netlists=()
for entry in "${unit_entries[@]}"; do
  unit=${entry%%@*}
  unit_modules+=("${unit%%:*}")
  unit_params+=("$(if [[ $unit == *:* ]]; then echo "${unit#*:}"; fi)")
  unit_netlists+=("${entry#*@}")
done
if ((${#unit_modules[@]} > 0)); then
  label=$(IFS=-; echo "${unit_modules[*]}")
  out_dir=$BUILD/gate/units/$label
else
  out_dir=$BUILD/gate
fi

# Recorded case: random crossings with a small table, so the I2C load stays short
case_seed=21
# The replay can only drive pins, so the table is loaded over I2C, not through the RAM probes
case_args=(+seed=$case_seed +test=random +crossings=3 +table_bends=0 +table_i2c)

case $mode in
  tmr | seu | reset) ;;
  *) echo "gate: usage: run.sh tmr|seu|reset" >&2; exit 2 ;;
esac
if [[ -z "${SIM_RUN:-}" ]]; then
  echo "gate: SIM_RUN is not set; run through make gate-$mode" >&2
  exit 2
fi
if ((${#unit_modules[@]} > 0)); then
  for index in "${!unit_modules[@]}"; do
    if [[ ! -s ${unit_netlists[index]} ]]; then
      echo "gate: no routed netlist at ${unit_netlists[index]}; run make pnr-unit first" >&2
      exit 1
    fi
  done
  if [[ ${GATE_SIMULATOR:-simulator} != simulator ]]; then
    echo "gate: a replay with RTL around the units runs in the simulator only" >&2
    exit 2
  fi
elif [[ ! -s $netlist ]]; then
  echo "gate: no netlist at $netlist; run make synth first" >&2
  exit 1
fi
mkdir -p "$out_dir"

# Name the instance of every unit in the recording
unit_binds=()
if ((${#unit_modules[@]} > 0)); then
  unit_binds=("$out_dir/hsl_gate_units.sv")
  for module in "${unit_modules[@]}"; do
    echo "bind $module hsl_gate_unit_list #(.Module(\"$module\")) u_gate_unit_list ();"
  done >"${unit_binds[0]}"
fi

# Record the pins and the checked output words of the RTL run
pins=$out_dir/pins.txt
rtl_log=$out_dir/rtl.log
args_file=$out_dir/rtl.args
perl -pe 's/\$\{(\w+)\}/$ENV{$1}/ge' dv/tb/tb.f rtl/hsl_default.f >"$args_file"
echo "gate: recording the RTL run (seed $case_seed ${case_args[*]})"
if ! "$SIM_RUN" tb "$case_seed" "$rtl_log" -- -f "$args_file" dv/gate/hsl_gate_recorder.sv \
    "${unit_binds[@]}" "${case_args[@]}" "+gate_dump=$pins"; then
  tail -20 "$rtl_log"
  echo "gate: the RTL run failed, so there is nothing to replay"
  exit 1
fi
if ! grep -q '^TEST PASSED' "$rtl_log"; then
  echo "gate: the RTL run did not pass"
  exit 1
fi
cycles=$(wc -l <"$pins")
echo "gate: $cycles cycles recorded, every frame checked against the model"

# Traffic runs from the first crossing start to the last trailer word
first=$(awk '$4 != "00" {print NR; exit}' "$pins")
last=$(awk '$8 == "1" && substr($7, 1, 1) == "2" {line = NR} END {print line}' "$pins")
if [[ -z $first || -z $last ]]; then
  echo "gate: no traffic found in the recording"
  exit 1
fi

# Bind each unit's netlist to its one instance, with the parameters of its RTL module
unit_paths=()
unit_copies=()
for index in "${!unit_modules[@]}"; do
  module=${unit_modules[index]}
  mapfile -t instances < <(awk -v module="$module" '$1 == "gate-unit" && $2 == module {print $3}' "$rtl_log" \
    | sed 's/\.u_gate_unit_list$//; s/^tb\.u_dut\.//' | sort -u)
  if ((${#instances[@]} != 1)); then
    echo "gate: $module has ${#instances[@]} instances, so its netlist cannot replace one of them"
    exit 1
  fi
  rtl_file=$(grep -E "/$module\.sv\$" rtl/hsl_files.f || true)
  if [[ -z $rtl_file ]]; then
    echo "gate: rtl/hsl_files.f lists no file of $module"
    exit 1
  fi
  param_args=()
  if [[ -n ${unit_params[index]} ]]; then
    param_args=(--param "${unit_params[index]}")
  fi
  copy=$out_dir/${module}_routed.v
  python3 dv/gate/unit_netlist.py --rtl "$rtl_file" --netlist "${unit_netlists[index]}" \
    --module "$module" "${param_args[@]}" --out "$copy"
  echo "gate: ${instances[0]} runs the routed netlist ${unit_netlists[index]}"
  unit_paths+=("${instances[0]}")
  unit_copies+=("$copy")
done

# Check the triplication and draw the upsets
defines=()
if ((${#unit_modules[@]} > 0)); then
  tmr_args=(--rtl-log "$rtl_log")
  for index in "${!unit_paths[@]}"; do
    tmr_args+=(--unit "${unit_paths[index]}=${unit_copies[index]}")
  done
else
  tmr_args=(--netlist "$netlist" --rtl-log "$rtl_log")
fi
if [[ $mode == seu ]]; then
  tmr_args+=(--upsets "$upsets" --seed "$gate_seed" --first "$first" --last "$last"
             --out "$out_dir/hsl_gate_upsets.svh")
  defines=(-DHSL_GATE_UPSETS)
fi
python3 dv/gate/tmr_targets.py "${tmr_args[@]}"
[[ $mode == tmr ]] && exit 0

# Build the netlist with the kit's cell models and the SRAM macros' functional models. Around
# the units the RTL comes from the shipped file list without the units' own files.
if ((${#unit_modules[@]} > 0)); then
  design=("${unit_copies[@]}")
  design_files=("${unit_copies[@]}" -f "$out_dir/rtl_around_units.f")
  grep -vE "/($(IFS='|'; echo "${unit_modules[*]}"))\.sv\$" rtl/hsl_files.f >"$out_dir/rtl_around_units.f"
else
  design=("$netlist")
  design_files=("$netlist")
fi
sram_models=("$kit/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v")
for macro in $(grep -ohE 'RM_IHPSG13_1P_[0-9]+x[0-9]+_c[0-9]_bm_bist' "${design[@]}" | sort -u); do
  sram_models+=("$kit/sg13g2_sram/verilog/$macro.v")
done
run_args=("+pins=$pins")
[[ $mode == reset ]] && run_args+=(+reset_only)
cell_models=("$kit/sg13g2_stdcell/verilog/sg13g2_stdcell.v" "$kit/sg13g2_stdcell/verilog/sg13g2_udp.v")
log=$out_dir/gate_$mode.log
sim_status=0
case ${GATE_SIMULATOR:-simulator} in
  icarus)
    echo "gate: compiling the netlist in Icarus"
    iverilog -g2012 -gno-specify -DFUNCTIONAL "${defines[@]}" -I "$out_dir" -s hsl_gate_tb \
      -o "$out_dir/gate_$mode.vvp" dv/gate/hsl_gate_tb.sv "${design_files[@]}" "${cell_models[@]}" \
      "${sram_models[@]}" >"$out_dir/compile_$mode.log" 2>&1 \
      || { tail -20 "$out_dir/compile_$mode.log"; echo "gate: compile failed"; exit 1; }
    echo "gate: replaying in $mode mode"
    vvp -n "$out_dir/gate_$mode.vvp" "${run_args[@]}" 2>&1 | tee "$log" | grep --line-buffered '^gate:\|TEST'
    ;;
  simulator)
    # Timing checks and specify paths stay off, as in the Icarus run
    echo "gate: compiling and replaying in $mode mode in the simulator"
    SIM_NETLIST=1 SIM_TIMEOUT=${GATE_TIMEOUT:-7200} "$SIM_RUN" hsl_gate_tb "$gate_seed" "$log" -- \
      -DFUNCTIONAL "${defines[@]}" -I "$out_dir" dv/gate/hsl_gate_tb.sv "${design_files[@]}" \
      "${cell_models[@]}" "${sram_models[@]}" "${run_args[@]}" \
      || { sim_status=$?; echo "gate: the simulator exited with status $sim_status"; }
    grep '^gate:\|TEST' "$log" || true
    ;;
  *)
    echo "gate: GATE_SIMULATOR must be icarus or simulator" >&2
    exit 2
    ;;
esac
if [[ $sim_status -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  echo "gate: $mode passed"
else
  echo "gate: $mode FAILED"
  exit 1
fi
