# Reset inputs, timed once placement has built their buffer trees

set reset_ports [get_ports {rst_n host_rst_n secure_rst_n}]
set clock_period [get_property [get_clocks core_clk] period]
set_input_delay -clock core_clk -max [expr {0.30 * $clock_period}] $reset_ports
set_input_delay -clock core_clk -min [expr {0.05 * $clock_period}] $reset_ports
