+incdir+rtl
rtl/ipn_doorbell.v
rtl/ipn_scratchpad.v
dv/checkers/ipn_doorbell_checker.sv
dv/checkers/ipn_scratchpad_checker.sv
dv/unit/doorbell/doorbell_model.sv
dv/unit/doorbell/tb.sv
