# Clocks
# ASAP7 libraries are in picoseconds and femtofarads. Every unit of bnl_top runs
# on clk (or clk_core) alone, but for the ports, which add port_clk, and the
# top's own logic, which has the three port clocks of bnl_top.
set core_period 1739
set port_period 6400

set core_clock_port [get_ports -quiet {clk clk_core}]
create_clock -name clk_core -period $core_period $core_clock_port

# Port clocks with the ports of their domain. The top's unit-side ports are
# named after the port instance whose xgmii or port_rst pin they meet.
set port_domains {
  port_clk {xgmii_* port_rst}
  lan_a_clk {lan_a_rxd* lan_a_rxc* lan_a_rst lan_a_txd* lan_a_txc*
    g_port_0_u_port_xgmii_* g_port_0_u_port_port_rst}
  lan_b_clk {lan_b_rxd* lan_b_rxc* lan_b_rst lan_b_txd* lan_b_txc*
    g_port_1_u_port_xgmii_* g_port_1_u_port_port_rst}
  interlink_clk {interlink_rxd* interlink_rxc* interlink_rst interlink_txd* interlink_txc*
    g_port_2_u_port_xgmii_* g_port_2_u_port_port_rst}
}
set port_clocks {}
set port_clock_ports {}
foreach {clock patterns} $port_domains {
  set clock_port [get_ports -quiet $clock]
  if {[llength $clock_port]} {
    create_clock -name $clock -period $port_period $clock_port
    lappend port_clocks $clock
    lappend port_clock_ports {*}$clock_port
  }
}
set top_clocks [lsearch -all -inline -not -exact $port_clocks port_clk]

# Crossings
# The domains meet only through the synchronizer wrappers and the Gray-coded
# FIFOs, and every crossing path is held to half a core period, as in
# bnl_top.sdc. Hold is not checked across them.
if {[llength $port_clocks]} {
  set crossing_limit [expr {$core_period / 2.0}]
  set clocks [concat clk_core $port_clocks]
  foreach from $clocks {
    foreach to $clocks {
      if {$from eq $to} continue
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $crossing_limit
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Ports
# A unit port meets another unit, so it gets the budget of a pin of bnl_top:
# 40% of the period on either side, and no hold margin beyond 5% at the inputs.
# The pins of bnl_top itself get the same figures from bnl_top.sdc.
set clock_ports [concat $core_clock_port $port_clock_ports]
set port_side {}
foreach clock $port_clocks {
  lappend port_side {*}[get_ports -quiet [dict get $port_domains $clock]]
}
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0 && [lsearch -exact $port_side $port] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $port_side $port] < 0} {
    lappend core_outputs $port
  }
}
set_input_delay -clock clk_core -max [expr 0.40 * $core_period] $core_inputs
set_input_delay -clock clk_core -min [expr 0.05 * $core_period] $core_inputs
set_output_delay -clock clk_core -max [expr 0.40 * $core_period] $core_outputs
set_output_delay -clock clk_core -min [expr 0.00 * $core_period] $core_outputs

foreach clock $port_clocks {
  set port_inputs {}
  set port_outputs {}
  foreach port [get_ports -quiet [dict get $port_domains $clock]] {
    if {[get_property $port direction] eq "input"} {
      lappend port_inputs $port
    } else {
      lappend port_outputs $port
    }
  }
  set_input_delay -clock $clock -max [expr 0.40 * $port_period] $port_inputs
  set_input_delay -clock $clock -min [expr 0.05 * $port_period] $port_inputs
  set_output_delay -clock $clock -max [expr 0.40 * $port_period] $port_outputs
  set_output_delay -clock $clock -min [expr 0.00 * $port_period] $port_outputs
}

set_load 5.0 [all_outputs]

# Resets
# A reset port reaches most registers of the unit over one unbuffered net until
# placement repairs it, so it is left out of timing until clock tree synthesis.
# syn/time_resets.tcl times it again from there to the end of the flow. The
# reset pins of bnl_top each feed one register, so they keep their budget
# throughout, as in bnl_top.sdc.
set reset_ports [get_ports -quiet {rst rst_core rst_bus port_rst}]
if {[llength $reset_ports] && ![llength $top_clocks]} {
  set_false_path -from $reset_ports
}
