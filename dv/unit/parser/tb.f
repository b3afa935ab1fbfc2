+incdir+rtl
rtl/ipn_rx_records.v
rtl/ipn_rx_parser.v
rtl/ipn_rx_credit_count.v
rtl/ipn_rx_credit.v
dv/checkers/ipn_rx_records_checker.sv
dv/checkers/ipn_rx_parser_checker.sv
dv/checkers/ipn_rx_credit_checker.sv
dv/unit/parser/tb.sv
