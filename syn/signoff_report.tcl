set report [open $::env(REPORTS_DIR)/bnl_signoff.txt w]

# SLACK BY CORNER
# The figures go to one file, which tools/pnr_check.py reads.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    # The sta functions answer in seconds.
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $report [format "slack %s %s worst %.2f ps total %.2f ps" $corner $check $worst $total]
  }
}

# ROUTING
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted_nets"

# CELLS
# Fill, tap and decap cells are left out of the count.
set logic_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
    incr logic_cells
  }
}
puts $report "cells logic $logic_cells macros $macros"

# CONSTRAINT GAPS
# A port without a min or max delay, or an untimed data pin, shows up here.
close $report
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -loops >> $::env(REPORTS_DIR)/bnl_signoff.txt
