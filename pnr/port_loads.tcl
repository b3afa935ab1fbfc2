# Port drive and load check, sourced by the sign-off and by the check of the synthesized netlist.
# An input that switches with no transition or an output that drives nothing leaves the
# top-level wire and the partners' pins out of the port slacks, so every port is counted.

proc report_port_loads {} {
  set undriven 0
  foreach port [all_inputs] {
    if {[get_property $port slew_max_rise] <= 0 || [get_property $port slew_max_fall] <= 0} {
      puts "undriven input [get_full_name $port]"
      incr undriven
    }
  }
  set unloaded 0
  foreach port [all_outputs] {
    set load [expr {[sta::port_ext_pin_cap $port max] + [sta::port_ext_wire_cap $port max]}]
    if {$load <= 0} {
      puts "unloaded output [get_full_name $port]"
      incr unloaded
    }
  }
  puts "@@ undriven_inputs $undriven"
  puts "@@ unloaded_outputs $unloaded"
}
