# Drive and load of every port of the synthesized netlist, read with the sign-off's constraints

foreach lib $::env(PORT_CHECK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PORT_CHECK_NETLIST)
link_design $::env(PORT_CHECK_TOP)
read_sdc $::env(PORT_CHECK_SDC)
source [file join [file dirname [file normalize [info script]]] reset_timing.tcl]
source [file join [file dirname [file normalize [info script]]] port_loads.tcl]
report_port_loads
