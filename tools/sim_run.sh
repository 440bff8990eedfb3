#!/usr/bin/env bash
# Run one testbench in the team's simulator.
# Usage: sim_run.sh TOP SEED LOG -- SIMULATOR_ARGUMENTS...
# The arguments after -- are file lists (-f), sources, C models, defines and plusargs.
# Assertions stay on. The exit status is the simulator's, or 124 on a time-out.
# SIM_RANDOM_SCOPE names an instance (tb.u_dut) whose variables start from random
# two-state values drawn from the seed instead of from X. SIM_NETLIST=1 turns
# specify paths and timing checks off, for a netlist with the kit's cell models.
set -euo pipefail

top=$1
seed=$2
log=$3
shift 4

timeout_s=${SIM_TIMEOUT:-600}
cache_dir=${SIM_CACHE:-}
# Tests run side by side, so each simulation keeps to one thread by default
threads=${SIM_THREADS:-1}

random_args=()
if [[ -n ${SIM_RANDOM_SCOPE:-} ]]; then
  random_args=(--two-state="random:$seed" --two-state-scope "$SIM_RANDOM_SCOPE")
fi

netlist_args=()
if [[ ${SIM_NETLIST:-0} == 1 ]]; then
  netlist_args=(-nospecify)
fi

cache_args=()
if [[ -n "$cache_dir" ]]; then
  mkdir -p "$cache_dir"
  cache_args=(--cache "$cache_dir")
fi

mkdir -p "$(dirname "$log")"
set +e
timeout "$timeout_s" poppy sim "${cache_args[@]}" "${random_args[@]}" "${netlist_args[@]}" --threads "$threads" --top "$top" --seed "$seed" "$@" \
  >"$log" 2>&1
status=$?
set -e
if [[ $status -eq 124 ]]; then
  echo "sim_run: timed out after ${timeout_s} s" >>"$log"
fi
exit $status
