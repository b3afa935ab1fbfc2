+incdir+rtl
rtl/ipn_rx_credit_count.v
rtl/ipn_rx_credit.v
dv/checkers/ipn_rx_credit_checker.sv
dv/unit/credit/tb.sv
