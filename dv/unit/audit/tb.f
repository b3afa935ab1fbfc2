+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_event_queue.v
rtl/ipn_err_counters.v
rtl/ipn_err_port.v
rtl/ipn_err_contain.v
rtl/ipn_audit_log.v
-f dv/macros/macros.f
dv/checkers/ipn_err_contain_checker.sv
dv/checkers/ipn_audit_log_checker.sv
dv/unit/audit/tb.sv
