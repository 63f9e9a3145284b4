#!/usr/bin/env bash
# Usage: tools/pnr.sh NETLIST NAME:MODULE[:APART,..] ..
# Each unit is cut out of the hierarchical netlist and taken through the
# OpenROAD flow scripts on laypnr, then its reports are checked. The instances
# of the modules after the second colon stay out of the unit, and their nets
# become its ports (NAME_assembled.v puts them back for make eq).
set -uo pipefail
netlist=${1:?hierarchical netlist}
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
root=$PWD
status=0

for unit in "$@"; do
  IFS=: read -r name module apart <<< "$unit"
  work=$root/build/pnr/$name
  rm -rf "$work"
  mkdir -p "$work"
  cut_args=()
  if [ -n "$apart" ]; then
    cut_args=(--apart ${apart//,/ } --assembled "$work/${name}_assembled.v")
  fi
  python3 tools/unit_netlist.py "$netlist" "$module" "${cut_args[@]}" > "$work/$name.v" || {
    echo "FAIL $name: netlist not cut"
    status=1
    continue
  }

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
