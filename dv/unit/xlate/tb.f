+incdir+rtl
rtl/ipn_xlate_lut.v
rtl/ipn_xlate_ranges.v
rtl/ipn_xlate_decide.v
rtl/ipn_xlate.v
rtl/ipn_local_cpl.v
dv/checkers/ipn_xlate_checker.sv
dv/checkers/ipn_local_cpl_checker.sv
dv/unit/xlate/xlate_harness.sv
dv/unit/xlate/tb.sv
