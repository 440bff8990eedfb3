#!/usr/bin/env bash
# Gate-level runs of the synthesized netlist
# Usage: dv/gate/run.sh tmr|seu|reset
#   tmr    checks that every copy bit of the triplicated registers has a flop
#   seu    replays a recorded top-level case with upsets in triplicated flops
#   reset  starts from unknown state and checks the outputs after reset
# Environment: BUILD, SIM_RUN, PDK_ROOT; NETLIST (default BUILD/synth/hsl_top.v),
# GATE_UPSETS (200), GATE_SEED (1), GATE_SIMULATOR (simulator, the project
# simulator through SIM_RUN, or icarus for a netlist small enough for it).
# GATE_UNIT_NETLISTS lists UNIT[:NAME=VALUE[,NAME=VALUE]]@NETLIST entries. When
# it is set, the routed netlist of each unit replaces the RTL of every instance
# with the parameters it was built with, the rest of the design stays RTL, and
# the upsets go into the units' flops.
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
unit_netlists=()
unit_labels=()
for entry in "${unit_entries[@]}"; do
  unit=${entry%%@*}
  unit_modules+=("${unit%%:*}")
  unit_netlists+=("${entry#*@}")
  label=${unit/:/-}
  label=${label//=/}
  unit_labels+=("${label//,/-}")
done
if ((${#unit_modules[@]} > 0)); then
  label=$(IFS=-; echo "${unit_labels[*]}")
  # Name a long set of units by a checksum of its labels, to keep within the file name limit
  if ((${#label} > 200)); then
    label=set-$(echo "$label" | cksum | cut -d' ' -f1)
  fi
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

# Copy each routed netlist under a module name of its own, behind a wrapper that keeps the RTL
# for instances with other parameters, and name the instances it replaces in the recording
unit_binds=()
unit_dir=$out_dir/units
if ((${#unit_modules[@]} > 0)); then
  rm -rf "$unit_dir"
  unit_args=()
  for entry in "${unit_entries[@]}"; do
    unit_args+=(--unit "$entry")
  done
  python3 dv/gate/unit_netlist.py "${unit_args[@]}" --filelist rtl/hsl_files.f --out-dir "$unit_dir"
  unit_binds=("$unit_dir/hsl_gate_units.sv")
fi

# Record the pins and the checked output words of the RTL run
pins=$out_dir/pins.txt
rtl_log=$out_dir/rtl.log
args_file=$out_dir/rtl.args
perl -pe 's{\$\{(\w+)\}}{$ENV{$1} // die "gate: $1 is not set\n"}ge' dv/tb/tb.f rtl/hsl_default.f >"$args_file"
rm -f "$pins"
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

# Find the instances that take each netlist, those whose parameters equal the ones it was built with
unit_paths=()
unit_copies=()
design=()
if ((${#unit_modules[@]} > 0)); then
  while IFS=$'\t' read -r spec scope copy source; do
    mapfile -t instances < <(awk -v spec="$spec" '$1 == "gate-unit" && $2 == spec {print $3}' "$rtl_log" \
      | sed 's/\.u_gate_unit_list_[0-9]*$//; s/^tb\.u_dut\.//' | sort -u)
    if ((${#instances[@]} == 0)); then
      echo "gate: no instance of ${spec%%:*} has the parameters of $spec"
      exit 1
    fi
    for instance in "${instances[@]}"; do
      echo "gate: $instance runs the routed netlist $source"
      unit_paths+=("$instance:$scope")
      unit_copies+=("$copy")
    done
    design+=("$copy")
  done <"$unit_dir/units.tsv"
fi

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
# the units the RTL comes from the shipped file list, with the wrappers in place of the units' files.
if ((${#unit_modules[@]} > 0)); then
  grep -vE "/($(IFS='|'; echo "${unit_modules[*]}"))\.sv\$" rtl/hsl_files.f >"$out_dir/rtl_around_units.f"
  design_files=(-f "$out_dir/rtl_around_units.f" -f "$unit_dir/units.f")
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
# Every instance found in the recording, and no other, must have run its netlist
if ((${#unit_modules[@]} > 0)); then
  expected=$(for place in "${unit_paths[@]}"; do
    scope=${place#*:}
    echo "hsl_gate_tb.u_dut.${place%%:*}.${scope%.u_unit}"
  done | sort)
  seen=$(awk '$1 == "gate-routed" {print $2}' "$log" | sort)
  echo "gate: routed netlists in $(grep -c . <<<"$seen") instances, ${#unit_paths[@]} expected"
  if [[ $seen != "$expected" ]]; then
    diff <(echo "$expected") <(echo "$seen") | sed 's/^/gate: routed instances /' || true
    sim_status=1
  fi
fi
if [[ $sim_status -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
  echo "gate: $mode passed"
else
  echo "gate: $mode FAILED"
  exit 1
fi
