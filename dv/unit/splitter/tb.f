+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_np_queue.v
rtl/ipn_splitter.v
-f dv/macros/macros.f
dv/checkers/ipn_np_queue_checker.sv
dv/checkers/ipn_splitter_checker.sv
dv/coverage/ipn_cov_splitter.sv
dv/unit/splitter/tb.sv
