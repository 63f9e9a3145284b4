set netlist $::env(NETLIST)
set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES AND DESIGN
foreach name {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
  SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $libs/asap7sc7p5t_$name.lib.gz
}
read_liberty $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32
  fakeram7_2048x39 fakeregfile_128x64} {
  read_liberty $libs/$macro.lib
}
read_verilog $netlist
link_design bnl_top
read_sdc [file dirname [info script]]/bnl_top.sdc

# PATHS
# Every combinational path from an input pin to an output pin, timed or not,
# fails the check.
set paths [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained \
  -group_path_count 1000 -endpoint_path_count 1000]
if {[llength $paths]} {
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained -format short \
    -group_path_count 1000 -endpoint_path_count 1000
}
puts "pin-to-pin paths: [llength $paths]"
exit [expr {[llength $paths] > 0}]
