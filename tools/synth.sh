#!/usr/bin/env bash
# Synthesis of the full design with the team's synthesis tool.
# Usage: synth.sh OUT_DIR
# Settings come from the environment (see tools/README.rst): SYNTH_TOP,
# SYNTH_FILELIST, SYNTH_DEFINES, SYNTH_SDC, SYNTH_LIBS, SYNTH_LEFS,
# SYNTH_DONT_USE, SYNTH_THREADS, SYNTH_EFFORT (low to max), SYNTH_STAGES (1
# writes the inner stages for the equivalence check), SYNTH_KEEP_MODULES
# (modules built apart) and SYNTH_CACHE.
set -euo pipefail

out_dir=$1
mkdir -p "$out_dir"
tools_dir=$(cd "$(dirname "$0")" && pwd)

# Expand a file list into parameters, include folders and sources
params=()
includes=()
sources=()
expand_list() {
  local list=$1 word
  while read -r word; do
    case $word in
      '' | '#'* | '//'*) ;;
      -G*) params+=("${word#-G}") ;;
      +incdir+*) includes+=("${word#+incdir+}") ;;
      -f\ *) expand_list "${word#-f }" ;;
      *) sources+=("$word") ;;
    esac
  done < <(sed -e 's/^-f[[:space:]]\+/-f /' "$list")
}
expand_list "$SYNTH_FILELIST"

settings=$out_dir/settings.tcl
{
  echo "set top {$SYNTH_TOP}"
  echo "set sdc {$SYNTH_SDC}"
  echo "set libs {$SYNTH_LIBS}"
  echo "set lefs {$SYNTH_LEFS}"
  echo "set dont_use {$SYNTH_DONT_USE}"
  echo "set defines {${SYNTH_DEFINES:-}}"
  echo "set params {${params[*]}}"
  echo "set includes {${includes[*]}}"
  echo "set sources {${sources[*]}}"
  echo "set threads ${SYNTH_THREADS:-2}"
  echo "set effort ${SYNTH_EFFORT:-medium}"
  echo "set stages ${SYNTH_STAGES:-0}"
  echo "set keep_modules {${SYNTH_KEEP_MODULES:-}}"
  echo "set cache_dir {${SYNTH_CACHE:-$out_dir/cache}}"
  echo "set out_dir {$out_dir}"
} >"$settings"

echo "synth: $SYNTH_TOP from $SYNTH_FILELIST (${#sources[@]} sources)"
# Remove the outputs of an earlier run, so that none of them outlives a failed one
rm -f "$out_dir/synth.run.json" "$out_dir/$SYNTH_TOP.v" "$out_dir"/{results,cells,cells_by_module,estimate_paths}.rpt \
  "$out_dir/registers.tsv"
set +e
gatesyn --run-record "$out_dir/synth.run.json" "$tools_dir/synth.tcl" "$settings" \
  >"$out_dir/synth.log" 2>&1
status=$?
set -e
grep -E '^(ERROR|Note: \[FLOW-04[012]\])' "$out_dir/synth.log" || true
if [[ $status -ne 0 ]]; then
  tail -20 "$out_dir/synth.log"
  echo "synth: synthesis failed with status $status"
  exit $status
fi
if [[ ! -s $out_dir/$SYNTH_TOP.v ]]; then
  echo "synth: FAILED, synthesis wrote no netlist $out_dir/$SYNTH_TOP.v"
  exit 1
fi
echo "synth: netlist $out_dir/$SYNTH_TOP.v"
