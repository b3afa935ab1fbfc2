# Synthesis margin, read by synthesis alone on top of ipn_top.sdc
# Synthesis keeps no margin of its own and leaves a path alone once it meets the clock, so
# any slack beyond zero comes out by chance. We ask for 10% of the period (235 ps) on every
# setup path on top of the 50 ps uncertainty. The reports and the layout time against
# ipn_top.sdc alone.
set_clock_uncertainty -setup 285 [get_clocks {core_clk port_clk}]
