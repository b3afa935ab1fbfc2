dv/coverage/ipn_cov_pkg.sv
dv/coverage/ipn_cov_top.sv
dv/coverage/ipn_cov_commit.sv
dv/coverage/ipn_cov_timeout.sv
dv/coverage/ipn_cov_tag_pool.sv
dv/coverage/ipn_cov_splitter.sv
dv/coverage/ipn_cov_read_path.sv
dv/coverage/ipn_cov_posted_queue.sv
dv/coverage/ipn_cov_dir.sv
dv/coverage/ipn_cov_np_hold.sv
dv/coverage/ipn_cov_audit_log.sv
dv/coverage/ipn_cov_tx_arbiter.sv
dv/coverage/ipn_cov_tracker.sv
