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
# with the insertion delay of the tree. Before the tree is built, both clocks
# get the 500 ps we expect of it at the slow corner.
#
# In synthesis the copy is a virtual clock. The layout names the clock pin of
# one of our own port registers in PORT_CLOCK_PIN and generates the copy there,
# so once the tree is built the port clock follows it at every corner. A
# virtual clock keeps its 500 ps at the fast corner too, where our registers
# see the clock some 200 ps earlier, and output hold there would ask for that
# much delay that no partner needs. The register itself is then clocked by the
# copy, which has the same edges.
set tree_latency 500
set_clock_latency $tree_latency [get_clocks core_clk]
if {[info exists ::env(PORT_CLOCK_PIN)]} {
  set port_clock_pins [get_pins $::env(PORT_CLOCK_PIN)]
  if {[llength $port_clock_pins] != 1} {
    error "PORT_CLOCK_PIN $::env(PORT_CLOCK_PIN) names [llength $port_clock_pins] pins, not one"
  }
  create_generated_clock -name port_clk -source [get_ports $clock_port] \
    -master_clock [get_clocks core_clk] -divide_by 1 $port_clock_pins
  set_clock_latency $tree_latency [get_clocks port_clk]
} else {
  create_clock -name port_clk -period $clock_period
  set_clock_latency -source $tree_latency [get_clocks port_clk]
}

# The partners' registers can sit anywhere on the tree, earlier or later than
# ours, so the port paths keep 50 ps of uncertainty at hold as at setup. The
# layout's sign-off fails where a leaf of the tree lies further than that from
# the port clock's arrival.
set_clock_uncertainty -setup 50 [get_clocks port_clk]
set_clock_uncertainty -hold 50 [get_clocks port_clk]
set_clock_uncertainty -hold 50 -from [get_clocks port_clk] -to [get_clocks core_clk]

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

# Port loads
# The 30% budget covers the partners' registers and the top-level wire between us, but not
# the time that the wire and their pins add to our own drivers. We place every partner
# register 50 um of M4/M5 away, with four flop inputs behind each of our outputs. Figures
# are from the platform's layer RC and the RVT Liberty files (fF), taking the larger
# corner's:
#   wire     50 um x 0.19 fF/um (M4)                        9.5 fF
#   pins     4 x 0.62 fF (DFFHQNx1 D at FF, 0.52 at SS)     2.5 fF
#   output   wire + pins                                    12 fF
# Inputs are driven over the same wire by a BUFx2, the smallest buffer the platform uses.
# The cell is named without its library, so each corner times it with its own view. Its
# delay into the wire, about 30 ps at WC, comes on top of the input budget.
set port_wire_load 9.5
set port_pin_load 2.5
set port_driving_cell BUFx2_ASAP7_75t_R

set_driving_cell -lib_cell $port_driving_cell -pin Y $data_inputs
set_load $port_wire_load $data_inputs
set_load [expr {$port_wire_load + $port_pin_load}] [all_outputs]

# The clock arrives over the same wire from a BUFx4 at the end of the top-level tree. This
# only shapes the edge into our root buffer, once the clock is propagated. The resets get
# their driver with their delays once placement has buffered them, because a BUFx2 on a
# whole reset net would give a transition far past the library's limit, and the timer
# would carry it through every gate that the reset feeds.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [get_ports $clock_port]
set_load $port_wire_load [get_ports $clock_port]
