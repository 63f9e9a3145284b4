#!/usr/bin/env bash
# Elaboration check of one build, as simulated and as synthesized with the RAM macros.
# Usage: tools/elab.sh BUILD OUT_DIR
set -euo pipefail
build=${1:?usage: tools/elab.sh BUILD OUT_DIR}
out=${2:-build/elab/$build}
libs=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}/platforms/asap7/lib/NLDM
mkdir -p "$out"

# Warnings after which simulation and the netlist can differ. tools/README.rst
# gives the reason for each group.
fatal_codes=(
  SV-222 SV-228 SV-239 SV-253 SV-257 SV-258 SV-259 SV-266 SV-290 SV-291
  SV-028 SV-048 SV-052 SV-054 SV-055 SV-057 SV-252 SV-272 SV-273 SV-274 SV-275
  SV-053 SV-224 SV-247 SV-248
  SV-217 SV-234 SV-236 SV-250 SV-254 SV-268 SV-276 SV-295
  SV-032 SV-036 SV-041 SV-059 SV-235 SV-260 SV-278 SV-214 SV-237
)

# RTL AS SIMULATED
status=0
gatesyn lint --top bnl_top --rules chip --no-latches --blackbox bnl_clock_gate \
  -f "rtl/build/$build.f" > "$out/lint.log" 2>&1 || status=$?
cat "$out/lint.log"
if [ "$status" -ne 0 ]; then
  echo "elab: the lint of build $build ended with status $status" >&2
  exit 1
fi

# RTL AS SYNTHESIZED, WITH THE RAM MACROS
macro_args=()
for macro in fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_2048x39 fakeregfile_128x64; do
  macro_args+=(--lib "$libs/$macro.lib")
done
gatesyn elab --top bnl_top "${macro_args[@]}" --blackbox bnl_clock_gate -o "$out/bnl_top_elab.sv" \
  +define+BNL_MACRO_RAMS -f "rtl/build/$build.f" rtl/common/bnl_ram_sp_macro.sv \
  rtl/common/bnl_ram_1r1w_macro.sv > "$out/macros.log" 2>&1 || status=$?
cat "$out/macros.log"
if [ "$status" -ne 0 ]; then
  echo "elab: the macro read of build $build ended with status $status" >&2
  exit 1
fi

# WARNINGS MADE FATAL
pattern="^(Warning|Note|ERROR): \[($(IFS='|'; echo "${fatal_codes[*]}"))(/[^]]*)?\]"
if grep -E -h "$pattern" "$out/lint.log" "$out/macros.log"; then
  echo "elab: build $build has the warnings above, after which simulation and the netlist can differ" >&2
  exit 1
fi
