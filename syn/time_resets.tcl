# Placement has buffered the reset nets by now, so the false paths that
# bnl_unit.sdc set on the reset ports are taken off again.
set reset_ports [get_ports -quiet {rst rst_core rst_bus port_rst}]
if {[llength $reset_ports]} {
  unset_path_exceptions -from $reset_ports
  puts "Reset ports timed from here on: [llength $reset_ports]"
}
