# Synthesis and slow-corner timing of the top level

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

proc optional {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return ""
}

# Returns the sources and include folders of a file list, following -f
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set handle [open $path]
  set words [list]
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_file_list [lindex $words $index] sources includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [lrange [split $word "+"] 2 end] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "synth.tcl: $path: option $word is not handled"
    } else {
      lappend sources $word
    }
  }
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]

# Libraries
# The standard cells come first because the first file sets the time unit,
# and the macros' Liberty files count in nanoseconds.
foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
foreach lib [optional SYN_MACRO_LIBS] {
  read_liberty $lib
}
if {[optional SYN_DONT_USE] ne ""} {
  set_dont_use [optional SYN_DONT_USE]
}
set_thread_count [setting SYN_THREADS]

# Design
set sources [list]
set includes [list]
foreach list [setting SYN_FILELIST] {
  read_file_list $list sources includes
}
set options [list -top $top]
foreach folder $includes {
  lappend options -include $folder
}
foreach parameter [optional SYN_PARAMS] {
  lappend options -parameter $parameter
}
foreach define [optional SYN_DEFINES] {
  lappend options -define $define
}
read_rtl {*}$options {*}$sources

set_design_rules -same_polarity -no_loops
if {[optional SYN_RESETS] ne ""} {
  set_reset_inputs [optional SYN_RESETS]
}
link_design $top
read_sdc [setting SYN_SDC]

# The margin file tightens the constraints for synthesis alone. Reading the SDC again
# afterwards sets them back, so the reports time against the SDC as written.
set margin_sdc [optional SYN_MARGIN_SDC]
if {$margin_sdc ne ""} {
  read_sdc $margin_sdc
}

# The inner stages guide the equivalence check of the layout's netlist
if {[optional SYN_STAGES] ne ""} {
  synthesize -stages [optional SYN_STAGES]
} else {
  synthesize
}
if {$margin_sdc ne ""} {
  read_sdc [setting SYN_SDC]
}
write_verilog $out/$top.v

# Reports
puts "@@ cells [llength [get_cells *]]"
puts "@@ worst_slack [worst_slack -max]"
puts "@@ tns [total_negative_slack -max]"
report_design_area
stat

puts "@@ section worst"
report_checks -path_count 1

puts "@@ section endpoints, the worst 2000"
report_checks -format end -group_path_count 2000

# One full path for every top-level instance that holds an endpoint
# An instance inside a generate block of the top counts with its block (g_side[0].u_port),
# so that the instances of one block are reported apart.
set units [list]
foreach cell [get_cells *] {
  set parts [split [get_full_name $cell] .]
  if {[llength $parts] < 2} {
    continue
  }
  set unit [lindex $parts 0]
  if {[string match g_* $unit] && [llength $parts] > 2} {
    set unit "$unit.[lindex $parts 1]"
  }
  if {[lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
}
foreach unit [lsort $units] {
  set pins [get_pins -quiet $unit.*/*]
  if {[llength $pins] > 0} {
    puts "@@ unit $unit"
    report_checks -to $pins -path_count 1
  }
}
puts "@@ unit (outputs)"
report_checks -to [all_outputs] -path_count 1
puts "@@ end"
