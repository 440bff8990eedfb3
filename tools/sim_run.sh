#!/usr/bin/env bash
# Run one testbench in poppy
# Usage: sim_run.sh TOP SEED LOG -- SIMULATOR_ARGUMENTS...
set -euo pipefail

top=$1
seed=$2
log=$3
shift 4

# Start the named instances and every instance of the named modules from
# random two-state values drawn from the seed
options=(--threads "${SIM_THREADS:-1}" --top "$top" --seed "$seed")
for scope in ${SIM_RANDOM_SCOPE:-}; do
  options+=(--two-state-scope "$scope")
done
for module in ${SIM_RANDOM_MODULES:-}; do
  options+=(--two-state-module "$module")
done
if [[ -n ${SIM_RANDOM_SCOPE:-}${SIM_RANDOM_MODULES:-} ]]; then
  options+=(--two-state="random:$seed")
fi
# A netlist with the kit's cell models runs without specify paths
if [[ ${SIM_NETLIST:-0} == 1 ]]; then
  options+=(-nospecify)
fi
if [[ -n ${SIM_CACHE:-} ]]; then
  mkdir -p "$SIM_CACHE"
  options+=(--cache "$SIM_CACHE")
fi

mkdir -p "$(dirname "$log")"
status=0
timeout "${SIM_TIMEOUT:-600}" poppy sim "${options[@]}" "$@" >"$log" 2>&1 || status=$?
if ((status == 124)); then
  echo "sim_run: timed out after ${SIM_TIMEOUT:-600} s" >>"$log"
fi
exit $status
