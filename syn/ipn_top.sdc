# Ipatinga-NTB timing constraints, one clock for both ports and management

set clock_period 2353
set clock_port clk

# Port budgets
# The PCIe controllers and the AXI4-Lite master launch and capture their
# port signals from registers, so the outside gets 30% of the period.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Setup uncertainty holds jitter and the skew that is unknown before the clock
# tree exists. A hold check compares two edges of the same cycle, so it only
# needs a margin for the skew the tree leaves.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]

# Port clock
# The controllers' and the AXI master's port registers hang on the same clock
# tree as ours, so we time the ports against a copy of the clock that arrives
# with the insertion delay we expect of the tree. Before the tree is built the
# core clock gets the same figure as ideal latency, which the propagated clock
# replaces once the tree exists.
set tree_latency 500
create_clock -name port_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_latency $tree_latency [get_clocks core_clk]
set_clock_uncertainty -setup 50 [get_clocks port_clk]
set_clock_uncertainty -hold 10 [get_clocks port_clk]

# Data ports
# The three resets get no delay before placement because their buffer trees
# are not built yet, so any figure for them would only be noise. They are
# timed once layout has inserted the trees.
set data_inputs [all_inputs -no_clocks]
foreach reset {rst_n host_rst_n secure_rst_n} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $reset]]
}

set_input_delay -clock port_clk -max $input_max $data_inputs
set_input_delay -clock port_clk -min $input_min $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min $output_min [all_outputs]
