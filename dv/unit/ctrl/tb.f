+incdir+rtl
-f dv/macros/macros.f
rtl/ipn_ram_1r1w.v
rtl/ipn_seg_tables.v
rtl/ipn_commit_seq.v
rtl/ipn_shadow_set.v
rtl/ipn_ctrl_read.v
rtl/ipn_ctrl_regs.v
rtl/ipn_event_queue.v
rtl/ipn_err_counters.v
rtl/ipn_err_port.v
rtl/ipn_err_contain.v
dv/checkers/ipn_commit_seq_checker.sv
dv/checkers/ipn_ctrl_regs_checker.sv
dv/checkers/ipn_shadow_set_checker.sv
dv/checkers/ipn_err_contain_checker.sv
dv/coverage/ipn_cov_pkg.sv
dv/coverage/ipn_cov_commit.sv
dv/unit/ctrl/tb.sv
