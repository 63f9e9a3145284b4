#!/usr/bin/env bash
# Simulation of a synthesized netlist of bnl_top with the ASAP7 cell models.
# Usage: tools/gate.sh BUILD NETLIST OUT_DIR
set -euo pipefail
build=${1:-default}
netlist=${2:-build/synth/$build/bnl_top.v}
out=${3:-build/gate/$build}
cells=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}/platforms/asap7/verilog/stdcell
[ -s "$netlist" ] || { echo "gate: no netlist at $netlist (run the synthesis target first)"; exit 1; }
mkdir -p "$out"

# Sizes of the build, the package the testbench imports, the netlist, the cell
# and macro models.
sources=($(grep '^+define+' "rtl/build/$build.f") rtl/pkg/bnl_pkg.sv "$netlist")
sources+=("$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" -f dv/gate/gate.f)

status=0
run() {
  local name=$1
  shift
  local log="$out/$name.log"
  local started=$SECONDS
  if poppy sim -nospecify "${sources[@]}" "$@" > "$log" 2>&1 && grep -qx 'BNL_TEST_PASS' "$log"; then
    echo "PASS $name $((SECONDS - started)) s"
  else
    echo "FAIL $name $((SECONDS - started)) s, see $log"
    status=1
  fi
  grep '^BNL_MEASURE\|^BNL_INFO unknown' "$log" | sed 's/^/    /' || true
}

# The testbench's cover binds and its counter backdoor reach into the RTL
# hierarchy, which the netlist does not keep, so they are left out.
grep -v 'bnl_tb_cover\|BNL_TB_BACKDOOR' dv/top/bnl_tb.f > "$out/bnl_tb.f"

run gate_reset dv/gate/bnl_gate_reset_tb.sv --top bnl_gate_reset_tb --seed 1
for test in top_lan_to_interlink top_interlink_to_lans; do
  mkdir -p "$out/gate_$test"
  run "gate_$test" -f "$out/bnl_tb.f" --top bnl_tb --seed 11 "+test=$test" "+bnl_out_dir=$out/gate_$test"
done
exit $status
