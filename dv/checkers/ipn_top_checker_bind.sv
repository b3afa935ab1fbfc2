// The top checker bound to each port of ipn_top, kept apart so that a unit bench can take
// the checker alone

bind ipn_top ipn_top_checker #(
    .SIDE(0)
) u_host_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .oneway_live       (oneway_enable[live_epoch]),
    .oneway_dir_live   (oneway_dir[live_epoch]),
    .port_rst_n        (logic_rst_n[0]),
    .egress_rst_n      (port_rst_n[1]),
    .xlate_reg_wr_valid(g_side[0].u_port.reg_wr_valid),
    .queue_reg_wr_valid(register_valid[0]),
    .req_valid         (g_side[0].u_port.req_valid),
    .req_posted        (g_side[0].u_port.req_posted),
    .req_np_overflow   (g_side[0].u_port.req_np_overflow),
    .req_kind          (g_side[0].u_port.req_kind),
    .req_stamp         (g_side[0].u_port.req_stamp),
    .alloc_fire        (g_side[0].u_dir.u_posted_queue.alloc_fire),
    .arrival_count     (arrival_count[0]),
    .rec_wr_valid      (rec_wr_valid[0]),
    .rec_wr_kind       (rec_wr_kind[0]),
    .rec_wr_seq        (rec_wr_seq[0]),
    .rec_wr_offset     (rec_wr_offset[0]),
    .rec_fire          (g_side[0].u_dir.u_posted_queue.rec_fire),
    .queue_dropping    (g_side[0].u_dir.u_posted_queue.dropping),
    .registers_pending (registers_pending[0]),
    .np_valid          (g_side[0].u_port.np_valid),
    .np_action         (g_side[0].u_port.np_action),
    .read_executed     (g_side[0].u_port.bar0_rd_valid)
);

bind ipn_top ipn_top_checker #(
    .SIDE(1)
) u_secure_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .oneway_live       (oneway_enable[live_epoch]),
    .oneway_dir_live   (oneway_dir[live_epoch]),
    .port_rst_n        (logic_rst_n[1]),
    .egress_rst_n      (port_rst_n[0]),
    .xlate_reg_wr_valid(g_side[1].u_port.reg_wr_valid),
    .queue_reg_wr_valid(register_valid[1]),
    .req_valid         (g_side[1].u_port.req_valid),
    .req_posted        (g_side[1].u_port.req_posted),
    .req_np_overflow   (g_side[1].u_port.req_np_overflow),
    .req_kind          (g_side[1].u_port.req_kind),
    .req_stamp         (g_side[1].u_port.req_stamp),
    .alloc_fire        (g_side[1].u_dir.u_posted_queue.alloc_fire),
    .arrival_count     (arrival_count[1]),
    .rec_wr_valid      (rec_wr_valid[1]),
    .rec_wr_kind       (rec_wr_kind[1]),
    .rec_wr_seq        (rec_wr_seq[1]),
    .rec_wr_offset     (rec_wr_offset[1]),
    .rec_fire          (g_side[1].u_dir.u_posted_queue.rec_fire),
    .queue_dropping    (g_side[1].u_dir.u_posted_queue.dropping),
    .registers_pending (registers_pending[1]),
    .np_valid          (g_side[1].u_port.np_valid),
    .np_action         (g_side[1].u_port.np_action),
    .read_executed     (g_side[1].u_port.bar0_rd_valid)
);
