# Clocks
# ASAP7 libraries are in picoseconds and femtofarads. Every unit of bnl_top runs
# on clk (or clk_core) alone, but for the ports, which add port_clk.
set core_period 1739
set port_period 6400

set core_clock_port [get_ports -quiet {clk clk_core}]
set port_clock_port [get_ports -quiet port_clk]
create_clock -name clk_core -period $core_period $core_clock_port
if {[llength $port_clock_port]} {
  create_clock -name port_clk -period $port_period $port_clock_port

  # The two domains meet only through the synchronizer wrappers and the
  # Gray-coded FIFOs, and every crossing path is held to half a core period, as
  # in bnl_top.sdc. Hold is not checked across them.
  set crossing_limit [expr {$core_period / 2.0}]
  set_max_delay -ignore_clock_latency -from [get_clocks clk_core] -to [get_clocks port_clk] $crossing_limit
  set_max_delay -ignore_clock_latency -from [get_clocks port_clk] -to [get_clocks clk_core] $crossing_limit
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks port_clk]
  set_false_path -hold -from [get_clocks port_clk] -to [get_clocks clk_core]
}

# Ports
# A unit port meets another unit, so it gets the budget of a pin of bnl_top:
# 40% of the period on either side, and no hold margin beyond 5% at the inputs.
set clock_ports [concat $core_clock_port $port_clock_port]
set port_side [get_ports -quiet {xgmii_* port_rst}]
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

if {[llength $port_clock_port]} {
  set port_inputs [get_ports -quiet {xgmii_rx* port_rst}]
  set port_outputs [get_ports -quiet {xgmii_tx*}]
  set_input_delay -clock port_clk -max [expr 0.40 * $port_period] $port_inputs
  set_input_delay -clock port_clk -min [expr 0.05 * $port_period] $port_inputs
  set_output_delay -clock port_clk -max [expr 0.40 * $port_period] $port_outputs
  set_output_delay -clock port_clk -min [expr 0.00 * $port_period] $port_outputs
}

set_load 5.0 [all_outputs]

# Resets
# A reset port reaches most registers of the unit over one unbuffered net until
# placement repairs it, so it is left out of timing until clock tree synthesis.
# syn/time_resets.tcl times it again from there to the end of the flow.
set reset_ports [get_ports -quiet {rst rst_core rst_bus port_rst}]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
