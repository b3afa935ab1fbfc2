dv/checkers/ipn_rx_records_checker.sv
dv/checkers/ipn_rx_parser_checker.sv
dv/checkers/ipn_rx_credit_checker.sv
dv/checkers/ipn_xlate_checker.sv
dv/checkers/ipn_posted_queue_checker.sv
dv/checkers/ipn_local_cpl_checker.sv
dv/checkers/ipn_tx_arbiter_checker.sv
dv/checkers/ipn_tx_builder_checker.sv
dv/checkers/ipn_ctrl_regs_checker.sv
dv/checkers/ipn_shadow_set_checker.sv
dv/checkers/ipn_err_contain_checker.sv
dv/checkers/ipn_np_queue_checker.sv
dv/checkers/ipn_splitter_checker.sv
dv/checkers/ipn_tracker_checker.sv
dv/checkers/ipn_tag_pool_checker.sv
dv/checkers/ipn_cpl_timeout_checker.sv
dv/checkers/ipn_cpl_return_checker.sv
dv/checkers/ipn_read_path_checker.sv
dv/checkers/ipn_doorbell_checker.sv
dv/checkers/ipn_scratchpad_checker.sv
dv/checkers/ipn_audit_log_checker.sv
dv/checkers/ipn_commit_seq_checker.sv
dv/checkers/ipn_np_hold_checker.sv
dv/checkers/ipn_top_checker.sv
dv/checkers/ipn_top_checker_bind.sv
