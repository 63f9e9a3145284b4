# Clocks
# ASAP7 libraries are in picoseconds and femtofarads.
set core_period 1739
set port_period 6400

create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name lan_a_clk -period $port_period [get_ports lan_a_clk]
create_clock -name lan_b_clk -period $port_period [get_ports lan_b_clk]
create_clock -name interlink_clk -period $port_period [get_ports interlink_clk]

# Crossings
# The four domains meet only through the synchronizer wrappers and the
# Gray-coded FIFOs, and hold is not checked across domains. A Gray pointer can
# step on consecutive core edges, so the bits of one step must all arrive within
# one core period of each other. Every crossing path is held to half a core
# period, which leaves the other half for the skew of the sending clock tree.
set crossing_limit [expr {$core_period / 2.0}]
set clocks {clk_core lan_a_clk lan_b_clk interlink_clk}
foreach from $clocks {
  foreach to $clocks {
    if {$from == $to} continue
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $crossing_limit
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# Core-side ports: AXI4-Lite, both AXI4-Stream directions, resets and interrupt
set core_inputs [get_ports {
  s_axil_awaddr* s_axil_awprot* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid
  s_axil_bready s_axil_araddr* s_axil_arprot* s_axil_arvalid s_axil_rready
  s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tuser* s_axis_tvalid m_axis_tready
  rst_core rst_bus
}]
set core_outputs [get_ports {
  s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready s_axil_rdata*
  s_axil_rresp* s_axil_rvalid s_axis_tready m_axis_tdata* m_axis_tkeep* m_axis_tlast
  m_axis_tuser* m_axis_tvalid irq
}]
set_input_delay -clock clk_core -max [expr 0.40 * $core_period] $core_inputs
set_input_delay -clock clk_core -min [expr 0.05 * $core_period] $core_inputs
set_output_delay -clock clk_core -max [expr 0.40 * $core_period] $core_outputs
set_output_delay -clock clk_core -min [expr 0.00 * $core_period] $core_outputs

# XGMII ports, each on its own clock
foreach port {lan_a lan_b interlink} {
  set inputs [get_ports -quiet "${port}_rxd* ${port}_rxc* ${port}_rst"]
  set outputs [get_ports -quiet "${port}_txd* ${port}_txc*"]
  set_input_delay -clock ${port}_clk -max [expr 0.40 * $port_period] $inputs
  set_input_delay -clock ${port}_clk -min [expr 0.05 * $port_period] $inputs
  set_output_delay -clock ${port}_clk -max [expr 0.40 * $port_period] $outputs
  set_output_delay -clock ${port}_clk -min [expr 0.00 * $port_period] $outputs
}

set_load 5.0 [all_outputs]
