+incdir+dv/unit/builder
+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_overflow_groups.v
rtl/ipn_posted_queue.v
rtl/ipn_tx_header.v
rtl/ipn_tx_return_queue.v
rtl/ipn_tx_posted_cut.v
rtl/ipn_tx_cpl_credit.v
rtl/ipn_tx_arbiter.v
rtl/ipn_tx_builder.v
-f dv/macros/macros.f
dv/checkers/ipn_posted_queue_checker.sv
dv/checkers/ipn_tx_arbiter_checker.sv
dv/checkers/ipn_tx_builder_checker.sv
