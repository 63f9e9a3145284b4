# Words: BUILD OUT_DIR THREADS [KEPT_MODULE ..]
# SYNTH_TOP synthesizes one unit alone, with the modules of SYNTH_BOXES as black
# boxes, and SYNTH_STAGES names a folder for the stages.
lassign $argv build out threads
set kept [lrange $argv 3 end]
proc setting {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return ""
}
set top [setting SYNTH_TOP]
if {$top eq ""} {
  set top bnl_top
}
set boxes [setting SYNTH_BOXES]
set stages [setting SYNTH_STAGES]
set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# The standard cells come first because they set the time unit, the macros last.
foreach name {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
  SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $libs/asap7sc7p5t_$name.lib.gz
}
read_liberty $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32
  fakeram7_2048x39 fakeregfile_128x64} {
  read_liberty $libs/$macro.lib
}

# SOURCES
proc read_file_list {path} {
  set handle [open $path]
  set words [regsub -all {//[^\n]*} [read $handle] {}]
  close $handle
  set files {}
  set defines {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lassign [read_file_list [lindex $words $i]] more_files more_defines
      lappend files {*}$more_files
      lappend defines {*}$more_defines
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "file list $path: option $word is not handled"
    } else {
      lappend files $word
    }
  }
  return [list $files $defines]
}

lassign [read_file_list rtl/build/$build.f] files defines
lappend files rtl/common/bnl_ram_sp_macro.sv rtl/common/bnl_ram_1r1w_macro.sv
set define_args {}
foreach define [concat BNL_MACRO_RAMS $defines] {
  lappend define_args -define $define
}
if {$top eq "bnl_top"} {
  read_rtl -top bnl_top {*}$define_args {*}$files
} else {
  set box_args {}
  foreach box $boxes {
    lappend box_args -blackbox $box
  }
  read_rtl -top $top {*}$box_args -boxes_by_parameters {*}$define_args {*}$files
}
if {[llength $kept]} {
  set_keep_hierarchy -ports {*}$kept
}

# SETTINGS
set_thread_count $threads
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
if {$top eq "bnl_top"} {
  read_sdc syn/bnl_top.sdc
} else {
  read_sdc syn/bnl_unit.sdc
}

# The stages guide the equivalence checker and leave the netlist as it is.
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format end > $out/worst.txt
report_checks -path_count 1 > $out/worst_path.txt
set clocks {clk_core lan_a_clk lan_b_clk interlink_clk}
if {$top ne "bnl_top"} {
  set clocks clk_core
}
foreach clock $clocks {
  report_checks -to [get_clocks $clock] -path_count 5 > $out/clock_$clock.txt
}

# Every path from an input pin to an output pin, which the ports' budgets
# cannot hold after layout
report_checks -from [all_inputs] -to [all_outputs] -path_count 50 -format end > $out/pin_to_pin.txt

write_netlist $out/$top.v
