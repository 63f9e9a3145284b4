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

# CLOCKS
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.2f ps" [get_name $clock] [get_property $clock period]]
}

# CROSSINGS
# The port units have port_clk, and the top's own logic the three port clocks
# of bnl_top. Each endpoint gives its two worst paths, so that the worst arrival
# is not lost where the other edge of the data has the smaller setup time. The
# limit is written as none unless one max delay covers every path.
set clocks clk_core
foreach name {port_clk lan_a_clk lan_b_clk interlink_clk} {
  if {[llength [get_clocks -quiet $name]]} {
    lappend clocks $name
  }
}
set directions {}
foreach from $clocks {
  foreach to $clocks {
    if {$from ne $to} {
      lappend directions $from $to
    }
  }
}
if {[llength $directions]} {
  foreach corner $::env(CORNERS) {
    foreach {from to} $directions {
      set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
        -scenes $corner -group_path_count 1000000 -endpoint_path_count 2]
      set endpoints [dict create]
      set limits [dict create]
      set arrival none
      set slack none
      foreach end $ends {
        dict set endpoints [get_full_name [$end pin]] 1
        if {[$end is_path_delay]} {
          dict set limits [format %.2f [expr {[$end target_clk_time] * 1e12}]] 1
        } else {
          dict set limits none 1
        }
        set end_arrival [expr {[$end data_arrival_time] * 1e12}]
        set end_slack [expr {[$end slack] * 1e12}]
        if {$arrival eq "none" || $end_arrival > $arrival} {
          set arrival $end_arrival
        }
        if {$slack eq "none" || $end_slack < $slack} {
          set slack $end_slack
        }
      }
      set limit none
      if {[dict size $limits] == 1} {
        set limit [dict keys $limits]
      }
      if {$arrival ne "none"} {
        set arrival [format %.2f $arrival]
        set slack [format %.2f $slack]
      }
      puts $report [format "crossing %s %s->%s endpoints %d worst_arrival %s ps worst_slack %s ps limit %s ps" \
        $corner $from $to [dict size $endpoints] $arrival $slack $limit]
    }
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
