#!/usr/bin/env bash
# Usage: tools/pnr.sh NETLIST NAME:MODULE ..
# Each unit is cut out of the hierarchical netlist and taken through the
# OpenROAD flow scripts on laypnr, then its reports are checked.
set -uo pipefail
netlist=${1:?hierarchical netlist}
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
root=$PWD
status=0

for unit in "$@"; do
  name=${unit%%:*}
  module=${unit#*:}
  work=$root/build/pnr/$name
  rm -rf "$work"
  mkdir -p "$work"
  python3 tools/unit_netlist.py "$netlist" "$module" > "$work/$name.v" || { status=1; continue; }

  start=$(date +%s)
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    UNIT_MODULE="$module" UNIT_NAME="$name" UNIT_NETLIST="$work/$name.v" WORK_HOME="$work" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${NUM_CORES:-4}" finish > "$work/flow.log" 2>&1
  flow_status=$?
  echo "$(( $(date +%s) - start ))" > "$work/wall_seconds"
  echo "flow exit $flow_status" >> "$work/wall_seconds"

  python3 tools/pnr_check.py "$work" "$name" || status=1
done
exit $status
