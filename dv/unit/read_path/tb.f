+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_np_queue.v
rtl/ipn_splitter.v
rtl/ipn_tag_fifo.v
rtl/ipn_tag_pool.v
rtl/ipn_cbuf.v
rtl/ipn_cpl_records.v
rtl/ipn_cpl_check.v
rtl/ipn_cpl_writer.v
rtl/ipn_cpl_intake.v
rtl/ipn_cpl_timeout.v
rtl/ipn_piece_table.v
rtl/ipn_end_marks.v
rtl/ipn_ring_space.v
rtl/ipn_tracker.v
rtl/ipn_cpl_return.v
rtl/ipn_read_path.v
-f dv/macros/macros.f
dv/checkers/ipn_np_queue_checker.sv
dv/checkers/ipn_splitter_checker.sv
dv/checkers/ipn_tracker_checker.sv
dv/checkers/ipn_tag_pool_checker.sv
dv/checkers/ipn_cpl_timeout_checker.sv
dv/checkers/ipn_cpl_return_checker.sv
dv/checkers/ipn_read_path_checker.sv
dv/coverage/ipn_cov_tag_pool.sv
dv/coverage/ipn_cov_splitter.sv
dv/unit/read_path/tb.sv
