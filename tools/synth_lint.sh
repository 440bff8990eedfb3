#!/usr/bin/env bash
# Synthesis lint of one top: refuses latches, combinational loops and
# undriven or multiply driven nets.
# Usage: synth_lint.sh TOP LOG [--model FILE]... -- ARGUMENTS...
# A model file (an SRAM macro's Verilog view) is read as trusted and not judged.
# ARGUMENTS are file lists (-f), sources, defines and -G parameters.
set -euo pipefail

top=$1
log=$2
shift 2

trusted=()
while [[ $# -gt 0 && $1 != "--" ]]; do
  case $1 in
    --model)
      trusted+=(--ours "$2")
      shift 2
      ;;
    *)
      echo "synth_lint: unknown option $1" >&2
      exit 2
      ;;
  esac
done
shift

mkdir -p "$(dirname "$log")"
set +e
gatesyn lint --top "$top" --rules chip --no-latches "${trusted[@]}" "$@" >"$log" 2>&1
status=$?
set -e

# A finding that is only reported as a warning still fails the check
if [[ $status -eq 0 ]] && grep -qE '^ERROR|\[LINT-00[12]\]' "$log"; then
  status=1
fi
exit $status
