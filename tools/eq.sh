#!/usr/bin/env bash
# Usage: tools/eq.sh PNR_DIR NAME:MODULE[:PARAMETER=VALUE,..[:BOX,..]] ..
# NAME is the run of make pnr in PNR_DIR/NAME, MODULE its top in the routed netlist.
# The modules named as BOX are black boxes of the reference. Their instances
# were left out of the unit, and PNR_DIR/NAME/NAME_assembled.v puts them back
# around the routed netlist.
set -uo pipefail
pnr=$(readlink -f "${1:?place-and-route folder}")
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
root=$(readlink -f "$PWD")
wall=${EQ_WALL_SECONDS:-2400}
threads=${EQ_THREADS:-2}
reset_cycles=${EQ_RESET_CYCLES:-0}
unset_registers=${EQ_UNSET_REGISTERS:-}
mode=${EQ_MODE:-replace}
build=${EQ_BUILD:-pnr}
unreset_list=${EQ_UNRESET_LIST:-syn/unreset_registers.txt}
output_list=${EQ_OUTPUT_LIST:-syn/eq_reset_outputs.txt}
hints=${EQ_HINTS:-}
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
cells="$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
macros=""
for macro in fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_128x64; do
  macros="$macros $libs/$macro.lib"
done
out_dir=$root/${EQ_OUT:-build/eq}
summary=$out_dir/summary.txt
mkdir -p "$out_dir"
status=0

quoted_list() {
  local out="" item
  for item in "$@"; do out="$out${out:+, }'$item'"; done
  echo "[$out]"
}

for unit in "$@"; do
  IFS=: read -r name module parameters boxes <<< "$unit"
  rtl_module=${module%%__*}
  work=$out_dir/$name${parameters:+_${parameters//[=,]/_}}
  netlist=$pnr/$name/results/asap7/$name/base/6_final.v
  rm -rf "$work"
  mkdir -p "$work/in"

  # RTL reference at the place-and-route sizes, the RAM macros as boxes
  parameter_args=()
  for parameter in ${parameters//,/ }; do
    parameter_args+=(-G "$parameter")
  done
  macro_args=()
  for lib in $macros; do
    macro_args+=(--lib "$lib")
  done
  for box in ${boxes//,/ }; do
    macro_args+=(--blackbox "$box")
  done
  if ! gatesyn ref --top "$rtl_module" "${parameter_args[@]}" -D BNL_MACRO_RAMS -f "rtl/build/$build.f" \
    rtl/common/bnl_ram_sp_macro.sv rtl/common/bnl_ram_1r1w_macro.sv "${macro_args[@]}" \
    --findings "$work/findings.txt" -o "$work/in/ref.v" > "$work/ref.log" 2>&1; then
    echo "$unit FAIL reference not written, see $work/ref.log" | tee -a "$summary"
    status=1
    continue
  fi

  # Clocks and resets by port name
  inputs=$(sed -n "/^module $rtl_module(/,/^endmodule/p" "$work/in/ref.v" |
    sed -nE 's/^\s*input\s+(\[[^]]*\]\s*)?(\S+)\s*;.*/\2/p')
  clocks=($(grep -E '^(clk|clk_\w+|\w+_clk)$' <<< "$inputs"))
  resets=($(grep -E '^(rst|rst_\w+|\w+_rst)$' <<< "$inputs"))
  if [ ${#clocks[@]} -eq 0 ]; then
    echo "$unit FAIL no clock input found" | tee -a "$summary"
    status=1
    continue
  fi
  reset_map=""
  for reset in "${resets[@]}"; do reset_map="$reset_map${reset_map:+, }$reset: 1"; done

  # Registers without reset, each on the list of data registers
  if [ "$mode" = reset ]; then
    mkdir -p "$work/list/in"
    cp "$work/in/ref.v" "$work/in/ref.v.boxes" "$work/list/in/"
    {
      echo "input_paths:"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "verilog_design1_top: '$rtl_module'"
      echo "verilog_design2_top: '$rtl_module'"
      echo "liberty_files: $(quoted_list $macros)"
      echo "mode: reset"
      echo "reset: {$reset_map}"
      echo "reset_cycles: $reset_cycles"
      echo "golden_x: free"
      echo "coarse_cells: true"
      echo "clock: $(quoted_list "${clocks[@]}")"
    } > "$work/list/job.yaml"
    if ! (cd "$work/list" && eqcheck resets --config job.yaml --design 1 > resets.txt 2> resets.log); then
      echo "$unit FAIL registers without reset not listed by the tool, see $work/list/resets.log" |
        tee -a "$summary"
      status=1
      continue
    fi
    python3 tools/eq_unreset.py "$work/in/ref.v" "$work/list/resets.txt" "$unreset_list" "$rtl_module" \
      "$work/registers.txt" > "$work/unreset.txt"
    list_status=$?
    if [ $list_status -ne 0 ]; then
      echo "$unit FAIL registers without reset: $(head -c 400 "$work/unreset.txt" | paste -sd ';')" |
        tee -a "$summary"
      status=1
      continue
    fi
  fi

  if [ ! -f "$netlist" ]; then
    echo "$unit FAIL no routed netlist $netlist" | tee -a "$summary"
    status=1
    continue
  fi

  # Routed netlist without physical-only cells
  # One pattern over the whole file took minutes on the decision pipeline, so this
  # goes line by line.
  awk '/^[ \t]*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*[ \t]/ { skip = 1 }
    !skip { print }
    skip && /\);/ { skip = 0 }' "$netlist" > "$work/in/net.v"
  candidate_netlists="'in/net.v'"
  candidate_top=$module

  # Boxes put back around the routed netlist, each under the name that the
  # reference gives the box of its instance
  if [ -n "$boxes" ]; then
    assembled=$pnr/$name/${name}_assembled.v
    if [ ! -f "$assembled" ]; then
      echo "$unit FAIL no $assembled" | tee -a "$summary"
      status=1
      continue
    fi
    cp "$assembled" "$work/in/assembled.v"
    box_pattern=$(sed 's/,/|/g' <<< "$boxes")
    renamed=0
    matched=0
    # An escaped instance name (\g_port[0].u_port) is taken literally, and is
    # followed by two spaces in both files.
    while read -r box instance; do
      pattern=$(sed -E 's/[][\\.^$*+?(){}|/]/\\&/g' <<< "$instance")
      replacement=$(sed -E 's/[\\&/]/\\&/g' <<< "$instance")
      sed -i -E "s/^  ($box_pattern)(__[A-Za-z0-9_]+)? $pattern +\(/  $box $replacement (/" "$work/in/assembled.v"
      renamed=$((renamed + 1))
      if [ "$(grep -cE "^  $box $pattern +\(" "$work/in/assembled.v")" -eq 1 ]; then
        matched=$((matched + 1))
      fi
    done < <(sed -nE "s/^\s*(($box_pattern)(__[A-Za-z0-9_]+)?)\s+(\S+)\s*\(.*/\1 \4/p" "$work/in/ref.v")
    left=$(grep -cE "^  ($box_pattern)(__[A-Za-z0-9_]+)? \S+ +\(" "$work/in/assembled.v")
    if [ "$renamed" -eq 0 ] || [ "$left" -ne "$renamed" ] || [ "$matched" -ne "$renamed" ]; then
      echo "$unit FAIL $renamed boxes in the reference, $left in $assembled, $matched of them matched" |
        tee -a "$summary"
      status=1
      continue
    fi
    candidate_netlists="'in/net.v', 'in/assembled.v'"
    candidate_top=${module}_assembled
  fi
  # Synthesis stages as hints. They steer the search only, and are linked below
  # the work folder, as the tool reads no input outside it.
  if [ -n "$hints" ]; then
    if ! compgen -G "$hints/ladder.txt*" > /dev/null; then
      echo "$unit FAIL no synthesis stages in $hints" | tee -a "$summary"
      status=1
      continue
    fi
    cp -al "$(readlink -f "$hints")" "$work/in/hints" 2>/dev/null || cp -r "$(readlink -f "$hints")" "$work/in/hints"
  fi

  golden_files="'in/ref.v', 'in/ref.v.boxes'"
  candidate_files="$candidate_netlists, 'in/ref.v.boxes'"
  golden_top=$rtl_module

  # From reset, each side is wrapped in a view whose data outputs read as zero
  # while their valid is low, as the interface leaves them open then.
  if [ "$mode" = reset ]; then
    if ! python3 tools/eq_view.py "$work/in/ref.v" "$rtl_module" "$rtl_module" "$output_list" \
      "$work/in/view_ref.v" > "$work/view.txt" ||
      ! python3 tools/eq_view.py "$work/in/ref.v" "$rtl_module" "$candidate_top" "$output_list" \
      "$work/in/view_net.v" >> "$work/view.txt"; then
      echo "$unit FAIL view of the outputs not written: $(paste -sd ';' "$work/view.txt")" | tee -a "$summary"
      status=1
      continue
    fi
    golden_files="'in/ref.v', 'in/view_ref.v', 'in/ref.v.boxes'"
    candidate_files="$candidate_netlists, 'in/view_net.v', 'in/ref.v.boxes'"
    golden_top=${rtl_module}_view
    candidate_top=${rtl_module}_view
  fi

  # Job
  {
    echo "input_paths:"
    echo "  - [$golden_files]"
    echo "  - [$candidate_files]"
    echo "verilog_design1_top: '$golden_top'"
    echo "verilog_design2_top: '$candidate_top'"
    echo "liberty_files: $(quoted_list $cells $macros)"
    # Mode replace: every power-up of the netlist must act as some power-up of the RTL,
    # and resets are free inputs like any other. Mode reset starts both from the resets,
    # and reports differences at data registers that no reset sets and that synthesis
    # tied to a constant or merged, so its first difference is written as waves.
    echo "mode: $mode"
    if [ "$reset_cycles" -gt 0 ] && [ -n "$reset_map" ]; then
      echo "reset: {$reset_map}"
      echo "reset_cycles: $reset_cycles"
      echo "settle_on: each_clock"
    fi
    # Registers that no reset sets may take any value the netlist shows, as the
    # list above holds only data registers, read under a valid that is reset.
    # EQ_UNSET_REGISTERS sets the same key after reset rounds in mode replace.
    if [ "$mode" = reset ]; then
      echo "unset_registers: chosen_after_reset"
      echo "trace_vcd: difference.vcd"
    elif [ -n "$unset_registers" ]; then
      echo "unset_registers: $unset_registers"
    fi
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: $(quoted_list "${clocks[@]}")"
    # Several clocks leave pulses on clocks and crossings unchecked.
    [ ${#clocks[@]} -gt 1 ] && echo "control_rule: off"
    [ -n "$hints" ] && echo "hints: ['in/hints']"
    echo "threads: $threads"
    echo "budget_wall_s: $wall"
    echo "report_json: report.json"
    echo "log_file: eq.log"
  } > "$work/job.yaml"

  # Proof, with a guard in case the budget is not kept
  start=$(date +%s)
  (cd "$work" && timeout $((wall + 120)) eqcheck --config job.yaml > run.log 2>&1)
  exit_code=$?
  seconds=$(( $(date +%s) - start ))
  verdict=$(grep -m1 'Verdict:' "$work/run.log" | sed 's/.*Verdict: //')
  if [ $exit_code -eq 0 ]; then
    result=PASS
  else
    result=FAIL
    status=1
    [ $exit_code -eq 124 ] && verdict="time-out after $seconds s"
  fi
  stamp="netlist $(sha256sum < "$work/in/net.v" | cut -c1-12) of $(date -u -r "$netlist" +%H:%M)"
  [ -n "$hints" ] && stamp="$stamp, hints $hints"
  [ "$mode" = reset ] && stamp="$stamp, $(sed -n 's/.*; \([0-9]* registers with unset bits\).*/\1 listed/p' "$work/unreset.txt"), $(head -1 "$work/view.txt")"
  echo "$unit $result mode $mode exit $exit_code ${seconds} s, $stamp: ${verdict:-no verdict line}" | tee -a "$summary"
done
exit $status
