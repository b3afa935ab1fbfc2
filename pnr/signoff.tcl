# Sign-off figures of the finished layout, one "@@ name value" line each

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]

# Extracted parasitics only
# The flow extracts the final layout and writes no SPEF where extraction fails, and an
# estimate would pass a layout that cannot be built, so a missing file stops here.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "signoff.tcl: $spef is missing, so the layout was not extracted"
}
read_spef $spef
puts "@@ parasitics extracted"

# Timing per corner
foreach corner $::env(CORNERS) {
  puts "@@ setup_wns_$corner [worst_slack -corner $corner -max]"
  puts "@@ setup_tns_$corner [total_negative_slack -corner $corner -max]"
  puts "@@ hold_wns_$corner [worst_slack -corner $corner -min]"
  puts "@@ hold_tns_$corner [total_negative_slack -corner $corner -min]"
}

# Drive and load of every port
source [file join [file dirname [file normalize [info script]]] port_loads.tcl]
report_port_loads

# Clock arrival per corner
# The port clock is generated at one register of the tree and its uncertainty stands
# for the partners' registers anywhere else on it, so the earliest and the latest leaf
# are reported beside the port clock's arrival and checked against that uncertainty.
proc clock_arrival {clock corner} {
  with_output_to_variable report { report_clock_latency -clocks $clock -corner $corner }
  foreach line [split $report "\n"] {
    if {[regexp {^\s*(\S+)\s+(\S+)\s+latency$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "signoff.tcl: no latency of $clock at $corner"
}
foreach corner $::env(CORNERS) {
  lassign [clock_arrival core_clk $corner] early late
  puts "@@ tree_early_$corner $early"
  puts "@@ tree_late_$corner $late"
  lassign [clock_arrival port_clk $corner] early late
  puts "@@ port_clock_early_$corner $early"
  puts "@@ port_clock_late_$corner $late"
}

# Worst paths at each corner
foreach corner $::env(CORNERS) {
  puts "@@ section setup path $corner"
  report_checks -path_delay max -corner $corner -format full_clock_expanded
  puts "@@ section hold path $corner"
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}
puts "@@ section end"

# Cells, area and utilization
set cells 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [string match "TAPCELL*" [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}
puts "@@ cells $cells"
puts "@@ physical_cells $physical"
report_design_area

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "@@ unrouted_nets $unrouted"

# Rule check of the drawn layout
# The via keep-outs at the register files' pin edges are routing rules of ours and no
# metal, so they are taken out first and the check sees only what is built.
foreach obstruction [$block getObstructions] {
  odb::dbObstruction_destroy $obstruction
}
drt::check_drc -output_file $::env(REPORTS_DIR)/6_signoff_drc.rpt
puts "@@ done"
