#!/usr/bin/env bash
# Usage: tools/synth.sh BUILD OUT_DIR [KEPT_MODULE ..]
set -euo pipefail
build=${1:?build name of rtl/build}
out=${2:?output folder}
shift 2
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
threads=${SYNTH_THREADS:-4}
mkdir -p "$out"

# Stages of an earlier run go first, so that none is taken for a hint of this one
if [ -n "${SYNTH_STAGES:-}" ]; then
  rm -rf "$SYNTH_STAGES"
fi

gatesyn tools/synth.tcl "$build" "$out" "$threads" "$@" 2>&1 | tee "$out/synth.log"

# Warnings that let simulation and the netlist differ are design defects.
grep -E '^Warning' "$out/synth.log" | sort | uniq -c | sort -rn > "$out/warnings.txt" || true
grep -E '^Note: \[FLOW-04[0-6]\]' "$out/synth.log" > "$out/summary.txt"
