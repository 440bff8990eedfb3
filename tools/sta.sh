#!/usr/bin/env bash
# Timing of a netlist at one corner with the timer of the layout tool.
# Usage: sta.sh CORNER REPORT
# Environment: TIMING_TOP, TIMING_NETLIST, TIMING_SDC, TIMING_LIBS and
# TIMING_SCRIPT, an OpenROAD Tcl script that writes REPORT.
set -euo pipefail

export TIMING_CORNER=$1
export TIMING_REPORT=$2
log=${TIMING_REPORT%.*}.log

echo "sta: $TIMING_CORNER corner"
rm -f "$TIMING_REPORT" "${TIMING_REPORT%.*}.sdc"
set +e
laypnr -exit "$TIMING_SCRIPT" >"$log" 2>&1
status=$?
set -e
if [[ $status -ne 0 || ! -s $TIMING_REPORT ]]; then
  tail -20 "$log"
  echo "sta: timing at the $TIMING_CORNER corner failed (status $status)"
  exit 1
fi
