+incdir+rtl
dv/checkers/ipn_top_checker.sv
dv/unit/topcheck/tb.sv
