# Reset inputs, timed once placement has built their buffer trees

set reset_ports [get_ports {rst_n host_rst_n secure_rst_n}]
set clock_period [get_property [get_clocks port_clk] period]
set_input_delay -clock port_clk -max [expr {0.30 * $clock_period}] $reset_ports
set_input_delay -clock port_clk -min [expr {0.05 * $clock_period}] $reset_ports

# Same driver and top-level wire as the data inputs in the SDC
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_ports
set_load 9.5 $reset_ports
