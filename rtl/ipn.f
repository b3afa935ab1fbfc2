+incdir+rtl
rtl/ipn_ram_1r1w.v
rtl/ipn_rx_records.v
rtl/ipn_rx_parser.v
rtl/ipn_rx_credit_count.v
rtl/ipn_rx_credit.v
rtl/ipn_np_hold.v
rtl/ipn_xlate_lut.v
rtl/ipn_xlate_ranges.v
rtl/ipn_xlate_decide.v
rtl/ipn_xlate.v
rtl/ipn_overflow_groups.v
rtl/ipn_posted_queue.v
rtl/ipn_local_cpl.v
rtl/ipn_tx_header.v
rtl/ipn_tx_return_queue.v
rtl/ipn_tx_posted_cut.v
rtl/ipn_tx_cpl_credit.v
rtl/ipn_tx_arbiter.v
rtl/ipn_tx_builder.v
rtl/ipn_seg_tables.v
rtl/ipn_commit_seq.v
rtl/ipn_shadow_set.v
rtl/ipn_ctrl_read.v
rtl/ipn_ctrl_regs.v
rtl/ipn_event_queue.v
rtl/ipn_err_counters.v
rtl/ipn_err_port.v
rtl/ipn_err_contain.v
rtl/ipn_audit_log.v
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
rtl/ipn_np_queue.v
rtl/ipn_splitter.v
rtl/ipn_read_path.v
rtl/ipn_doorbell.v
rtl/ipn_scratchpad.v
rtl/ipn_port.v
rtl/ipn_dir.v
rtl/ipn_top.v
